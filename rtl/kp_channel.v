// One converter channel: conditioning, trigger and integrators with two slots
//
// The channel holds its active configuration and takes the committed shadow
// set at the first index that is outside any event with no arm pending. The
// lane status bits are sticky until software clears them.
`include "kp_defs.vh"

module kp_channel (
    input wire clk,
    input wire rst_n,

    // Converter lane
    input wire [`KP_SAMPLE_W-1:0] s_adc_data,
    input wire                    s_adc_valid,
    input wire                    s_adc_overrange,

    // Configuration: the active set loads from the shadow when cfg_take is high
    input  wire [`KP_CH_CFG_W-1:0] cfg_shadow,
    input  wire                    cfg_pending,
    output wire                    cfg_take,
    input  wire                    run,
    input  wire [  `KP_TIME_W-1:0] time_lagged,

    // Status
    output wire [`KP_CH_STATUS_W-1:0] status,
    // Only the defined status bits can be cleared
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`KP_CH_STATUS_W-1:0] status_clear,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [ `KP_BASELINE_W-1:0] baseline,
    output wire                       live,
    // CH_CTRL.PADDLE of the active set, as a slot latches it at its trigger
    output wire                       paddle,

    // Slots
    output wire [                `KP_SLOTS_PER_CH-1:0] slot_busy,
    output wire [                `KP_SLOTS_PER_CH-1:0] slot_trigger,
    output wire [                `KP_SLOTS_PER_CH-1:0] slot_gate_end,
    output wire [                `KP_SLOTS_PER_CH-1:0] slot_close,
    output wire [   `KP_SLOTS_PER_CH*`KP_NUM_FEAT-1:0] slot_final,
    output wire [`KP_SLOTS_PER_CH*`KP_SLOT_FEAT_W-1:0] slot_feat,
    output wire [     `KP_SLOTS_PER_CH*`KP_META_W-1:0] slot_meta,
    input  wire [                `KP_SLOTS_PER_CH-1:0] slot_release,

    // Pile-up results, held from their verdict to the slot's release
    output wire [                 `KP_SLOTS_PER_CH-1:0] shift_valid,
    output wire [                 `KP_SLOTS_PER_CH-1:0] shift_reject,
    output wire [                 `KP_SLOTS_PER_CH-1:0] pu_valid,
    output wire [                 `KP_SLOTS_PER_CH-1:0] pu_post,
    output wire [`KP_SLOTS_PER_CH*`KP_LATE_SHIFT_W-1:0] pu_shift
);

  localparam CFG_W = `KP_CH_CFG_W;
  localparam STATUS_W = `KP_CH_STATUS_W;
  localparam SAMPLE_W = `KP_SAMPLE_W;

  // CH_CTRL resets to 0x40, the other channel registers to 0
  localparam [CFG_W-1:0] CFG_RESET = 'h40;

  // Active configuration
  reg  [CFG_W-1:0] cfg_reg;
  wire             take;

  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_reg <= CFG_RESET;
    end else if (take) begin
      cfg_reg <= cfg_shadow;
    end
  end

  assign cfg_take = take;
  assign paddle   = cfg_reg[`KP_CFG_PADDLE];

  // Conditioning and trigger
  reg  [  SAMPLE_W-1:0] stuck_reg;
  wire [   `KP_Y_W-1:0] cond_y;
  wire [  SAMPLE_W-1:0] cond_x;
  wire                  cond_valid;
  wire                  cond_gap;
  wire                  cond_ovr;
  wire                  level_over;
  wire                  level_quiet;
  wire                  event_busy;
  wire                  tail_hold;
  wire [  SAMPLE_W-1:0] fault_stuck;
  wire                  fault_ovr_run;
  wire                  fault_drift;
  wire                  slot_free;
  wire                  trig_valid;
  wire [`KP_TIME_W-1:0] trig_time;
  wire [`KP_FINE_W-1:0] trig_fine;

  kp_fe u_fe (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_adc_data     (s_adc_data),
      .s_adc_valid    (s_adc_valid),
      .s_adc_overrange(s_adc_overrange),
      .cfg            (cfg_reg),
      .cfg_shadow     (cfg_shadow),
      .cfg_take       (take),
      .event_busy     (event_busy),
      .tail_hold      (tail_hold),
      .run            (run),
      .cond_y         (cond_y),
      .cond_x         (cond_x),
      .cond_valid     (cond_valid),
      .cond_gap       (cond_gap),
      .cond_ovr       (cond_ovr),
      .level_over     (level_over),
      .level_quiet    (level_quiet),
      .baseline       (baseline),
      .fault_stuck    (fault_stuck),
      .fault_ovr_run  (fault_ovr_run),
      .fault_drift    (fault_drift)
  );

  kp_trig u_trig (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg_reg),
      .cfg_pending(cfg_pending),
      .cfg_take   (take),
      .run        (run),
      .time_lagged(time_lagged),
      .cond_y     (cond_y),
      .cond_x     (cond_x),
      .cond_valid (cond_valid),
      .level_over (level_over),
      .level_quiet(level_quiet),
      .slot_free  (slot_free),
      .event_busy (event_busy),
      .tail_hold  (tail_hold),
      .live       (live),
      .trig_valid (trig_valid),
      .trig_time  (trig_time),
      .trig_fine  (trig_fine)
  );

  // STUCK status as it stands at the trigger index, carried to where the
  // trigger reaches the slots
  localparam STUCK_LAG = `KP_TRIG_LAG;

  reg  [STUCK_LAG-1:0] stuck_seen_reg;
  wire                 stuck_seen = stuck_seen_reg[STUCK_LAG-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      stuck_seen_reg <= {STUCK_LAG{1'b0}};
    end else begin
      stuck_seen_reg <= {stuck_seen_reg[STUCK_LAG-2:0], |stuck_reg};
    end
  end

  // Integrators and slots
  wire [       `KP_Y_W-1:0] line_y;
  wire                      line_valid;
  wire [               4:0] gate_enable;
  wire [2*`KP_REASON_W-1:0] pu_reason;
  wire                      sub_valid;
  wire [       `KP_Y_W-1:0] sub_y;
  wire                      line_last;
  wire [               1:0] slot_recovered;

  kp_gate #(
      .TRIG_LAG(`KP_TRIG_LAG)
  ) u_gate (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg_reg),
      .cond_y        (cond_y),
      .cond_x        (cond_x),
      .cond_gap      (cond_gap),
      .cond_ovr      (cond_ovr),
      .trig_valid    (trig_valid),
      .trig_time     (trig_time),
      .trig_fine     (trig_fine),
      .trig_flags    ({fault_drift, stuck_seen}),
      .slot_free     (slot_free),
      .slot_busy     (slot_busy),
      .slot_trigger  (slot_trigger),
      .slot_gate_end (slot_gate_end),
      .slot_close    (slot_close),
      .slot_final    (slot_final),
      .slot_feat     (slot_feat),
      .slot_meta     (slot_meta),
      .slot_release  (slot_release),
      .line_y        (line_y),
      .line_valid    (line_valid),
      .gate_enable   (gate_enable),
      .pu_reason     (pu_reason),
      .sub_valid     (sub_valid),
      .sub_y         (sub_y),
      .line_last     (line_last),
      .slot_recovered(slot_recovered)
  );

  wire                      cut_valid;
  wire [  `KP_OFFSET_W-1:0] cut_offset;
  wire [`KP_PEAK_AGE_W-1:0] cut_peak_age;
  wire [       `KP_Y_W-2:0] cut_level;

  kp_pu u_pu (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg_reg),
      .gate_enable   (gate_enable),
      .cond_y        (cond_y),
      .cond_valid    (cond_valid),
      .line_y        (line_y),
      .line_valid    (line_valid),
      .slot_trigger  (slot_trigger),
      .slot_release  (slot_release),
      .slot_reason   (pu_reason),
      .shift_valid   (shift_valid),
      .shift_reject  (shift_reject),
      .late_valid    (pu_valid),
      .pu_post       (pu_post),
      .shift_value   (pu_shift),
      .slot_recovered(slot_recovered),
      .cut_valid     (cut_valid),
      .cut_offset    (cut_offset),
      .cut_peak_age  (cut_peak_age),
      .cut_level     (cut_level)
  );

  // Pile-up recovery. The first PU_IN edge n of an event leaves the inspector
  // in cycle n + TRIG_LAG + 3, and the integrators read index k in cycle
  // k + TRIG_LAG + 66.
  //
  // The check window of the decay test comes from the delay line. Its valid
  // bit differs from the live one at the first index after a reset only,
  // which the conditioner marks as neither valid nor a gap. That cannot
  // change a verdict, because the decay test counts only when the qualifying
  // peak lies before the check window, and the inspector finds no peak on or
  // before that index.
  localparam RECOVER_EDGE_LAG = `KP_TRIG_LAG + 2;
  localparam RECOVER_OUT_LAG = `KP_TRIG_LAG + `KP_PRE_TRIGGER + 1;

  kp_recover #(
      .EDGE_LAG(RECOVER_EDGE_LAG),
      .OUT_LAG (RECOVER_OUT_LAG)
  ) u_recover (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_y             (cond_y),
      .s_valid         (cond_valid),
      .s_line_y        (line_y),
      .s_line_valid    (line_valid),
      .take            (|slot_trigger),
      .cfg_enable      (cfg_reg[`KP_CFG_RECOVER]),
      .cfg_cut_back    (cfg_reg[`KP_CFG_CUT_BACK_LSB+:`KP_CUT_BACK_W]),
      .cfg_fit_log2    (cfg_reg[`KP_CFG_FIT_LOG2_LSB+:`KP_FIT_LOG2_W]),
      .cfg_min         (cfg_reg[`KP_CFG_RECOVER_MIN_LSB+:`KP_RECOVER_MIN_W]),
      .cfg_margin      (cfg_reg[`KP_CFG_MARGIN_LSB+:`KP_MARGIN_W]),
      .cfg_f0          (cfg_reg[`KP_CFG_F0_LSB+:`KP_FRACTION_W]),
      .cfg_f1          (cfg_reg[`KP_CFG_F1_LSB+:`KP_FRACTION_W]),
      .cfg_f2          (cfg_reg[`KP_CFG_F2_LSB+:`KP_FRACTION_W]),
      .cfg_r3          (cfg_reg[`KP_CFG_R3_LSB+:`KP_FRACTION_W]),
      .cfg_check_margin(cfg_reg[`KP_CFG_CHECK_MARGIN_LSB+:`KP_MARGIN_W]),
      .cfg_r32         (cfg_reg[`KP_CFG_R32_LSB+:`KP_FRACTION_W]),
      .edge_valid      (cut_valid),
      .edge_offset     (cut_offset),
      .edge_peak_age   (cut_peak_age),
      .edge_level      (cut_level),
      .stop            (line_last),
      .sub_valid       (sub_valid),
      .sub_y           (sub_y)
  );

  // Lane status. GAP_SEEN counts samples as the port takes them, so that a
  // clear at an edge covers every sample before it; a gap at that edge wins.
  reg gap_seen_reg;
  reg ovr_fault_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      gap_seen_reg  <= 1'b0;
      ovr_fault_reg <= 1'b0;
    end else begin
      gap_seen_reg  <= !s_adc_valid | (gap_seen_reg & !status_clear[`KP_STATUS_GAP_SEEN]);
      ovr_fault_reg <= fault_ovr_run | (ovr_fault_reg & !status_clear[`KP_STATUS_OVR_FAULT]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stuck_reg <= {SAMPLE_W{1'b0}};
    end else begin
      stuck_reg <= fault_stuck | (stuck_reg & ~status_clear[`KP_STATUS_STUCK_LSB+:SAMPLE_W]);
    end
  end

  assign status = {
    {(STATUS_W - `KP_STATUS_GAP_SEEN - 1) {1'b0}},
    gap_seen_reg,
    ovr_fault_reg,
    {(`KP_STATUS_OVR_FAULT - SAMPLE_W) {1'b0}},
    stuck_reg
  };

endmodule
