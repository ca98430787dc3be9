// Proof harness for kp_hist: a chosen bin counts exactly the records that map to it
`include "kp_defs.vh"

module kp_hist_proof #(
    parameter COUNT_W = 4
) (
    input wire clk,

    // Free inputs
    input wire                     rst_n,
    input wire                     rec_valid,
    input wire                     rec_ready,
    input wire [`KP_CH_IDX_W-1:0] rec_channel,
    input wire [  `KP_CLASS_W-1:0] rec_class,
    input wire                     rec_veto,
    input wire [             31:0] rec_total,
    input wire [             38:0] free_word
);

  localparam NUM_SPECTRA = `KP_HIST_SPECTRA;
  localparam BIN_W = `KP_HIST_BIN_W;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  // Records reach their bins within 40 cycles of their handover
  localparam SETTLE = 40;
  localparam IDLE_W = 6;

  integer index;
  genvar ram;

  // Free constants hold their unknown initial value: the chosen bin of the
  // chosen spectrum, and that bin's count after the first reset
  reg [BIN_W-1:0] chosen_bin;
  reg [`KP_HIST_SPECTRUM_W-1:0] chosen_spectrum;
  reg [COUNT_W-1:0] initial_count;
  reg started = 1'b0;

  always @(posedge clk) begin
    chosen_bin      <= chosen_bin;
    chosen_spectrum <= chosen_spectrum;
    initial_count   <= initial_count;
    started         <= 1'b1;
  end

  // The record stream carries at most one record every two cycles
  wire handover = rec_valid && rec_ready;
  reg handover_last_reg;

  always @(posedge clk) begin
    handover_last_reg <= rst_n && handover;
  end

  always @(*) begin
    // Reset only at the start: a later one may lose records, as the specification allows
    assume (rst_n == started);
    if (handover_last_reg) assume (!handover);
    assume (chosen_spectrum < NUM_SPECTRA);
  end

  // Record: only the fields the histograms read are driven
  reg [`KP_REC_W-1:0] rec_data;

  always @(*) begin
    rec_data = {`KP_REC_W{1'b0}};
    rec_data[`KP_REC_CH_LSB+:`KP_CH_IDX_W] = rec_channel;
    rec_data[`KP_REC_CLASS_LSB+:`KP_CLASS_W] = rec_class;
    rec_data[`KP_REC_VETO] = rec_veto;
    rec_data[`KP_REC_TOTAL_LSB+:32] = rec_total;
  end

  // Unit under proof, minimal build, no register traffic
  wire s_reg_ready;
  wire [31:0] s_reg_rdata;
  wire s_reg_error;
  wire cleared;

  kp_hist #(
      .ENABLE_PSD_MAP(0),
      .COUNT_W       (COUNT_W)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_rec_valid(rec_valid),
      .s_rec_ready(rec_ready),
      .s_rec_data (rec_data),
      .s_reg_valid(1'b0),
      .s_reg_write(1'b0),
      .s_reg_addr ({`KP_REG_ADDR_W{1'b0}}),
      .s_reg_wdata(32'd0),
      .s_reg_ready(s_reg_ready),
      .s_reg_rdata(s_reg_rdata),
      .s_reg_error(s_reg_error),
      .cleared    (cleared)
  );

  // The chosen bin's count in live bank 0, which stays live without a snapshot
  wire [COUNT_W-1:0] kept_count[0:NUM_SPECTRA-1];
  reg [COUNT_W-1:0] chosen_count;

  generate
    for (ram = 0; ram < NUM_SPECTRA; ram = ram + 1) begin : g_spectrum
      assign kept_count[ram] =
          dut.u_spectra.g_bank[0].g_ram[ram].u_ram.g_tall.g_column[0].u_macro.word_reg[COUNT_W-1:0];
    end
  endgenerate

  always @(*) begin
    chosen_count = {COUNT_W{1'b0}};
    for (index = 0; index < NUM_SPECTRA; index = index + 1) begin
      if (chosen_spectrum == index) chosen_count = kept_count[index];
    end
  end

  // Reference from section Spectra: a counted record is not REJECT and not
  // vetoed, its spectrum is 3c + k, and with SHIFT 0 its bin is the total
  // clamped to 0..2047
  wire counted = handover && (rec_class != `KP_CLASS_REJECT) && !rec_veto;
  wire [`KP_HIST_SPECTRUM_W-1:0] spectrum = rec_channel * 3 + rec_class;
  wire [BIN_W-1:0] bin = rec_total[31] ? {BIN_W{1'b0}} :
      (|rec_total[30:BIN_W]) ? {BIN_W{1'b1}} : rec_total[BIN_W-1:0];
  wire hits = counted && (spectrum == chosen_spectrum) && (bin == chosen_bin);
  reg [COUNT_W-1:0] expected_reg;
  reg [IDLE_W-1:0] idle_reg;

  always @(posedge clk) begin
    if (!started) begin
      expected_reg <= initial_count;
    end else if (rst_n && hits && (expected_reg != COUNT_MAX)) begin
      expected_reg <= expected_reg + 1'b1;
    end
    if (!rst_n || handover) begin
      idle_reg <= {IDLE_W{1'b0}};
    end else if (idle_reg != SETTLE) begin
      idle_reg <= idle_reg + 1'b1;
    end
  end

  // The reset cycle may still write a bin from before it, so the count is
  // taken as it stands after that cycle
  reg first_reg = 1'b1;

  always @(posedge clk) first_reg <= !started;

  always @(*) begin
    if (started && first_reg) assume (chosen_count == initial_count);
  end

  // Records of the chosen bin still on their way to memory: captured,
  // binned, and in the read, add and write stages
  wire [`KP_HIST_SPECTRUM_W+BIN_W:0] chosen_key = {1'b0, chosen_spectrum, chosen_bin};
  wire [2:0] in_flight =
      (dut.capture_valid_reg && !dut.capture_bank_reg &&
       (dut.capture_spectrum_reg == chosen_spectrum) && (dut.bin == chosen_bin)) +
      (dut.pending_valid_reg && !dut.pending_bank_reg &&
       (dut.pending_spectrum_reg == chosen_spectrum) && (dut.pending_bin_reg == chosen_bin)) +
      (dut.u_spectra.read_valid_reg && (dut.u_spectra.read_key_reg == chosen_key)) +
      (dut.u_spectra.sum_valid_reg && (dut.u_spectra.sum_key_reg == chosen_key)) +
      (dut.u_spectra.write_valid_reg && (dut.u_spectra.write_key_reg == chosen_key));
  wire [COUNT_W+2:0] landed_sum = chosen_count + in_flight;
  wire [COUNT_W-1:0] landed = (landed_sum > COUNT_MAX) ? COUNT_MAX : landed_sum[COUNT_W-1:0];

  // Properties
  always @(posedge clk) begin
    if (started) begin
      // Helpers for the induction: without register traffic bank 0 stays live
      // and every SHIFT stays 0, and memory plus records in flight make the
      // expected count
      assert (!dut.live_bank_reg);
      for (index = 0; index < `KP_NUM_CH; index = index + 1) assert (dut.shift_reg[index] == 0);
      assert (landed == expected_reg);
      // Never more than the records handed over so far
      assert (chosen_count <= expected_reg);
      // Exactly those once the last record has had time to land
      if (idle_reg == SETTLE) assert (chosen_count == expected_reg);
    end
  end

  // Reachability
  always @(posedge clk) begin
    if (started) begin
      cover ((in_flight == 0) && (chosen_count == initial_count + 2) && (initial_count != 0));
      cover ((in_flight == 0) && (chosen_count == COUNT_MAX) && (initial_count < COUNT_MAX - 1));
    end
  end

endmodule
