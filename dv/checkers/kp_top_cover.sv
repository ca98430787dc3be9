// Cover points of the block: requirement corners and use-case outcomes
`include "kp_defs.vh"

module kp_top_cover #(
    parameter NUM_SLOTS = 32
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [   NUM_SLOTS-1:0] slot_close,
    input logic                    pps_pulse,
    input logic                    ring_full,
    input logic                    rec_valid,
    input logic                    rec_ready,
    input logic [ `KP_CLASS_W-1:0] rec_class,
    input logic [`KP_REASON_W-1:0] rec_reason,
    input logic [            31:0] rec_total,
    input logic                    rec_pu_post,
    input logic                    rec_veto,
    input logic                    rec_captured,
    input logic                    rec_recovered,
    input logic                    rec_fit_record,
    input logic                    rob_drop,
    input logic                    drop_full,
    input logic                    drop_error,
    input logic                    drop_disabled,
    input logic                    awvalid,
    input logic                    awready,
    input logic                    bvalid,
    input logic                    bready
);

  localparam NUM_CH = NUM_SLOTS / 2;

  logic retire;
  logic [NUM_CH-1:0] closing;
  logic [3:0] in_flight;

  assign retire = rec_valid && rec_ready;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) closing[ch] = slot_close[2*ch] || slot_close[2*ch+1];
  end

  // Bursts in flight, from the AXI handshakes
  always_ff @(posedge clk) begin
    if (!rst_n) in_flight <= '0;
    else in_flight <= in_flight + 4'(awvalid && awready) - 4'(bvalid && bready);
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Corners of the requirements
  zero_total :
  cover property (retire && rec_total == 32'd0);
  two_channels_close :
  cover property ($countones(closing) >= 2);
  ring_full_at_pps :
  cover property (pps_pulse && ring_full);

  // Classes and reasons of retired records
  class_neutron :
  cover property (retire && rec_class == `KP_CLASS_NEUTRON);
  class_gamma :
  cover property (retire && rec_class == `KP_CLASS_GAMMA);
  class_ambiguous :
  cover property (retire && rec_class == `KP_CLASS_AMBIGUOUS);
  reason_stuck :
  cover property (retire && rec_reason[`KP_REASON_STUCK]);
  reason_gap :
  cover property (retire && rec_reason[`KP_REASON_GAP]);
  reason_overrange :
  cover property (retire && rec_reason[`KP_REASON_OVERRANGE]);
  reason_drift :
  cover property (retire && rec_reason[`KP_REASON_DRIFT]);
  reason_nonpos :
  cover property (retire && rec_reason[`KP_REASON_NONPOS]);
  reason_neg_tail :
  cover property (retire && rec_reason[`KP_REASON_NEG_TAIL]);
  reason_pu_pre :
  cover property (retire && rec_reason[`KP_REASON_PU_PRE]);
  reason_pu_in :
  cover property (retire && rec_reason[`KP_REASON_PU_IN]);
  reason_shift :
  cover property (retire && rec_reason[`KP_REASON_SHIFT]);
  reason_forest :
  cover property (retire && rec_reason[`KP_REASON_FOREST]);
  reason_table :
  cover property (retire && rec_reason[`KP_REASON_TABLE]);
  reason_paddle :
  cover property (retire && rec_reason[`KP_REASON_PADDLE]);
  pu_post :
  cover property (retire && rec_pu_post);
  veto :
  cover property (retire && rec_veto);
  captured :
  cover property (retire && rec_captured);

  // Pile-up recovery
  recovered :
  cover property (retire && rec_recovered);
  recovered_classified :
  cover property (retire && rec_recovered && rec_class != `KP_CLASS_REJECT);
  recovered_reject :
  cover property (retire && rec_recovered && rec_class == `KP_CLASS_REJECT);

  // Template fit in the record
  fit_record :
  cover property (retire && rec_fit_record);
  fit_record_classified :
  cover property (retire && rec_fit_record && rec_class != `KP_CLASS_REJECT);

  // Drops, bus limits and latches among traffic
  rob_full_drop :
  cover property (rob_drop);
  ring_full_drop :
  cover property (drop_full);
  ring_error_drop :
  cover property (drop_error);
  ring_disabled_drop :
  cover property (drop_disabled);
  eight_bursts_in_flight :
  cover property (in_flight == 4'd8);
  pps_at_retire :
  cover property (pps_pulse && retire);

endmodule

bind kp_top kp_top_cover u_kp_top_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .slot_close    (slot_close),
    .pps_pulse     (pps_pulse),
    .ring_full     (u_dma.g_ring[0].u_ring.full_flag_reg),
    .rec_valid     (rec_valid),
    .rec_ready     (rec_ready),
    .rec_class     (rec_data[`KP_REC_CLASS_LSB+:`KP_CLASS_W]),
    .rec_reason    (rec_data[`KP_REC_REASON_LSB+:`KP_REASON_W]),
    .rec_total     (rec_data[`KP_REC_TOTAL_LSB+:32]),
    .rec_pu_post   (rec_data[`KP_REC_PU_POST]),
    .rec_veto      (rec_data[`KP_REC_VETO]),
    .rec_captured  (rec_data[`KP_REC_CAPTURED]),
    .rec_recovered (rec_data[`KP_REC_RECOVERED]),
    .rec_fit_record(rec_data[`KP_REC_FIT_RECORD]),
    .rob_drop      (|rob_drop),
    .drop_full     (|u_dma.g_ring[0].u_ring.u_accounting.drop_full_inc),
    .drop_error    (|u_dma.g_ring[0].u_ring.u_accounting.drop_error_inc),
    .drop_disabled (|u_dma.g_ring[0].u_ring.u_accounting.drop_disabled_inc),
    .awvalid       (m_axi_awvalid),
    .awready       (m_axi_awready),
    .bvalid        (m_axi_bvalid),
    .bready        (m_axi_bready)
);
