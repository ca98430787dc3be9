// One converter channel: conditioning, trigger and integrators with two slots
`include "kp_defs.vh"

module kp_channel (
    input  wire                                   clk,
    input  wire                                   rst_n,

    // Converter lane
    input  wire [`KP_SAMPLE_W-1:0]                s_adc_data,
    input  wire                                   s_adc_valid,
    input  wire                                   s_adc_overrange,

    // Configuration: the active set loads from the shadow when cfg_take is high
    input  wire [`KP_CH_CFG_W-1:0]                cfg_shadow,
    input  wire                                   cfg_pending,
    output wire                                   cfg_take,
    input  wire                                   run,
    input  wire [`KP_TIME_W-1:0]                  time_lagged,

    // Status
    output wire [`KP_CH_STATUS_W-1:0]             status,
    input  wire [`KP_CH_STATUS_W-1:0]             status_clear,
    output wire [`KP_BASELINE_W-1:0]              baseline,
    output wire                                   live,

    // Slots
    output wire [`KP_SLOTS_PER_CH-1:0]            slot_busy,
    output wire [`KP_SLOTS_PER_CH-1:0]            slot_trigger,
    output wire [`KP_SLOTS_PER_CH-1:0]            slot_gate_end,
    output wire [`KP_SLOTS_PER_CH-1:0]            slot_close,
    output wire [`KP_SLOTS_PER_CH*`KP_NUM_FEAT-1:0]    slot_final,
    output wire [`KP_SLOTS_PER_CH*`KP_SLOT_FEAT_W-1:0] slot_feat,
    output wire [`KP_SLOTS_PER_CH*`KP_META_W-1:0] slot_meta,
    input  wire [`KP_SLOTS_PER_CH-1:0]            slot_release
);

  // Port skeleton, to be replaced by the channel design
  assign cfg_take      = 1'b0;
  assign status        = {`KP_CH_STATUS_W{1'b0}};
  assign baseline      = {`KP_BASELINE_W{1'b0}};
  assign live          = 1'b0;
  assign slot_busy     = {`KP_SLOTS_PER_CH{1'b0}};
  assign slot_trigger  = {`KP_SLOTS_PER_CH{1'b0}};
  assign slot_gate_end = {`KP_SLOTS_PER_CH{1'b0}};
  assign slot_close    = {`KP_SLOTS_PER_CH{1'b0}};
  assign slot_final    = {`KP_SLOTS_PER_CH*`KP_NUM_FEAT{1'b0}};
  assign slot_feat     = {`KP_SLOTS_PER_CH*`KP_SLOT_FEAT_W{1'b0}};
  assign slot_meta     = {`KP_SLOTS_PER_CH*`KP_META_W{1'b0}};

endmodule
