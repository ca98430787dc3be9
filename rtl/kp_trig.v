// Leading-edge arm, constant-fraction trigger, event tracking and live time
//
// The channel arms where the conditioned signal crosses the threshold, once it
// has fallen below half of it after the last event, or, with STEP_ARM on, where
// the raw sample rises by the threshold over the one before.
// The CFD signal is formed in two stages and its zero crossing is resolved in
// the arm stage, one index behind the arm decision, which is enough because a
// crossing can only change whether the following index is inside the event. A
// six-stage bisection then finds the fine time between the two samples around
// the crossing, and the trigger leaves with the timestamp latched at its end.
`include "kp_defs.vh"

module kp_trig #(
    // Depth of the bank history; its top bit is the bank of a slot trigger
    parameter HISTORY_W = `KP_TRIG_LAG + 1
) (
    input wire clk,
    input wire rst_n,

    // Configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`KP_CH_CFG_W-1:0] cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                    cfg_pending,
    output wire                    cfg_take,
    input  wire                    run,
    input  wire [  `KP_TIME_W-1:0] time_lagged,

    // Fit settings of both banks and the active bank history, whose bit
    // HISTORY_W - 1 is the bank that a slot trigger in this cycle latches
    input wire [2*`KP_FIT_SET_W-1:0] fit_setting,
    input wire [      HISTORY_W-1:0] bank_history,

    // Conditioned and raw sample, index n in cycle n + 1, and its level in
    // cycle n + 2
    input wire [     `KP_Y_W-1:0] cond_y,
    input wire [`KP_SAMPLE_W-1:0] cond_x,
    input wire                    cond_valid,
    input wire                    level_over,
    input wire                    level_quiet,

    // Slots and restorer
    input  wire slot_free,
    output wire event_busy,
    output wire tail_hold,
    output wire live,

    // Trigger to the integrators
    output wire                  trig_valid,
    output wire [`KP_TIME_W-1:0] trig_time,
    output wire [`KP_FINE_W-1:0] trig_fine
);

  // Sizes
  localparam Y_W = `KP_Y_W;
  localparam SAMPLE_W = `KP_SAMPLE_W;
  localparam THR_W = 14;
  localparam STEP_W = SAMPLE_W + 1;
  localparam FRAC_W = `KP_FRAC_W;
  localparam FINE_W = `KP_FINE_W;
  localparam TIME_W = `KP_TIME_W;
  localparam DELAY_W = 5;
  localparam MAX_DELAY = 32;
  localparam TIMEOUT_W = 10;
  localparam HOLDOFF_W = 11;
  localparam FREEZE_W = 12;
  localparam GUARD_W = 10;
  localparam NUM_WINDOWS = 6;
  localparam NUM_PAIRS = NUM_WINDOWS / 2;
  localparam WINDOW_STRIDE = 32;

  // CFD arithmetic: |64*y| and |F*y| stay below 2^26, and a difference of two
  // y values, which the step reference forms, below 2^27
  localparam CFD_W = 29;
  localparam REM_W = CFD_W;
  localparam DIFF_W = CFD_W + 2;

  // Event length after the trigger sample, and the settling after a new set
  localparam SPAN_W = HOLDOFF_W;
  localparam SETTLE_W = 3;
  localparam [SETTLE_W-1:0] SETTLE_AFTER_TAKE = 2;
  localparam [SETTLE_W-1:0] SETTLE_AFTER_RESET = 6;

  localparam [TIMEOUT_W-1:0] TIMEOUT_ONE = 1;
  localparam [SPAN_W-1:0] SPAN_ONE = 1;
  localparam [SETTLE_W-1:0] SETTLE_ONE = 1;
  localparam PENDING_W = 2;
  localparam [PENDING_W-1:0] PENDING_READY = 3;
  localparam [PENDING_W-1:0] PENDING_ONE = 1;
  localparam [FINE_W-1:0] FINE_ONE = 1;
  localparam [THR_W-1:0] THR_ONE = 1;
  localparam [SPAN_W-1:0] PRE_TRIGGER = `KP_PRE_TRIGGER;
  localparam [SPAN_W-1:0] FIT_SPAN_EXTRA = `KP_PRE_TRIGGER + `KP_FIT_CLOSE_LAG - 1;

  // A trigger reaches the slots FINE_W cycles after we decide it, and the
  // event length it loads is formed two cycles before that
  localparam FIT_BANK_TAP = HISTORY_W - 1 - FINE_W - 2;

  // Tail hold ages saturate above the largest timeout and guard
  localparam END_AGE_W = FREEZE_W + 1;
  localparam REARM_AGE_W = GUARD_W + 1;
  localparam [END_AGE_W-1:0] END_AGE_MAX = {END_AGE_W{1'b1}};
  localparam [END_AGE_W-1:0] END_AGE_ONE = 1;
  localparam [REARM_AGE_W-1:0] REARM_AGE_MAX = {REARM_AGE_W{1'b1}};
  localparam [REARM_AGE_W-1:0] REARM_AGE_ONE = 1;

  generate
    if (FIT_BANK_TAP < 0) begin : g_bad_history
      kp_trig_history_too_short u_error ();
    end
  endgenerate

  // Configuration fields
  wire                 enable = cfg[`KP_CFG_ENABLE];
  wire [   FRAC_W-1:0] fraction = cfg[`KP_CFG_CFD_FRAC_LSB+:FRAC_W];
  wire [  DELAY_W-1:0] delay_minus_one = cfg[`KP_CFG_CFD_DELAY_LSB+:DELAY_W];
  wire [TIMEOUT_W-1:0] arm_timeout = cfg[`KP_CFG_ARM_TMO_LSB+:TIMEOUT_W];
  wire [HOLDOFF_W-1:0] holdoff = cfg[`KP_CFG_HOLDOFF_LSB+:HOLDOFF_W];
  wire [ FREEZE_W-1:0] freeze_timeout = cfg[`KP_CFG_FREEZE_LSB+:FREEZE_W];
  wire [  GUARD_W-1:0] tail_guard = cfg[`KP_CFG_TAIL_GUARD_LSB+:GUARD_W];
  wire [    THR_W-1:0] arm_thr = cfg[`KP_CFG_ARM_THR_LSB+:THR_W];
  wire                 step_on = cfg[`KP_CFG_STEP_ARM];

  // Event length from the enabled gates, the peak window and the fit window's
  // close offset: the crossing index and the max(HOLDOFF, Emax + 65) - 1
  // indices after it are inside the event. Three stages suffice, because no
  // trigger can follow a new set sooner.
  reg  [   SPAN_W-1:0] window_span_reg                                       [0:NUM_WINDOWS-1];
  reg  [   SPAN_W-1:0] pair_span_reg                                         [  0:NUM_PAIRS-1];
  reg  [   SPAN_W-1:0] holdoff_span_reg;
  reg  [   SPAN_W-1:0] fit_span_reg                                          [            0:1];
  reg  [   SPAN_W-1:0] late_span_reg;
  reg  [   SPAN_W-1:0] span_reg;
  reg                  span_zero_reg;

  genvar window;
  generate
    for (window = 0; window < NUM_WINDOWS; window = window + 1) begin : g_window
      // An end of -64..1023 plus 64 fits SPAN_W bits, so the sign is not needed
      wire [SPAN_W-1:0] stop = cfg[`KP_CFG_GATE_TOTAL+window*WINDOW_STRIDE+
          `KP_CFG_GATE_END_OFS+:SPAN_W];
      wire on = cfg[`KP_CFG_GATE_TOTAL+window*WINDOW_STRIDE+`KP_CFG_GATE_ENABLE_OFS];
      wire [SPAN_W-1:0] stop_span = stop + PRE_TRIGGER;

      always @(posedge clk) begin
        if (!rst_n) begin
          window_span_reg[window] <= {SPAN_W{1'b0}};
        end else if (on) begin
          window_span_reg[window] <= stop_span;
        end else begin
          window_span_reg[window] <= {SPAN_W{1'b0}};
        end
      end
    end

    for (window = 0; window < NUM_PAIRS; window = window + 1) begin : g_pair
      wire [SPAN_W-1:0] first = window_span_reg[2*window];
      wire [SPAN_W-1:0] second = window_span_reg[2*window+1];

      always @(posedge clk) begin
        if (!rst_n) begin
          pair_span_reg[window] <= {SPAN_W{1'b0}};
        end else begin
          pair_span_reg[window] <= (first > second) ? first : second;
        end
      end
    end

    // FIT_END + 24 + 64 is FIT_START + 64 + FIT_LEN + 23, at most 1111
    for (window = 0; window < 2; window = window + 1) begin : g_fit_span
      localparam LSB = window * `KP_FIT_SET_W;
      wire on = fit_setting[LSB+`KP_FIT_SET_ENABLE];
      wire [SPAN_W-1:0] start = fit_setting[LSB+`KP_FIT_SET_START_LSB+:SPAN_W];
      wire [SPAN_W-1:0] length = {
        {(SPAN_W - `KP_FIT_LEN_W) {1'b0}}, fit_setting[LSB+`KP_FIT_SET_LEN_LSB+:`KP_FIT_LEN_W]
      };

      always @(posedge clk) begin
        if (!rst_n || !on) begin
          fit_span_reg[window] <= {SPAN_W{1'b0}};
        end else begin
          fit_span_reg[window] <= start + length + FIT_SPAN_EXTRA;
        end
      end
    end
  endgenerate

  // The fit window comes from the bank that the trigger will latch. The
  // trigger reads span_reg, whose inputs here are formed two cycles earlier.
  wire fit_bank = bank_history[FIT_BANK_TAP];
  wire [SPAN_W-1:0] fit_span = fit_span_reg[fit_bank];

  wire [SPAN_W-1:0] span_gates = (pair_span_reg[0] > pair_span_reg[1]) ? pair_span_reg[0] :
                                 pair_span_reg[1];
  wire [SPAN_W-1:0] span_late = (pair_span_reg[2] > late_span_reg) ? pair_span_reg[2] :
                                late_span_reg;
  wire [SPAN_W-1:0] span_next = (span_gates > span_late) ? span_gates : span_late;

  always @(posedge clk) begin
    if (!rst_n) begin
      holdoff_span_reg <= {SPAN_W{1'b0}};
      late_span_reg    <= {SPAN_W{1'b0}};
      span_reg         <= {SPAN_W{1'b0}};
      span_zero_reg    <= 1'b1;
    end else begin
      holdoff_span_reg <= (holdoff == {HOLDOFF_W{1'b0}}) ? {SPAN_W{1'b0}} : holdoff - SPAN_ONE;
      late_span_reg    <= (fit_span > holdoff_span_reg) ? fit_span : holdoff_span_reg;
      span_reg         <= span_next;
      span_zero_reg    <= span_next == {SPAN_W{1'b0}};
    end
  end

  // Delay line of y for the CFD, cleared so that y before index 0 reads 0
  reg  [MAX_DELAY*Y_W-1:0] line_reg;
  wire [          Y_W-1:0] delayed_y = line_reg[delay_minus_one*Y_W+:Y_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      line_reg <= {MAX_DELAY * Y_W{1'b0}};
    end else begin
      line_reg <= {line_reg[(MAX_DELAY-1)*Y_W-1:0], cond_y};
    end
  end

  // CFD stage 1: y[n - D] and the fraction product in two partial sums.
  // We add F times the complement of y and then F itself, which is -F*y.
  wire [CFD_W-1:0] y_wide = {{(CFD_W - Y_W) {cond_y[Y_W-1]}}, cond_y};
  wire [CFD_W-1:0] y_not = ~y_wide;
  wire [CFD_W-1:0] term0 = fraction[0] ? y_not : {CFD_W{1'b0}};
  wire [CFD_W-1:0] term1 = fraction[1] ? {y_not[CFD_W-2:0], 1'b0} : {CFD_W{1'b0}};
  wire [CFD_W-1:0] term2 = fraction[2] ? {y_not[CFD_W-3:0], 2'b0} : {CFD_W{1'b0}};
  wire [CFD_W-1:0] term3 = fraction[3] ? {y_not[CFD_W-4:0], 3'b0} : {CFD_W{1'b0}};
  wire [CFD_W-1:0] term4 = fraction[4] ? {y_not[CFD_W-5:0], 4'b0} : {CFD_W{1'b0}};
  wire [CFD_W-1:0] term5 = fraction[5] ? {y_not[CFD_W-6:0], 5'b0} : {CFD_W{1'b0}};

  // Carry word of a carry-save layer: the bitwise majority, one place up
  function automatic [CFD_W-1:0] carry_of(input reg [CFD_W-1:0] a, input reg [CFD_W-1:0] b,
                                          input reg [CFD_W-1:0] c);
    carry_of = ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  // One carry-save layer ahead of each carry chain
  wire [CFD_W-1:0] low_save = term0 ^ term1 ^ term2;
  wire [CFD_W-1:0] low_carry = carry_of(term0, term1, term2);
  wire [CFD_W-1:0] high_save = term3 ^ term4 ^ term5;
  wire [CFD_W-1:0] high_carry = carry_of(term3, term4, term5);

  reg  [CFD_W-1:0] delayed_reg;
  reg  [CFD_W-1:0] low_reg;
  reg  [CFD_W-1:0] high_reg;

  always @(posedge clk) begin
    delayed_reg <= {{(CFD_W - Y_W - FRAC_W) {delayed_y[Y_W-1]}}, delayed_y, fraction};
    low_reg     <= low_save + low_carry;
    high_reg    <= high_save + high_carry;
  end

  // CFD stage 2: s = 64*y[n - D] - F*y[n]
  wire [CFD_W-1:0] cfd_save = delayed_reg ^ low_reg ^ high_reg;
  wire [CFD_W-1:0] cfd_carry = carry_of(delayed_reg, low_reg, high_reg);

  reg  [CFD_W-1:0] cfd_reg;
  reg  [CFD_W-1:0] cfd_prev_reg;

  always @(posedge clk) begin
    cfd_reg      <= cfd_save + cfd_carry;
    cfd_prev_reg <= cfd_reg;
  end

  // Step reference K = (64 - F)*y[m-1] for an arm at index m, ready in the arm
  // stage of m. It is formed from 64*y[m-1] + F and the fraction sums of
  // y[m-1], which stand in the stage-1 registers one cycle earlier.
  wire [Y_W-1:0] y_before = line_reg[Y_W-1:0];
  wire [CFD_W-1:0] before_scaled = {{(CFD_W - Y_W - FRAC_W) {y_before[Y_W-1]}}, y_before, fraction};
  wire [CFD_W-1:0] ref_save = before_scaled ^ low_reg ^ high_reg;
  wire [CFD_W-1:0] ref_carry = carry_of(before_scaled, low_reg, high_reg);

  reg [CFD_W-1:0] ref_next_reg;
  reg [CFD_W-1:0] ref_held_reg;

  always @(posedge clk) begin
    ref_next_reg <= ref_save + ref_carry;
  end

  // Arm stage inputs for index n. RUN is delayed to the index taken at the
  // edge where its write lands.
  reg       valid_reg;
  reg       over_prev_reg;
  reg [1:0] run_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg     <= 1'b0;
      over_prev_reg <= 1'b1;
      run_reg       <= 2'b00;
    end else begin
      valid_reg     <= cond_valid;
      over_prev_reg <= level_over;
      run_reg       <= {run_reg[0], run};
    end
  end

  // Raw step x[n] - x[n-1], subtracted in cycle n + 1 and compared in the arm
  // stage. The threshold comes from the active set without the take bypass,
  // because no index from a take to two after it can arm.
  reg  [SAMPLE_W-1:0] x_prev_reg;
  reg  [  STEP_W-1:0] step_reg;
  reg                 step_valid_reg;

  wire [  STEP_W-1:0] x_wide = {cond_x[SAMPLE_W-1], cond_x};
  wire [  STEP_W-1:0] x_prev_wide = {x_prev_reg[SAMPLE_W-1], x_prev_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      x_prev_reg     <= {SAMPLE_W{1'b0}};
      step_reg       <= {STEP_W{1'b0}};
      step_valid_reg <= 1'b0;
    end else begin
      x_prev_reg     <= cond_x;
      step_reg       <= x_wide - x_prev_wide;
      step_valid_reg <= cond_valid & valid_reg;
    end
  end

  wire [THR_W-1:0] step_thr = (arm_thr == {THR_W{1'b0}}) ? THR_ONE : arm_thr;
  wire step_over = step_valid_reg & ($signed(step_reg) >= $signed({1'b0, step_thr}));

  // Fine-time pipeline, declared here for the slot count of the arm stage
  reg [FINE_W-1:0] fine_reg[0:FINE_W-1];
  reg [REM_W-1:0] rem_reg[0:FINE_W-1];
  reg [REM_W-1:0] diff_reg[0:FINE_W-1];
  reg [FINE_W-1:0] stage_valid_reg;
  reg [TIME_W-1:0] time_reg;

  // Arm stage: the crossing at n - 1 first, then the arm at n
  reg pend_reg;
  reg [TIMEOUT_W-1:0] pend_left_reg;
  reg [SPAN_W-1:0] event_left_reg;
  reg [SETTLE_W-1:0] settle_reg;

  // Step reference flags of the pending arm, and s' = s - K of the search
  reg ref_event_reg;
  reg ref_first_reg;
  reg [CFD_W-1:0] shifted_reg;
  reg [CFD_W-1:0] shifted_prev_reg;
  reg [CFD_W-1:0] shifted_first_reg;

  // The search runs on s' after a step arm, on s after a level arm alone
  wire [CFD_W-1:0] search_now = ref_event_reg ? shifted_reg : cfd_reg;
  wire [CFD_W-1:0] search_prev = !ref_event_reg ? cfd_prev_reg :
                                 ref_first_reg ? shifted_first_reg : shifted_prev_reg;
  wire crossing = search_prev[CFD_W-1] & !search_now[CFD_W-1];
  wire trigger = pend_reg & crossing;
  wire pend_stays = pend_reg & !crossing & (pend_left_reg != {TIMEOUT_W{1'b0}});

  // s' = s - K beside s. Stage 2 of an index runs in that index's arm stage,
  // before its arm is known, so it takes the K formed for an arm there unless
  // a step search goes on, which rules the arm out; then it takes the K held
  // at the arm. s'[a-1] is formed apart, from s[a-1].
  wire ref_pending = ref_event_reg & pend_stays;
  wire [CFD_W-1:0] ref_used = ref_pending ? ref_held_reg : ref_next_reg;
  wire [CFD_W-1:0] ref_not = ~ref_used;
  wire [CFD_W-1:0] shifted_save = cfd_save ^ cfd_carry ^ ref_not;
  wire [CFD_W-1:0] shifted_carry = carry_of(
      cfd_save, cfd_carry, ref_not
  ) | {{(CFD_W - 1) {1'b0}}, 1'b1};

  always @(posedge clk) begin
    shifted_reg       <= shifted_save + shifted_carry;
    shifted_prev_reg  <= shifted_reg;
    shifted_first_reg <= cfd_reg - ref_next_reg;
  end

  wire event_in = trigger ? !span_zero_reg : (event_left_reg != {SPAN_W{1'b0}});
  wire [SPAN_W-1:0] event_left = trigger ? span_reg : event_left_reg;
  wire idle = !pend_stays & !event_in;

  // A slot stays counted as free until the integrators see the trigger
  wire in_flight = trigger | (|stage_valid_reg);
  wire slot_open = slot_free & !in_flight;

  // A commit whose write completes at edge w reaches the arm stage with index
  // w - 2, and the set applies from index w + 1 at the earliest: it waits here
  // for three cycles of pending, counted again after each take. The integrators
  // latch the set when the trigger reaches them, so a take also waits for the
  // trigger in flight; with short events it could otherwise overtake it.
  reg [PENDING_W-1:0] pending_age_reg;
  wire take = cfg_pending & (pending_age_reg == PENDING_READY) & idle & !in_flight;

  // The CFD stages take a new fraction and delay two indices after the take,
  // so the channel does not arm at the take index or the two after it. After
  // reset the same wait covers the event length stages.
  // After an event the signal has to fall below half the threshold before the
  // level rule can arm again, so that the noisy tail of a late pile-up does not
  // arm it. A take counts as re-armed. The step rule does not wait for this,
  // and with it on the wait is live.
  reg rearmed_reg;
  wire rearmed = rearmed_reg | take | (idle & level_quiet);

  wire step_ready = enable & run_reg[1] & valid_reg & idle & slot_open & !take &
                    (settle_reg == {SETTLE_W{1'b0}});
  wire available = step_ready & rearmed;
  wire level_arm = available & !over_prev_reg & level_over;
  wire step_hit = step_on & step_over;
  wire step_arm = step_hit & step_ready;
  wire arm = level_arm | step_arm;
  wire live_now = step_on ? step_ready : available;
  wire [TIMEOUT_W-1:0] timeout_used = (arm_timeout == {TIMEOUT_W{1'b0}}) ? TIMEOUT_ONE :
      arm_timeout;

  wire [ SETTLE_W-1:0] settle_count = (settle_reg == {SETTLE_W{1'b0}}) ? settle_reg :
                                      settle_reg - SETTLE_ONE;

  // Tail hold: from the end of an event until TAIL_GUARD indices after the
  // re-arm, and never past FREEZE_TIMEOUT indices after the end. The hold is
  // off at a take, so the set of the take index does not matter.
  // Events armed by a step before the re-arm keep the age of the first end
  // running. Otherwise pulses at a high rate on a lane whose baseline has
  // stepped would hold the restorer forever, and it could never follow.
  reg [END_AGE_W-1:0] end_age_reg;
  reg [REARM_AGE_W-1:0] rearm_age_reg;
  reg chained_reg;

  wire within_event = !idle | arm;
  wire chained = arm ? !rearmed : chained_reg;
  wire [REARM_AGE_W-1:0] rearm_age = rearmed_reg ? rearm_age_reg : {REARM_AGE_W{1'b0}};
  wire guard_open = !rearmed | (rearm_age < {1'b0, tail_guard});
  wire hold = (tail_guard != {GUARD_W{1'b0}}) & !within_event & !take &
              (end_age_reg <= {1'b0, freeze_timeout}) & guard_open;

  reg busy_reg;
  reg hold_reg;
  reg live_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_reg        <= 1'b0;
      ref_event_reg   <= 1'b0;
      ref_first_reg   <= 1'b0;
      ref_held_reg    <= {CFD_W{1'b0}};
      pend_left_reg   <= {TIMEOUT_W{1'b0}};
      event_left_reg  <= {SPAN_W{1'b0}};
      settle_reg      <= SETTLE_AFTER_RESET;
      rearmed_reg     <= 1'b1;
      pending_age_reg <= {PENDING_W{1'b0}};
      end_age_reg     <= END_AGE_MAX;
      chained_reg     <= 1'b0;
      rearm_age_reg   <= REARM_AGE_MAX;
      busy_reg        <= 1'b1;
      hold_reg        <= 1'b0;
      live_reg        <= 1'b0;
    end else begin
      pend_reg <= pend_stays | arm;
      ref_first_reg <= arm & step_hit;
      if (arm) begin
        ref_event_reg <= step_hit;
        ref_held_reg  <= ref_next_reg;
        pend_left_reg <= timeout_used;
      end else if (pend_stays) begin
        pend_left_reg <= pend_left_reg - TIMEOUT_ONE;
      end

      event_left_reg <= event_in ? event_left - SPAN_ONE : {SPAN_W{1'b0}};

      settle_reg <= (take && (settle_count < SETTLE_AFTER_TAKE)) ? SETTLE_AFTER_TAKE : settle_count;
      rearmed_reg <= rearmed & !arm;

      if (!cfg_pending || take) begin
        pending_age_reg <= {PENDING_W{1'b0}};
      end else if (pending_age_reg != PENDING_READY) begin
        pending_age_reg <= pending_age_reg + PENDING_ONE;
      end

      chained_reg <= chained;
      if (within_event && !chained) begin
        end_age_reg <= END_AGE_ONE;
      end else if (take) begin
        end_age_reg <= END_AGE_MAX;
      end else if (end_age_reg != END_AGE_MAX) begin
        end_age_reg <= end_age_reg + END_AGE_ONE;
      end

      if (rearm_age != REARM_AGE_MAX) begin
        rearm_age_reg <= rearm_age + REARM_AGE_ONE;
      end else begin
        rearm_age_reg <= rearm_age;
      end

      busy_reg <= within_event;
      hold_reg <= hold;
      live_reg <= live_now & !arm;
    end
  end

  assign cfg_take   = take;
  assign event_busy = busy_reg;
  assign tail_hold  = hold_reg;
  assign live       = live_reg;

  // Fine time, first step: s[t] and s[t+1] bracket the crossing. The bisection
  // keeps the remainder of (64*(-s[t]) - 1 - f*d) scaled to the current bit,
  // and the first step folds into one add, s[t] + s[t+1].
  wire [CFD_W-1:0] step_diff = search_now - search_prev;
  wire [CFD_W:0] step_sum = {search_now[CFD_W-1], search_now} + {search_prev[CFD_W-1], search_prev};
  wire first_bit = step_sum[CFD_W];
  wire [CFD_W-1:0] first_rem = first_bit ? ~step_sum[CFD_W-1:0] : ~{search_prev[CFD_W-2:0], 1'b0};

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg[0] <= 1'b0;
    end else begin
      stage_valid_reg[0] <= trigger;
    end
    fine_reg[0] <= {first_bit, {(FINE_W - 1) {1'b0}}};
    rem_reg[0]  <= first_rem;
    diff_reg[0] <= step_diff;
  end

  // Bisection, one bit a stage
  genvar step;
  generate
    for (step = 1; step < FINE_W; step = step + 1) begin : g_step
      wire [DIFF_W-1:0] doubled = {1'b0, rem_reg[step-1], 1'b1};
      wire [DIFF_W-1:0] trial = doubled - {2'b00, diff_reg[step-1]};
      wire              bit_set = !trial[DIFF_W-1];

      always @(posedge clk) begin
        if (!rst_n) begin
          stage_valid_reg[step] <= 1'b0;
        end else begin
          stage_valid_reg[step] <= stage_valid_reg[step-1];
        end
        fine_reg[step] <= fine_reg[step-1] | (FINE_ONE << (FINE_W - 1 - step)) & {FINE_W{bit_set}};
        rem_reg[step]  <= bit_set ? trial[REM_W-1:0] : doubled[REM_W-1:0];
        diff_reg[step] <= diff_reg[step-1];
      end
    end
  endgenerate

  // The timestamp is latched KP_TIME_LAG edges after the port edge of sample t
  always @(posedge clk) begin
    if (stage_valid_reg[FINE_W-2]) begin
      time_reg <= time_lagged;
    end
  end

  assign trig_valid = stage_valid_reg[FINE_W-1];
  assign trig_time  = time_reg;
  assign trig_fine  = fine_reg[FINE_W-1];

endmodule
