// One converter channel: conditioning, trigger, integrators and template fit
// with two slots
//
// The channel holds its active configuration and takes the committed shadow
// set at the first index that is outside any event with no arm pending. The
// fit settings come from the forest's banks instead, and every unit reads the
// setting of the bank that the event's trigger latches, each at its own lag
// from the trigger. The lane status bits are sticky until software clears them.
`include "kp_defs.vh"

module kp_channel #(
    parameter ENABLE_FIT = 1
) (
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

    // Fit settings of this channel, bank b at [b*KP_FIT_SET_W +: KP_FIT_SET_W],
    // and the active bank k + 1 edges ago in bit k
    input wire [2*`KP_FIT_SET_W-1:0] fit_setting,
    input wire [`KP_TRIG_LAG:0] bank_history,

    // Weight memories of the fit
    input  wire                      host_valid,
    input  wire                      host_write,
    input  wire                      host_clear,
    input  wire                      host_bank,
    input  wire [`KP_FIT_ADDR_W-1:0] host_addr,
    input  wire [`KP_FIT_WORD_W-1:0] host_wdata,
    output wire                      host_ready,
    output wire [`KP_FIT_WORD_W-1:0] host_rdata,

    // Status
    output wire [`KP_CH_STATUS_W-1:0] status,
    // Only the defined status bits can be cleared
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`KP_CH_STATUS_W-1:0] status_clear,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [ `KP_BASELINE_W-1:0] baseline,
    output wire                       live,
    // Inside an event, with the timing of live
    output wire                       in_event,
    // CH_CTRL.PADDLE of the active set, as a slot latches it at its trigger
    output wire                       paddle,

    // LED window of the trigger sample, this channel's gain and the scale switch
    input wire                  led_window,
    input wire [`KP_GAIN_W-1:0] gain,
    input wire                  scale,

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
  localparam SET_W = `KP_FIT_SET_W;
  localparam NUM_GATE_FEAT = `KP_NUM_GATE_FEAT;
  localparam NUM_FIT_FEAT = `KP_NUM_FIT_FEAT;
  localparam GATE_FEAT_W = `KP_GATE_FEAT_W;
  localparam FIT_FEAT_W = `KP_FIT_FEAT_W;

  // A slot trigger in this cycle latches bank_history[TRIGGER_LAG - 1]
  localparam TRIGGER_LAG = `KP_TRIG_LAG + 1;

  // Cycles the fit reads its stream after the integrators
  localparam FIT_LAG = 3;
  localparam [2*`KP_META_W-1:0] META_ONE = 1;

  genvar slot;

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

  kp_trig #(
      .HISTORY_W(TRIGGER_LAG)
  ) u_trig (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg_reg),
      .cfg_pending (cfg_pending),
      .cfg_take    (take),
      .run         (run),
      .time_lagged (time_lagged),
      .fit_setting (fit_setting),
      .bank_history(bank_history),
      .cond_y      (cond_y),
      .cond_x      (cond_x),
      .cond_valid  (cond_valid),
      .level_over  (level_over),
      .level_quiet (level_quiet),
      .slot_free   (slot_free),
      .event_busy  (event_busy),
      .tail_hold   (tail_hold),
      .live        (live),
      .trig_valid  (trig_valid),
      .trig_time   (trig_time),
      .trig_fine   (trig_fine)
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

  // Bank and fit setting of a trigger as it reaches the slots
  wire                       trigger_bank = bank_history[TRIGGER_LAG-1];
  wire [          SET_W-1:0] trigger_fit = fit_setting[trigger_bank*SET_W+:SET_W];

  // Integrators and slots
  wire [                1:0] gate_close;
  wire [2*NUM_GATE_FEAT-1:0] gate_final;
  wire [  2*GATE_FEAT_W-1:0] gate_feat;
  wire [   2*`KP_META_W-1:0] gate_meta;
  wire [        `KP_Y_W-1:0] fit_y;
  wire                       fit_start;
  wire                       fit_slot;
  wire [        `KP_Y_W-1:0] line_y;
  wire                       line_valid;
  wire [                4:0] gate_enable;
  wire [ 2*`KP_REASON_W-1:0] pu_reason;
  wire                       sub_valid;
  wire [        `KP_Y_W-1:0] sub_y;
  wire                       line_last;
  wire [                1:0] slot_recovered;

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
      .trig_led      (led_window),
      .trig_fit      (trigger_fit),
      .slot_free     (slot_free),
      .slot_busy     (slot_busy),
      .slot_trigger  (slot_trigger),
      .slot_gate_end (slot_gate_end),
      .slot_close    (gate_close),
      .slot_final    (gate_final),
      .slot_feat     (gate_feat),
      .slot_meta     (gate_meta),
      .slot_release  (slot_release),
      .line_y        (line_y),
      .line_valid    (line_valid),
      .gate_enable   (gate_enable),
      .pu_reason     (pu_reason),
      .sub_valid     (sub_valid),
      .sub_y         (sub_y),
      .line_last     (line_last),
      .slot_recovered(slot_recovered),
      .fit_y         (fit_y),
      .fit_start     (fit_start),
      .fit_slot      (fit_slot)
  );

  wire                      cut_valid;
  wire [  `KP_OFFSET_W-1:0] cut_offset;
  wire [`KP_PEAK_AGE_W-1:0] cut_peak_age;
  wire [       `KP_Y_W-2:0] cut_level;

  kp_pu #(
      .HISTORY_W(TRIGGER_LAG)
  ) u_pu (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg_reg),
      .gate_enable   (gate_enable),
      .fit_setting   (fit_setting),
      .bank_history  (bank_history),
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

  // Template fit
  wire [2*NUM_FIT_FEAT-1:0] fit_final;
  wire [  2*FIT_FEAT_W-1:0] fit_feat;

  generate
    if (ENABLE_FIT != 0) begin : g_fit
      // Event settings for the fit, from the trigger to the next one
      reg                        event_bank_reg;
      reg  [          SET_W-1:0] event_fit_reg;
      reg  [`KP_FIT_PHASE_W-1:0] event_phase_reg;
      wire [ 2*NUM_FIT_FEAT-1:0] engine_final;
      wire [   2*FIT_FEAT_W-1:0] engine_feat;

      always @(posedge clk) begin
        if (|slot_trigger) begin
          event_bank_reg  <= trigger_bank;
          event_fit_reg   <= trigger_fit;
          event_phase_reg <= trig_fine[`KP_FINE_W-1-:`KP_FIT_PHASE_W];
        end
      end

      kp_fit #(
          .LAG(FIT_LAG)
      ) u_fit (
          .clk       (clk),
          .rst_n     (rst_n),
          .s_y       (fit_y),
          .s_start   (fit_start),
          .s_slot    (fit_slot),
          .s_phase   (event_phase_reg),
          .s_bank    (event_bank_reg),
          .s_setting (event_fit_reg),
          .slot_final(engine_final),
          .slot_feat (engine_feat),
          .host_valid(host_valid),
          .host_write(host_write),
          .host_clear(host_clear),
          .host_bank (host_bank),
          .host_addr (host_addr),
          .host_wdata(host_wdata),
          .host_ready(host_ready),
          .host_rdata(host_rdata)
      );

      // The engine keeps a slot's final bits from its last event until the
      // next start of that slot, two cycles after the slot trigger. We hide
      // them until that start has cleared them. An event with the fit off
      // reads 0 final from its trigger, as a disabled gate does, because the
      // engine only finishes it 8 cycles after the start and a short event
      // can close before that.
      reg [1:0] slot_fit_on_reg;
      reg [1:0] slot_started_reg;

      for (slot = 0; slot < 2; slot = slot + 1) begin : g_slot
        always @(posedge clk) begin
          if (!rst_n) begin
            slot_fit_on_reg[slot]  <= 1'b0;
            slot_started_reg[slot] <= 1'b0;
          end else if (slot_trigger[slot]) begin
            slot_fit_on_reg[slot]  <= trigger_fit[`KP_FIT_SET_ENABLE];
            slot_started_reg[slot] <= 1'b0;
          end else if (fit_start && (fit_slot == slot)) begin
            slot_started_reg[slot] <= 1'b1;
          end
        end

        wire [NUM_FIT_FEAT-1:0] shown = engine_final[slot*NUM_FIT_FEAT+:NUM_FIT_FEAT] &
            {NUM_FIT_FEAT{slot_started_reg[slot]}};

        assign fit_final[slot*NUM_FIT_FEAT+:NUM_FIT_FEAT] = {NUM_FIT_FEAT{slot_busy[slot]}} &
            (slot_fit_on_reg[slot] ? shown : {NUM_FIT_FEAT{1'b1}});
        assign fit_feat[slot*FIT_FEAT_W+:FIT_FEAT_W] = {FIT_FEAT_W{slot_fit_on_reg[slot]}} &
            engine_feat[slot*FIT_FEAT_W+:FIT_FEAT_W];
      end

      assign slot_meta = gate_meta;
    end else begin : g_no_fit
      assign fit_final  = {2 * NUM_FIT_FEAT{1'b1}};
      assign fit_feat   = {2 * FIT_FEAT_W{1'b0}};
      assign host_ready = 1'b1;
      assign host_rdata = {`KP_FIT_WORD_W{1'b0}};

      wire unused_fit;

      assign unused_fit = ^{fit_y, fit_start, fit_slot, trig_fine[`KP_FINE_W-`KP_FIT_PHASE_W-1:0],
          host_valid, host_write, host_clear, host_bank, host_addr, host_wdata};

      // FIT_RECORD reads 0 without the fit
      assign slot_meta = gate_meta & ~(META_ONE << `KP_META_FIT_RECORD |
          META_ONE << (`KP_META_W + `KP_META_FIT_RECORD));
    end
  endgenerate

  // Features of each slot in index order, the integrators' then the fit's
  wire [`KP_SLOTS_PER_CH*`KP_NUM_FEAT-1:0] raw_final;
  wire [`KP_SLOTS_PER_CH*`KP_SLOT_FEAT_W-1:0] raw_feat;

  assign raw_final = {
    fit_final[NUM_FIT_FEAT+:NUM_FIT_FEAT],
    gate_final[NUM_GATE_FEAT+:NUM_GATE_FEAT],
    fit_final[0+:NUM_FIT_FEAT],
    gate_final[0+:NUM_GATE_FEAT]
  };
  assign raw_feat = {
    fit_feat[FIT_FEAT_W+:FIT_FEAT_W],
    gate_feat[GATE_FEAT_W+:GATE_FEAT_W],
    fit_feat[0+:FIT_FEAT_W],
    gate_feat[0+:GATE_FEAT_W]
  };

  // Gain scaling. An LED event keeps its raw values.
  wire [`KP_GAIN_W-1:0] trigger_gain = led_window ? `KP_GAIN_ONE : gain;

  kp_gain #(
      .ENABLE_FIT(ENABLE_FIT)
  ) u_gain (
      .clk         (clk),
      .rst_n       (rst_n),
      .scale       (scale),
      .slot_trigger(slot_trigger),
      .trigger_gain(trigger_gain),
      .slot_release(slot_release),
      .raw_close   (gate_close),
      .raw_final   (raw_final),
      .raw_feat    (raw_feat),
      .slot_close  (slot_close),
      .slot_final  (slot_final),
      .slot_feat   (slot_feat)
  );

  assign in_event = event_busy;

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
