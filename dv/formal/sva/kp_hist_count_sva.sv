// Histogram bin counts against the records that map to them, as concurrent SVA
`include "kp_defs.vh"

module kp_hist_count_sva #(
    parameter COUNT_W = 32
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              handover,
    input logic [             `KP_REC_W-1:0] record,
    input logic                              live_bank,
    input logic [ `KP_NUM_CH*`KP_HIST_SHIFT_W-1:0] shift,
    input logic                              clearing,
    input logic                              capture_valid,
    input logic                              capture_bank,
    input logic [`KP_HIST_SPECTRUM_W-1:0]    capture_spectrum,
    input logic [     `KP_HIST_BIN_W-1:0]    capture_bin,
    input logic                              pending_valid,
    input logic                              pending_bank,
    input logic [`KP_HIST_SPECTRUM_W-1:0]    pending_spectrum,
    input logic [     `KP_HIST_BIN_W-1:0]    pending_bin,
    input logic                              read_valid,
    input logic [`KP_HIST_SPECTRUM_W+`KP_HIST_BIN_W:0] read_key,
    input logic                              sum_valid,
    input logic [`KP_HIST_SPECTRUM_W+`KP_HIST_BIN_W:0] sum_key,
    input logic                              write_valid,
    input logic [`KP_HIST_SPECTRUM_W+`KP_HIST_BIN_W:0] write_key
);

  localparam NUM_SPECTRA = `KP_HIST_SPECTRA;
  localparam BIN_W = `KP_HIST_BIN_W;
  localparam KEY_W = 1 + `KP_HIST_SPECTRUM_W + BIN_W;
  localparam [COUNT_W-1:0] COUNT_MAX = '1;
  localparam SETTLE = 40;

  // The bin of the first counted record after reset is followed until a clear
  logic following;
  logic [KEY_W-1:0] chosen;
  logic [COUNT_W-1:0] expected;
  logic [5:0] idle;
  logic [COUNT_W-1:0] kept[2][NUM_SPECTRA];
  logic [COUNT_W-1:0] chosen_count;
  logic [2:0] in_flight;
  logic [COUNT_W+2:0] landed_sum;
  logic [COUNT_W-1:0] landed;
  logic counted;
  logic [`KP_HIST_SPECTRUM_W-1:0] spectrum;
  logic signed [31:0] shifted;
  logic [BIN_W-1:0] bin;
  logic [KEY_W-1:0] key;
  logic [BIN_W-1:0] address;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar ram = 0; ram < NUM_SPECTRA; ram++) begin : g_ram
      assign kept[bank][ram] = COUNT_W'(
          u_spectra.g_bank[bank].g_ram[ram].u_ram.g_tall.g_column[0].u_macro.u_core.mem_reg[
          address]);
    end
  end

  // Section Spectra: the bin from TOTAL and the channel's SHIFT, in the live bank
  always_comb begin
    counted = handover && record[`KP_REC_CLASS_LSB+:`KP_CLASS_W] != `KP_CLASS_REJECT &&
        !record[`KP_REC_VETO];
    spectrum = `KP_HIST_SPECTRUM_W'(record[`KP_REC_CH_LSB+:`KP_CH_IDX_W] * 3 +
                                    record[`KP_REC_CLASS_LSB+:`KP_CLASS_W]);
    shifted = $signed(record[`KP_REC_TOTAL_LSB+:32]) >>>
        shift[record[`KP_REC_CH_LSB+:`KP_CH_IDX_W]*`KP_HIST_SHIFT_W+:`KP_HIST_SHIFT_W];
    bin = shifted < 0 ? '0 : shifted > 2047 ? '1 : BIN_W'(shifted);
    key = {live_bank, spectrum, bin};
    address = following ? chosen[BIN_W-1:0] : bin;
    chosen_count = kept[chosen[KEY_W-1]][chosen[KEY_W-2-:`KP_HIST_SPECTRUM_W]];
    in_flight = 3'(capture_valid && {capture_bank, capture_spectrum, capture_bin} == chosen) +
        3'(pending_valid && {pending_bank, pending_spectrum, pending_bin} == chosen) +
        3'(read_valid && read_key == chosen) + 3'(sum_valid && sum_key == chosen) +
        3'(write_valid && write_key == chosen);
    landed_sum = (COUNT_W + 3)'(chosen_count) + (COUNT_W + 3)'(in_flight);
    landed = landed_sum > (COUNT_W + 3)'(COUNT_MAX) ? COUNT_MAX : COUNT_W'(landed_sum);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clearing) begin
      following <= 1'b0;
    end else if (counted && !following) begin
      following <= 1'b1;
      chosen    <= key;
      expected  <= kept[live_bank][spectrum] == COUNT_MAX ? COUNT_MAX :
          kept[live_bank][spectrum] + 1'b1;
    end else if (counted && key == chosen && expected != COUNT_MAX) begin
      expected <= expected + 1'b1;
    end
    if (!rst_n || handover) idle <= '0;
    else if (idle != SETTLE) idle <= idle + 1'b1;
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || clearing || !following);

  a_landed :
  assert property (landed == expected);
  a_never_ahead :
  assert property (chosen_count <= expected);
  a_settled :
  assert property (idle == SETTLE |-> chosen_count == expected);

endmodule

bind kp_hist kp_hist_count_sva #(
    .COUNT_W(COUNT_W)
) u_kp_hist_count_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .handover        (handover),
    .record          (s_rec_data),
    .live_bank       (live_bank_reg),
    .shift           ({shift_reg[15], shift_reg[14], shift_reg[13], shift_reg[12], shift_reg[11],
                       shift_reg[10], shift_reg[9], shift_reg[8], shift_reg[7], shift_reg[6],
                       shift_reg[5], shift_reg[4], shift_reg[3], shift_reg[2], shift_reg[1],
                       shift_reg[0]}),
    .clearing        (clearing_reg),
    .capture_valid   (capture_valid_reg),
    .capture_bank    (capture_bank_reg),
    .capture_spectrum(capture_spectrum_reg),
    .capture_bin     (bin),
    .pending_valid   (pending_valid_reg),
    .pending_bank    (pending_bank_reg),
    .pending_spectrum(pending_spectrum_reg),
    .pending_bin     (pending_bin_reg),
    .read_valid      (u_spectra.read_valid_reg),
    .read_key        (u_spectra.read_key_reg),
    .sum_valid       (u_spectra.sum_valid_reg),
    .sum_key         (u_spectra.sum_key_reg),
    .write_valid     (u_spectra.write_valid_reg),
    .write_key       (u_spectra.write_key_reg)
);
