// Pile-up inspector of one channel
//
// One edge detector runs on the live conditioned stream, because its threshold
// must follow the active set index by index. Its rises and peaks are delayed to
// meet the integrators' delay line, whose output the inspector reads as well,
// so that both slots can judge windows that start up to 64 samples before
// their trigger. Edges older than that only matter to the pre-gate window,
// which reads a count of samples since the last rise instead of a history.
`include "kp_defs.vh"

module kp_pu #(
    // Depth of the bank history; its top bit is the bank of a slot trigger
    parameter HISTORY_W = `KP_TRIG_LAG + 1
) (
    input wire clk,
    input wire rst_n,

    // Active configuration, and which of the five gates kp_gate takes as enabled
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`KP_CH_CFG_W-1:0] cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [             4:0] gate_enable,

    // Fit settings of both banks and the active bank history, whose bit
    // HISTORY_W - 1 is the bank that a slot trigger in this cycle latches
    input wire [2*`KP_FIT_SET_W-1:0] fit_setting,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [      HISTORY_W-1:0] bank_history,
    /* verilator lint_on UNUSEDSIGNAL */

    // Live stream, index n in cycle n + 1
    input wire [`KP_Y_W-1:0] cond_y,
    input wire               cond_valid,

    // Delay-line stream, index n in cycle n + 75
    input wire [`KP_Y_W-1:0] line_y,
    input wire               line_valid,

    // Slots
    input  wire [                   1:0] slot_trigger,
    input  wire [                   1:0] slot_release,
    output wire [    2*`KP_REASON_W-1:0] slot_reason,
    output wire [                   1:0] shift_valid,
    output wire [                   1:0] shift_reject,
    output wire [                   1:0] late_valid,
    output wire [                   1:0] pu_post,
    output wire [2*`KP_LATE_SHIFT_W-1:0] shift_value,

    // Recovery: which slots are recovered, and the first PU_IN edge n of each
    // event on the live side, in cycle n + CUT_DELAY + 3
    input  wire [               1:0] slot_recovered,
    output wire                      cut_valid,
    output wire [  `KP_OFFSET_W-1:0] cut_offset,
    output wire [`KP_PEAK_AGE_W-1:0] cut_peak_age,
    output wire [       `KP_Y_W-2:0] cut_level
);

  localparam Y_W = `KP_Y_W;
  localparam OFFSET_W = `KP_OFFSET_W;
  localparam REL_W = OFFSET_W + 1;
  localparam WINDOW_W = `KP_PU_WINDOW_W;
  localparam LIMIT_W = `KP_SHIFT_LIMIT_W;
  localparam REASON_W = `KP_REASON_W;
  localparam FIELD_W = `KP_LATE_SHIFT_W;
  localparam SUM_W = Y_W + 5;
  localparam NUM_GATES = 5;
  localparam WINDOW_STRIDE = 32;
  localparam END_OFS = `KP_CFG_GATE_END_OFS;
  localparam FIT_LEN_W = `KP_FIT_LEN_W;

  // Rises reach the delay-line stream after RISE_DELAY more cycles, and the
  // guard of the shift test looks GUARD_AHEAD samples further
  localparam RISE_DELAY = 74;
  localparam GUARD_AHEAD = 2;
  localparam STEEP_DELAY = RISE_DELAY - GUARD_AHEAD;

  // The cut search lags the detector by as many cycles as the trigger lags
  // its sample, so that index t arrives just after its trigger
  localparam CUT_DELAY = `KP_TRIG_LAG;
  localparam LEVEL_W = Y_W - 1;

  localparam [REL_W-1:0] REL_ONE = 1;
  localparam [REL_W-1:0] SHIFT_SAMPLES = 16;
  localparam [WINDOW_W-1:0] QUIET_MAX = {WINDOW_W{1'b1}};
  localparam [WINDOW_W-1:0] QUIET_ONE = 1;
  localparam [OFFSET_W-1:0] START_NONE = {1'b0, {(OFFSET_W - 1) {1'b1}}};
  localparam [OFFSET_W-1:0] END_NONE = {1'b1, {(OFFSET_W - 1) {1'b0}}};
  localparam [OFFSET_W-1:0] OFFSET_ONE = 1;

  // The fit window joins the span in the second of the four stages before the
  // slot trigger, three cycles ahead of it
  localparam FIT_BANK_TAP = HISTORY_W - 4;

  genvar gate;
  genvar slot;

  wire                    fit_bank = bank_history[FIT_BANK_TAP];

  // Configuration fields
  wire [`KP_PU_THR_W-1:0] threshold = cfg[`KP_CFG_PU_THR_LSB+:`KP_PU_THR_W];
  wire [    WINDOW_W-1:0] pre_window = cfg[`KP_CFG_PU_PRE_LSB+:WINDOW_W];
  wire [    WINDOW_W-1:0] post_window = cfg[`KP_CFG_PU_POST_LSB+:WINDOW_W];
  wire [     LIMIT_W-1:0] limit = cfg[`KP_CFG_SHIFT_LIM_LSB+:LIMIT_W];

  // Span of the enabled gates and the fit window, over three stages. The set
  // is stable for several cycles before any trigger reaches the slots, and so
  // is the fit setting of the bank that the trigger latches.
  reg  [    OFFSET_W-1:0] first_start_reg                                   [          0:2];
  reg  [    OFFSET_W-1:0] first_end_reg                                     [          0:2];
  reg  [    OFFSET_W-1:0] pair_start_reg                                    [          0:1];
  reg  [    OFFSET_W-1:0] pair_end_reg                                      [          0:1];
  reg  [    OFFSET_W-1:0] span_start_reg;
  reg  [    OFFSET_W-1:0] span_end_reg;
  reg  [             2:0] has_span_reg;
  reg  [    OFFSET_W-1:0] fit_start_reg                                     [          0:1];
  reg  [    OFFSET_W-1:0] fit_end_reg                                       [          0:1];
  reg  [             1:0] fit_on_reg;
  wire [    OFFSET_W-1:0] gate_start                                        [0:NUM_GATES-1];
  wire [    OFFSET_W-1:0] gate_end                                          [0:NUM_GATES-1];

  function automatic [OFFSET_W-1:0] earlier;
    input [OFFSET_W-1:0] first;
    input [OFFSET_W-1:0] second;
    begin
      earlier = ($signed(first) < $signed(second)) ? first : second;
    end
  endfunction

  function automatic [OFFSET_W-1:0] later;
    input [OFFSET_W-1:0] first;
    input [OFFSET_W-1:0] second;
    begin
      later = ($signed(first) > $signed(second)) ? first : second;
    end
  endfunction

  generate
    if (FIT_BANK_TAP < 0) begin : g_bad_history
      kp_pu_history_too_short u_error ();
    end

    for (gate = 0; gate < 2; gate = gate + 1) begin : g_fit
      wire [`KP_FIT_SET_W-1:0] setting = fit_setting[gate*`KP_FIT_SET_W+:`KP_FIT_SET_W];
      wire on = setting[`KP_FIT_SET_ENABLE];
      wire [OFFSET_W-1:0] start = setting[`KP_FIT_SET_START_LSB+:OFFSET_W];
      wire [OFFSET_W-1:0] length = {
        {(OFFSET_W - FIT_LEN_W) {1'b0}}, setting[`KP_FIT_SET_LEN_LSB+:FIT_LEN_W]
      };

      always @(posedge clk) begin
        if (!rst_n) begin
          fit_on_reg[gate]    <= 1'b0;
          fit_start_reg[gate] <= START_NONE;
          fit_end_reg[gate]   <= END_NONE;
        end else begin
          fit_on_reg[gate]    <= on;
          fit_start_reg[gate] <= on ? start : START_NONE;
          fit_end_reg[gate]   <= on ? start + length - OFFSET_ONE : END_NONE;
        end
      end
    end

    for (gate = 0; gate < NUM_GATES; gate = gate + 1) begin : g_gate
      assign gate_start[gate] = gate_enable[gate] ?
          cfg[`KP_CFG_GATE_TOTAL+gate*WINDOW_STRIDE+:OFFSET_W] : START_NONE;
      assign gate_end[gate] = gate_enable[gate] ?
          cfg[`KP_CFG_GATE_TOTAL+gate*WINDOW_STRIDE+END_OFS+:OFFSET_W] : END_NONE;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      first_start_reg[0] <= START_NONE;
      first_start_reg[1] <= START_NONE;
      first_start_reg[2] <= START_NONE;
      first_end_reg[0]   <= END_NONE;
      first_end_reg[1]   <= END_NONE;
      first_end_reg[2]   <= END_NONE;
      pair_start_reg[0]  <= START_NONE;
      pair_start_reg[1]  <= START_NONE;
      pair_end_reg[0]    <= END_NONE;
      pair_end_reg[1]    <= END_NONE;
      span_start_reg     <= START_NONE;
      span_end_reg       <= END_NONE;
      has_span_reg       <= 3'b000;
    end else begin
      first_start_reg[0] <= earlier(gate_start[0], gate_start[1]);
      first_start_reg[1] <= earlier(gate_start[2], gate_start[3]);
      first_start_reg[2] <= gate_start[4];
      first_end_reg[0]   <= later(gate_end[0], gate_end[1]);
      first_end_reg[1]   <= later(gate_end[2], gate_end[3]);
      first_end_reg[2]   <= gate_end[4];
      pair_start_reg[0]  <= earlier(first_start_reg[0], first_start_reg[1]);
      pair_start_reg[1]  <= earlier(first_start_reg[2], fit_start_reg[fit_bank]);
      pair_end_reg[0]    <= later(first_end_reg[0], first_end_reg[1]);
      pair_end_reg[1]    <= later(first_end_reg[2], fit_end_reg[fit_bank]);
      span_start_reg     <= earlier(pair_start_reg[0], pair_start_reg[1]);
      span_end_reg       <= later(pair_end_reg[0], pair_end_reg[1]);
      has_span_reg       <= {has_span_reg[1], has_span_reg[0] | fit_on_reg[fit_bank], |gate_enable};
    end
  end

  // Window bounds as offsets from the trigger, one more stage
  wire [REL_W-1:0] span_start = {span_start_reg[OFFSET_W-1], span_start_reg};
  wire [REL_W-1:0] span_end = {span_end_reg[OFFSET_W-1], span_end_reg};
  wire [REL_W-1:0] post_length = {{(REL_W - WINDOW_W) {1'b0}}, post_window};
  wire [REL_W-1:0] done_length = (post_length > SHIFT_SAMPLES) ? post_length : SHIFT_SAMPLES;

  reg              bound_has_span_reg;
  reg  [REL_W-1:0] pre_at_reg;
  reg  [REL_W-1:0] peak_from_reg;
  reg  [REL_W-1:0] span_first_reg;
  reg  [REL_W-1:0] span_last_reg;
  reg  [REL_W-1:0] guard_first_reg;
  reg  [REL_W-1:0] shift_last_reg;
  reg  [REL_W-1:0] post_last_reg;
  reg  [REL_W-1:0] done_at_reg;
  reg  [SUM_W-1:0] above_start_reg;
  reg  [SUM_W-1:0] below_start_reg;

  // Q - 16*(LIMIT + 1) >= 0 when the mean is above the limit, Q + 16*LIMIT < 0
  // when it is below its negative
  wire [SUM_W-1:0] limit_scaled = {{(SUM_W - LIMIT_W - 4) {1'b0}}, limit, 4'b0000};
  wire [SUM_W-1:0] limit_above = ~limit_scaled - {{(SUM_W - 5) {1'b0}}, 5'd15};

  always @(posedge clk) begin
    if (!rst_n) begin
      bound_has_span_reg <= 1'b0;
    end else begin
      bound_has_span_reg <= has_span_reg[2];
    end
    pre_at_reg      <= span_start - REL_ONE;
    peak_from_reg   <= span_start[REL_W-1] ? span_start : {REL_W{1'b0}};
    span_first_reg  <= span_start;
    span_last_reg   <= span_end;
    guard_first_reg <= span_end - REL_ONE;
    shift_last_reg  <= span_end + SHIFT_SAMPLES;
    post_last_reg   <= span_end + post_length;
    done_at_reg     <= span_end + done_length;
    above_start_reg <= limit_above;
    below_start_reg <= limit_scaled;
  end

  // Edge detector on the live stream
  wire               rise_live;
  wire               peak_live;
  wire               steep_live;
  wire [LEVEL_W-1:0] rise_level_live;

  kp_pu_edge u_edge (
      .clk       (clk),
      .rst_n     (rst_n),
      .y         (cond_y),
      .valid     (cond_valid),
      .threshold (threshold),
      .rise      (rise_live),
      .peak      (peak_live),
      .steep     (steep_live),
      .rise_level(rise_level_live)
  );

  // Rises and peaks delayed to the delay-line stream. The line is cleared at
  // reset, so no index before it holds a rise. Steep rises only go as far as
  // the shift guard's tap.
  reg [ RISE_DELAY-1:0] rise_line_reg;
  reg [ RISE_DELAY-1:0] peak_line_reg;
  reg [STEEP_DELAY-1:0] steep_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rise_line_reg  <= {RISE_DELAY{1'b0}};
      peak_line_reg  <= {RISE_DELAY{1'b0}};
      steep_line_reg <= {STEEP_DELAY{1'b0}};
    end else begin
      rise_line_reg  <= {rise_line_reg[RISE_DELAY-2:0], rise_live};
      peak_line_reg  <= {peak_line_reg[RISE_DELAY-2:0], peak_live};
      steep_line_reg <= {steep_line_reg[STEEP_DELAY-2:0], steep_live};
    end
  end

  // Delayed stream, index n in cycle n + 76, as the integrators see it
  reg [Y_W-1:0] y_reg;
  reg           valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      y_reg     <= {Y_W{1'b0}};
      valid_reg <= 1'b0;
    end else begin
      y_reg     <= line_y;
      valid_reg <= line_valid;
    end
  end

  // First PU_IN edge of each event for recovery
  reg [CUT_DELAY*LEVEL_W-1:0] level_line_reg;

  always @(posedge clk) begin
    level_line_reg <= {level_line_reg[(CUT_DELAY-1)*LEVEL_W-1:0], rise_level_live};
  end

  kp_pu_cut #(
      .REL_W(REL_W)
  ) u_cut (
      .clk           (clk),
      .rst_n         (rst_n),
      .take          (|slot_trigger),
      .cfg_has_span  (bound_has_span_reg),
      .cfg_peak_from (peak_from_reg),
      .cfg_span_first(span_first_reg),
      .cfg_span_last (span_last_reg),
      .rise          (rise_line_reg[CUT_DELAY-1]),
      .peak          (peak_line_reg[CUT_DELAY-1]),
      .rise_level    (level_line_reg[(CUT_DELAY-1)*LEVEL_W+:LEVEL_W]),
      .cut_valid     (cut_valid),
      .cut_offset    (cut_offset),
      .cut_peak_age  (cut_peak_age),
      .cut_level     (cut_level)
  );

  wire rise_now = rise_line_reg[RISE_DELAY-1];
  wire peak_now = peak_line_reg[RISE_DELAY-1];
  wire steep_ahead = steep_line_reg[STEEP_DELAY-1];

  // Samples since the last rise, the current one included
  reg [WINDOW_W-1:0] quiet_reg;
  wire [WINDOW_W-1:0] quiet = rise_now ? {WINDOW_W{1'b0}} :
      (quiet_reg == QUIET_MAX) ? QUIET_MAX : quiet_reg + QUIET_ONE;

  always @(posedge clk) begin
    if (!rst_n) begin
      quiet_reg <= QUIET_MAX;
    end else begin
      quiet_reg <= quiet;
    end
  end

  // Slots
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_slot
      wire pre_flag;
      wire in_flag;

      kp_pu_slot #(
          .REL_W(REL_W),
          .SUM_W(SUM_W)
      ) u_slot (
          .clk            (clk),
          .rst_n          (rst_n),
          .take           (slot_trigger[slot]),
          .recovered      (slot_recovered[slot]),
          .free           (slot_release[slot]),
          .cfg_has_span   (bound_has_span_reg),
          .cfg_pre_at     (pre_at_reg),
          .cfg_peak_from  (peak_from_reg),
          .cfg_span_first (span_first_reg),
          .cfg_span_last  (span_last_reg),
          .cfg_guard_first(guard_first_reg),
          .cfg_shift_last (shift_last_reg),
          .cfg_post_last  (post_last_reg),
          .cfg_done_at    (done_at_reg),
          .cfg_pre_window (pre_window),
          .cfg_detector_on(threshold != {`KP_PU_THR_W{1'b0}}),
          .cfg_limit_on   (limit != {LIMIT_W{1'b0}}),
          .cfg_above_start(above_start_reg),
          .cfg_below_start(below_start_reg),
          .y              (y_reg),
          .valid          (valid_reg),
          .rise           (rise_now),
          .peak           (peak_now),
          .steep_ahead    (steep_ahead),
          .quiet          (quiet),
          .pu_pre         (pre_flag),
          .pu_in          (in_flag),
          .shift_valid    (shift_valid[slot]),
          .shift_reject   (shift_reject[slot]),
          .late_valid     (late_valid[slot]),
          .pu_post        (pu_post[slot]),
          .shift_value    (shift_value[slot*FIELD_W+:FIELD_W])
      );

      assign slot_reason[slot*REASON_W+:REASON_W] = {
        {(REASON_W - `KP_REASON_PU_IN - 1) {1'b0}}, in_flag, pre_flag, {`KP_REASON_PU_PRE{1'b0}}
      };
    end
  endgenerate

endmodule
