// Reorder buffer: admission in gate-close order, completion, in-order retire
`include "kp_defs.vh"

module kp_rob (
    input  wire                                   clk,
    input  wire                                   rst_n,

    // Slots
    input  wire [`KP_NUM_SLOTS-1:0]               slot_close,
    input  wire [`KP_NUM_SLOTS-1:0]               slot_gate_end,
    input  wire [`KP_NUM_SLOTS*`KP_SLOT_FEAT_W-1:0] slot_feat,
    input  wire [`KP_NUM_SLOTS*`KP_META_W-1:0]    slot_meta,
    output wire [`KP_NUM_SLOTS-1:0]               slot_release,

    // Forest
    input  wire [`KP_NUM_SLOTS-1:0]               tree_done,
    input  wire [`KP_NUM_SLOTS*`KP_CLASS_W-1:0]   tree_class,
    input  wire [`KP_NUM_SLOTS*2-1:0]             tree_reason,
    input  wire [`KP_NUM_SLOTS-1:0]               tree_bank,

    // Class-affecting shift verdict and late fields
    input  wire [`KP_NUM_SLOTS-1:0]               shift_valid,
    input  wire [`KP_NUM_SLOTS-1:0]               shift_reject,
    input  wire [`KP_NUM_SLOTS-1:0]               late_valid,
    input  wire [`KP_NUM_SLOTS*`KP_LATE_W-1:0]    slot_late,

    // Retire stream
    output wire                                   m_rec_valid,
    input  wire                                   m_rec_ready,
    output wire [`KP_REC_W-1:0]                   m_rec_data,

    // Statistics
    output wire [`KP_NUM_CH-1:0]                  drop,
    output wire [6:0]                             occupancy,
    output wire [7:0]                             class_latency_max,
    input  wire                                   class_latency_clear
);

  // Port skeleton, to be replaced by the reorder buffer design
  assign slot_release      = {`KP_NUM_SLOTS{1'b0}};
  assign m_rec_valid       = 1'b0;
  assign m_rec_data        = {`KP_REC_W{1'b0}};
  assign drop              = {`KP_NUM_CH{1'b0}};
  assign occupancy         = 7'd0;
  assign class_latency_max = 8'd0;

endmodule
