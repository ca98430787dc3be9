// Input conditioning: lane register, baseline restorer, conditioned signal and
// lane fault detectors
//
// We subtract the baseline from each valid sample and put the baseline in place
// of an invalid one. The restorer averages 2^k quiet samples taken 16 indices
// late, so that a leading edge is known before its samples could enter the sum.
// An index is busy while the lane is invalid, while the trigger reports the
// channel inside an event or in the tail hold after it, or while the level
// freeze holds off pulses that cannot arm. A finished average reaches the
// subtractor four indices later.
// The stuck-bit and over-range detectors watch the raw lane in the level stage,
// and the drift verdict is formed for every index from the baseline in effect.
`include "kp_defs.vh"

module kp_fe (
    input wire clk,
    input wire rst_n,

    // Converter lane
    input wire [`KP_SAMPLE_W-1:0] s_adc_data,
    input wire                    s_adc_valid,
    input wire                    s_adc_overrange,

    // Active configuration and the shadow it takes; the fault detectors of
    // the lane read the rest
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`KP_CH_CFG_W-1:0] cfg,
    input wire [`KP_CH_CFG_W-1:0] cfg_shadow,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                    cfg_take,
    input wire                    event_busy,
    input wire                    tail_hold,
    input wire                    run,

    // Conditioned sample and its raw value, index n in cycle n + 1
    output wire [     `KP_Y_W-1:0] cond_y,
    output wire [`KP_SAMPLE_W-1:0] cond_x,
    output wire                    cond_valid,
    output wire                    cond_gap,
    output wire                    cond_ovr,

    // Over the arm threshold, and below half of it, index n in cycle n + 2
    output wire level_over,
    output wire level_quiet,

    // Baseline and lane faults. A window ending with sample w flags its stuck
    // bits in cycle w + 5, and a run over the limit at sample n is flagged in
    // cycle n + 3. The drift verdict for index n is in cycle n + 9, where a
    // trigger found at n reaches the slots.
    output wire [`KP_BASELINE_W-1:0] baseline,
    output wire [  `KP_SAMPLE_W-1:0] fault_stuck,
    output wire                      fault_ovr_run,
    output wire                      fault_drift
);

  // Sizes
  localparam SAMPLE_W = `KP_SAMPLE_W;
  localparam FRAC_W = `KP_FRAC_W;
  localparam Y_W = `KP_Y_W;
  localparam BASELINE_W = `KP_BASELINE_W;
  localparam THR_W = 14;
  localparam HOLDOFF_W = 11;
  localparam FREEZE_W = 12;
  localparam LOG2_W = 4;

  // Restorer sum of up to 2^10 samples, count and guard
  localparam LOG2_MIN = 4;
  localparam LOG2_MAX = 10;
  localparam SUM_W = SAMPLE_W + LOG2_MAX;
  localparam COUNT_W = LOG2_MAX;
  localparam GUARD = `KP_GUARD_SAMPLES;
  localparam QUIET_W = 5;
  localparam SCALED_W = SUM_W + FRAC_W;

  // The candidate leaves the history in the restorer cycle, three after the lane
  localparam HISTORY_DEPTH = GUARD + 3;

  // Freeze counters saturate above the largest holdoff and timeout
  localparam SINCE_W = HOLDOFF_W + 1;
  localparam RUN_W = FREEZE_W + 1;

  localparam [QUIET_W-1:0] QUIET_FULL = GUARD;
  localparam [QUIET_W-1:0] QUIET_ONE = 1;
  localparam [SINCE_W-1:0] SINCE_MAX = {SINCE_W{1'b1}};
  localparam [SINCE_W-1:0] SINCE_ONE = 1;
  localparam [RUN_W-1:0] RUN_MAX = {RUN_W{1'b1}};
  localparam [RUN_W-1:0] RUN_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [LOG2_W-1:0] LOG2_LOW = LOG2_MIN;
  localparam [LOG2_W-1:0] LOG2_HIGH = LOG2_MAX;
  localparam [THR_W-1:0] THR_ONE = 1;

  // Configuration fields of the index in the level stage. A set taken there
  // governs that index already, although the register loads at the next edge.
  wire [    THR_W-1:0] arm_thr = cfg_take ? cfg_shadow[`KP_CFG_ARM_THR_LSB+:THR_W] :
                                 cfg[`KP_CFG_ARM_THR_LSB+:THR_W];
  wire [ FREEZE_W-1:0] freeze_timeout = cfg_take ? cfg_shadow[`KP_CFG_FREEZE_LSB+:FREEZE_W] :
                                        cfg[`KP_CFG_FREEZE_LSB+:FREEZE_W];
  wire freeze_half = cfg_take ? cfg_shadow[`KP_CFG_FREEZE_HALF] : cfg[`KP_CFG_FREEZE_HALF];
  wire [HOLDOFF_W-1:0] holdoff = cfg_take ? cfg_shadow[`KP_CFG_HOLDOFF_LSB+:HOLDOFF_W] :
                                 cfg[`KP_CFG_HOLDOFF_LSB+:HOLDOFF_W];
  wire [   LOG2_W-1:0] bl_log2 = cfg_take ? cfg_shadow[`KP_CFG_BL_LOG2_LSB+:LOG2_W] :
                                 cfg[`KP_CFG_BL_LOG2_LSB+:LOG2_W];

  // Lane register
  reg [SAMPLE_W-1:0] lane_data_reg;
  reg lane_valid_reg;
  reg lane_ovr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_data_reg  <= {SAMPLE_W{1'b0}};
      lane_valid_reg <= 1'b0;
      lane_ovr_reg   <= 1'b0;
    end else begin
      lane_data_reg  <= s_adc_data;
      lane_valid_reg <= s_adc_valid;
      lane_ovr_reg   <= s_adc_overrange;
    end
  end

  // Baseline subtraction
  reg  [BASELINE_W-1:0] baseline_reg;
  reg  [       Y_W-1:0] y_reg;
  reg                   valid_reg;
  reg                   gap_reg;
  reg                   ovr_reg;

  wire [       Y_W-1:0] sample_scaled = {lane_data_reg[SAMPLE_W-1], lane_data_reg, {FRAC_W{1'b0}}};
  wire [       Y_W-1:0] baseline_wide = {baseline_reg[BASELINE_W-1], baseline_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      y_reg     <= {Y_W{1'b0}};
      valid_reg <= 1'b0;
      gap_reg   <= 1'b0;
      ovr_reg   <= 1'b0;
    end else begin
      y_reg     <= lane_valid_reg ? sample_scaled - baseline_wide : {Y_W{1'b0}};
      valid_reg <= lane_valid_reg;
      gap_reg   <= !lane_valid_reg;
      ovr_reg   <= lane_valid_reg & lane_ovr_reg;
    end
  end

  assign cond_y     = y_reg;
  assign cond_valid = valid_reg;
  assign cond_gap   = gap_reg;
  assign cond_ovr   = ovr_reg;

  // Level compare, one index behind the output
  reg [Y_W-1:0] level_y_reg;
  reg           level_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      level_y_reg     <= {Y_W{1'b0}};
      level_valid_reg <= 1'b0;
    end else begin
      level_y_reg     <= y_reg;
      level_valid_reg <= valid_reg;
    end
  end

  wire [THR_W-1:0] thr_used = (arm_thr == {THR_W{1'b0}}) ? THR_ONE : arm_thr;
  wire [Y_W-1:0] thr_scaled = {1'b0, thr_used, {FRAC_W{1'b0}}};
  wire [Y_W-1:0] thr_half = {2'b00, thr_used, {(FRAC_W - 1) {1'b0}}};

  wire below_half = $signed(level_y_reg) < $signed(thr_half);

  assign level_over  = level_valid_reg & ($signed(level_y_reg) >= $signed(thr_scaled));
  assign level_quiet = level_valid_reg & below_half;

  // Level freeze, from the re-arm level with FREEZE_HALF
  wire               freeze_over = freeze_half ? level_valid_reg & !below_half : level_over;
  reg  [SINCE_W-1:0] since_over_reg;
  reg  [  RUN_W-1:0] freeze_run_reg;
  reg                quiet_block_reg;

  wire               freeze_cond = freeze_over | (since_over_reg < {1'b0, holdoff});
  wire               freeze_on = freeze_cond & (freeze_run_reg < {1'b0, freeze_timeout});

  always @(posedge clk) begin
    if (!rst_n) begin
      since_over_reg  <= SINCE_MAX;
      freeze_run_reg  <= {RUN_W{1'b0}};
      quiet_block_reg <= 1'b1;
    end else begin
      if (freeze_over) begin
        since_over_reg <= {SINCE_W{1'b0}};
      end else if (since_over_reg != SINCE_MAX) begin
        since_over_reg <= since_over_reg + SINCE_ONE;
      end

      if (!freeze_cond) begin
        freeze_run_reg <= {RUN_W{1'b0}};
      end else if (freeze_run_reg != RUN_MAX) begin
        freeze_run_reg <= freeze_run_reg + RUN_ONE;
      end

      quiet_block_reg <= !level_valid_reg | freeze_on;
    end
  end

  // Sample history for the guard
  reg  [HISTORY_DEPTH*SAMPLE_W-1:0] history_reg;
  wire [              SAMPLE_W-1:0] candidate = history_reg[HISTORY_DEPTH*SAMPLE_W-1-:SAMPLE_W];

  always @(posedge clk) begin
    history_reg <= {history_reg[(HISTORY_DEPTH-1)*SAMPLE_W-1:0], lane_data_reg};
  end

  assign cond_x = history_reg[SAMPLE_W-1:0];

  // Restorer, one index behind the level stage. A take restarts the sum before
  // the candidate of its own index.
  reg [LOG2_W-1:0] log2_reg;
  reg restart_reg;
  reg [QUIET_W-1:0] quiet_reg;
  reg [SUM_W-1:0] sum_reg;
  reg [COUNT_W-1:0] count_reg;

  wire [  LOG2_W-1:0] log2_clamped = (bl_log2 < LOG2_LOW) ? LOG2_LOW :
                                     (bl_log2 > LOG2_HIGH) ? LOG2_HIGH : bl_log2;
  wire busy = quiet_block_reg | event_busy | tail_hold;
  wire add = !busy & (quiet_reg == QUIET_FULL);
  wire [SUM_W-1:0] sum_base = restart_reg ? {SUM_W{1'b0}} : sum_reg;
  wire [COUNT_W-1:0] count_base = restart_reg ? {COUNT_W{1'b0}} : count_reg;
  wire [SUM_W-1:0] sum_next = sum_base + {{(SUM_W - SAMPLE_W) {candidate[SAMPLE_W-1]}}, candidate};
  wire [COUNT_W-1:0] count_last = (COUNT_ONE << log2_reg) - COUNT_ONE;
  wire block_done = add & (count_base == count_last);
  wire [SCALED_W-1:0] sum_scaled = {sum_next, {FRAC_W{1'b0}}};
  // The average fits the baseline width; the bits above it are sign copies
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SCALED_W-1:0] average = $unsigned($signed(sum_scaled) >>> log2_reg);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      log2_reg     <= LOG2_LOW;
      restart_reg  <= 1'b0;
      quiet_reg    <= {QUIET_W{1'b0}};
      sum_reg      <= {SUM_W{1'b0}};
      count_reg    <= {COUNT_W{1'b0}};
      baseline_reg <= {BASELINE_W{1'b0}};
    end else begin
      log2_reg    <= log2_clamped;
      restart_reg <= cfg_take;

      if (busy) begin
        quiet_reg <= {QUIET_W{1'b0}};
      end else if (quiet_reg != QUIET_FULL) begin
        quiet_reg <= quiet_reg + QUIET_ONE;
      end

      if (block_done) begin
        sum_reg   <= {SUM_W{1'b0}};
        count_reg <= {COUNT_W{1'b0}};
      end else if (add) begin
        sum_reg   <= sum_next;
        count_reg <= count_base + COUNT_ONE;
      end else begin
        sum_reg   <= sum_base;
        count_reg <= count_base;
      end

      if (block_done) begin
        baseline_reg <= average[BASELINE_W-1:0];
      end
    end
  end

  assign baseline = baseline_reg;

  // Lane fault settings of the index in the level stage
  localparam WINDOW_W = 16;
  localparam LIMIT_W = 8;
  localparam STUCK_BITS = SAMPLE_W - 1;
  localparam RANGE_W = SAMPLE_W + 1;
  localparam OVR_COUNT_W = LIMIT_W + 1;
  localparam [OVR_COUNT_W-1:0] OVR_COUNT_ONE = 1;
  localparam [OVR_COUNT_W-1:0] OVR_COUNT_MAX = 1 << LIMIT_W;
  localparam [RANGE_W-1:0] RANGE_ONE = 1;

  wire [WINDOW_W-1:0] stuck_window = cfg_take ? cfg_shadow[`KP_CFG_STUCK_WIN_LSB+:WINDOW_W] :
                                     cfg[`KP_CFG_STUCK_WIN_LSB+:WINDOW_W];
  wire [ LIMIT_W-1:0] ovr_limit = cfg_take ? cfg_shadow[`KP_CFG_OVR_RUN_LSB+:LIMIT_W] :
                                  cfg[`KP_CFG_OVR_RUN_LSB+:LIMIT_W];

  // Raw sample and over-range of the index in the level stage
  wire [SAMPLE_W-1:0] level_x = history_reg[2*SAMPLE_W-1-:SAMPLE_W];
  reg level_ovr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      level_ovr_reg <= 1'b0;
    end else begin
      level_ovr_reg <= ovr_reg;
    end
  end

  // Stuck-bit windows. A take restarts the window at its own index. A full
  // window goes on until a sample below the arm threshold, so that it never
  // cuts a pulse, and its count stops at the window length meanwhile.
  localparam WINDOW_COUNT_W = WINDOW_W + 1;
  localparam [WINDOW_COUNT_W-1:0] WINDOW_ONE = 1;

  reg [WINDOW_COUNT_W-1:0] window_count_reg;
  reg [SAMPLE_W-1:0] window_and_reg;
  reg [SAMPLE_W-1:0] window_or_reg;
  reg [SAMPLE_W-1:0] window_min_reg;
  reg [SAMPLE_W-1:0] window_max_reg;
  reg window_done_reg;

  wire [WINDOW_COUNT_W-1:0] window_length = {1'b0, stuck_window};
  wire [WINDOW_COUNT_W-1:0] window_base = cfg_take ? {WINDOW_COUNT_W{1'b0}} : window_count_reg;
  wire [WINDOW_COUNT_W-1:0] window_after = window_base + WINDOW_ONE;
  wire window_sample = level_valid_reg & (stuck_window != {WINDOW_W{1'b0}});
  wire window_first = window_base == {WINDOW_COUNT_W{1'b0}};
  wire window_full = window_after >= window_length;
  wire window_last = window_full & !level_over;
  wire below_min = $signed(level_x) < $signed(window_min_reg);
  wire above_max = $signed(level_x) > $signed(window_max_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      window_count_reg <= {WINDOW_COUNT_W{1'b0}};
      window_and_reg   <= {SAMPLE_W{1'b0}};
      window_or_reg    <= {SAMPLE_W{1'b0}};
      window_min_reg   <= {SAMPLE_W{1'b0}};
      window_max_reg   <= {SAMPLE_W{1'b0}};
      window_done_reg  <= 1'b0;
    end else begin
      window_done_reg <= window_sample & window_last;

      if (stuck_window == {WINDOW_W{1'b0}}) begin
        window_count_reg <= {WINDOW_COUNT_W{1'b0}};
      end else if (!window_sample) begin
        window_count_reg <= window_base;
      end else if (window_last) begin
        window_count_reg <= {WINDOW_COUNT_W{1'b0}};
      end else if (window_full) begin
        window_count_reg <= window_length;
      end else begin
        window_count_reg <= window_after;
      end

      if (window_sample) begin
        window_and_reg <= window_first ? level_x : window_and_reg & level_x;
        window_or_reg  <= window_first ? level_x : window_or_reg | level_x;
        window_min_reg <= (window_first | below_min) ? level_x : window_min_reg;
        window_max_reg <= (window_first | above_max) ? level_x : window_max_reg;
      end
    end
  end

  // Stuck verdict in two stages: range and moved bits, then the rules per bit
  reg [   RANGE_W-1:0] range_reg;
  reg [  SAMPLE_W-1:0] moved_reg;
  reg                  verdict_reg;
  reg [STUCK_BITS-1:0] stuck_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      range_reg   <= {RANGE_W{1'b0}};
      moved_reg   <= {SAMPLE_W{1'b0}};
      verdict_reg <= 1'b0;
    end else begin
      range_reg   <= {window_max_reg[SAMPLE_W-1], window_max_reg} -
                     {window_min_reg[SAMPLE_W-1], window_min_reg};
      moved_reg <= window_and_reg ^ window_or_reg;
      verdict_reg <= window_done_reg;
    end
  end

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < STUCK_BITS; bit_index = bit_index + 1) begin : g_stuck
      wire wide_range = range_reg > (RANGE_ONE << (bit_index + 1));
      wire higher_moved = |moved_reg[SAMPLE_W-1:bit_index+1];

      always @(posedge clk) begin
        if (!rst_n) begin
          stuck_reg[bit_index] <= 1'b0;
        end else begin
          stuck_reg[bit_index] <= verdict_reg & !moved_reg[bit_index] & (wide_range | higher_moved);
        end
      end
    end
  endgenerate

  // The top bit has no higher bit and no range that could judge it
  assign fault_stuck = {1'b0, stuck_reg};

  // Over-range run, counted up to one past the largest limit
  reg [OVR_COUNT_W-1:0] ovr_count_reg;
  reg ovr_fault_reg;

  wire [OVR_COUNT_W-1:0] ovr_count_next = (ovr_count_reg == OVR_COUNT_MAX) ? ovr_count_reg :
                                          ovr_count_reg + OVR_COUNT_ONE;

  always @(posedge clk) begin
    if (!rst_n) begin
      ovr_count_reg <= {OVR_COUNT_W{1'b0}};
      ovr_fault_reg <= 1'b0;
    end else begin
      ovr_count_reg <= level_ovr_reg ? ovr_count_next : {OVR_COUNT_W{1'b0}};
      ovr_fault_reg <= level_ovr_reg & (ovr_limit != {LIMIT_W{1'b0}}) &
                       (ovr_count_next > {1'b0, ovr_limit});
    end
  end

  assign fault_ovr_run = ovr_fault_reg;

  // Drift
  localparam UPDATES = 8;
  localparam UPDATES_W = 4;
  localparam DIST_W = 16;
  localparam SLOPE_W = 16;
  localparam DIFF_W = BASELINE_W + 1;
  localparam MUL_A_W = 32;
  localparam MUL_B_W = 16;
  localparam PRODUCT_W = 48;
  localparam OFFSET_W = `KP_OFFSET_W;
  localparam LENGTH_W = OFFSET_W + 1;
  localparam NUM_GATES = 5;
  localparam GATE_STRIDE = 32;
  localparam THRESHOLD_W = SLOPE_W + 1 + LOG2_MAX + 3;
  localparam TAG_W = THRESHOLD_W + 2;
  localparam [UPDATES_W-1:0] UPDATES_FULL = UPDATES;
  localparam [UPDATES_W-1:0] UPDATES_ONE = 1;
  localparam [LENGTH_W-1:0] LENGTH_ONE = 1;
  localparam [SLOPE_W:0] SLOPE_ONE = 1;
  localparam [LOG2_W-1:0] SLOPE_SHIFT = 3;

  wire [BASELINE_W-1:0] bl_ref = cfg[`KP_CFG_BL_REF_LSB+:BASELINE_W];
  wire bl_capture = cfg[`KP_CFG_BL_REF_CAPTURE];
  wire [DIST_W-1:0] drift_dist = cfg[`KP_CFG_DRIFT_DIST_LSB+:DIST_W];
  wire [SLOPE_W-1:0] drift_slope = cfg[`KP_CFG_DRIFT_SLOPE_LSB+:SLOPE_W];
  wire [     LOG2_W-1:0] slope_log2 = ((cfg[`KP_CFG_BL_LOG2_LSB+:LOG2_W] < LOG2_LOW) ? LOG2_LOW :
                                      (cfg[`KP_CFG_BL_LOG2_LSB+:LOG2_W] > LOG2_HIGH) ? LOG2_HIGH :
                                      cfg[`KP_CFG_BL_LOG2_LSB+:LOG2_W]) + SLOPE_SHIFT;

  // The last eight baselines replaced, and the updates since the last take. A
  // take drops the update of the index before it, which belongs to the old set.
  reg [BASELINE_W-1:0] older_reg[0:UPDATES-1];
  reg [UPDATES_W-1:0] updates_reg;

  always @(posedge clk) begin
    if (block_done) begin
      older_reg[0] <= baseline_reg;
    end
  end

  genvar update;
  generate
    for (update = 1; update < UPDATES; update = update + 1) begin : g_older
      always @(posedge clk) begin
        if (block_done) begin
          older_reg[update] <= older_reg[update-1];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      updates_reg <= {UPDATES_W{1'b0}};
    end else if (cfg_take) begin
      updates_reg <= {UPDATES_W{1'b0}};
    end else if (block_done && (updates_reg != UPDATES_FULL)) begin
      updates_reg <= updates_reg + UPDATES_ONE;
    end
  end

  // Reference captured where RUN rises
  reg                   run_prev_reg;
  reg  [BASELINE_W-1:0] captured_reg;

  wire                  run_rise = run & !run_prev_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_prev_reg <= 1'b0;
      captured_reg <= {BASELINE_W{1'b0}};
    end else begin
      run_prev_reg <= run;
      if (run_rise) begin
        captured_reg <= baseline_reg;
      end
    end
  end

  wire [BASELINE_W-1:0] captured = run_rise ? baseline_reg : captured_reg;
  wire [BASELINE_W-1:0] reference = bl_capture ? captured : bl_ref;

  // Span length from the enabled gates, in four stages
  reg  [ NUM_GATES-1:0] gate_on_reg;
  reg  [  OFFSET_W-1:0] gate_start_reg                                    [0:NUM_GATES-1];
  reg  [  OFFSET_W-1:0] gate_end_reg                                      [0:NUM_GATES-1];

  genvar gate;
  generate
    for (gate = 0; gate < NUM_GATES; gate = gate + 1) begin : g_gate
      wire [OFFSET_W-1:0] start = cfg[`KP_CFG_GATE_TOTAL+gate*GATE_STRIDE+:OFFSET_W];
      wire [OFFSET_W-1:0] stop = cfg[`KP_CFG_GATE_TOTAL+gate*GATE_STRIDE+
          `KP_CFG_GATE_END_OFS+:OFFSET_W];
      wire on = cfg[`KP_CFG_GATE_TOTAL+gate*GATE_STRIDE+`KP_CFG_GATE_ENABLE_OFS];

      always @(posedge clk) begin
        if (!rst_n) begin
          gate_on_reg[gate]    <= 1'b0;
          gate_start_reg[gate] <= {OFFSET_W{1'b0}};
          gate_end_reg[gate]   <= {OFFSET_W{1'b0}};
        end else begin
          gate_on_reg[gate]    <= on;
          gate_start_reg[gate] <= start;
          gate_end_reg[gate]   <= stop;
        end
      end
    end
  endgenerate

  // Pairs, then the three survivors
  reg [2:0] pair_on_reg;
  reg [OFFSET_W-1:0] pair_start_reg[0:2];
  reg [OFFSET_W-1:0] pair_end_reg[0:2];

  generate
    for (gate = 0; gate < 2; gate = gate + 1) begin : g_pair
      wire first_on = gate_on_reg[2*gate];
      wire second_on = gate_on_reg[2*gate+1];
      wire [OFFSET_W-1:0] first_start = gate_start_reg[2*gate];
      wire [OFFSET_W-1:0] second_start = gate_start_reg[2*gate+1];
      wire [OFFSET_W-1:0] first_end = gate_end_reg[2*gate];
      wire [OFFSET_W-1:0] second_end = gate_end_reg[2*gate+1];
      wire take_first_start = !second_on | (first_on & ($signed(
          first_start
      ) < $signed(
          second_start
      )));
      wire take_first_end = !second_on | (first_on & ($signed(first_end) > $signed(second_end)));

      always @(posedge clk) begin
        if (!rst_n) begin
          pair_on_reg[gate]    <= 1'b0;
          pair_start_reg[gate] <= {OFFSET_W{1'b0}};
          pair_end_reg[gate]   <= {OFFSET_W{1'b0}};
        end else begin
          pair_on_reg[gate]    <= first_on | second_on;
          pair_start_reg[gate] <= take_first_start ? first_start : second_start;
          pair_end_reg[gate]   <= take_first_end ? first_end : second_end;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      pair_on_reg[2]    <= 1'b0;
      pair_start_reg[2] <= {OFFSET_W{1'b0}};
      pair_end_reg[2]   <= {OFFSET_W{1'b0}};
    end else begin
      pair_on_reg[2]    <= gate_on_reg[NUM_GATES-1];
      pair_start_reg[2] <= gate_start_reg[NUM_GATES-1];
      pair_end_reg[2]   <= gate_end_reg[NUM_GATES-1];
    end
  end

  wire low_on = pair_on_reg[0] | pair_on_reg[1];
  wire low_first_start = !pair_on_reg[1] | (pair_on_reg[0] & ($signed(
      pair_start_reg[0]
  ) < $signed(
      pair_start_reg[1]
  )));
  wire low_first_end = !pair_on_reg[1] | (pair_on_reg[0] & ($signed(
      pair_end_reg[0]
  ) > $signed(
      pair_end_reg[1]
  )));
  wire [OFFSET_W-1:0] low_start = low_first_start ? pair_start_reg[0] : pair_start_reg[1];
  wire [OFFSET_W-1:0] low_end = low_first_end ? pair_end_reg[0] : pair_end_reg[1];
  wire span_first_start = !pair_on_reg[2] | (low_on & ($signed(
      low_start
  ) < $signed(
      pair_start_reg[2]
  )));
  wire span_first_end = !pair_on_reg[2] | (low_on & ($signed(low_end) > $signed(pair_end_reg[2])));

  reg span_on_reg;
  reg [OFFSET_W-1:0] span_start_reg;
  reg [OFFSET_W-1:0] span_end_reg;
  reg [LENGTH_W-1:0] length_reg;

  wire [LENGTH_W-1:0] span_diff = {span_end_reg[OFFSET_W-1], span_end_reg} -
                                  {span_start_reg[OFFSET_W-1], span_start_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      span_on_reg    <= 1'b0;
      span_start_reg <= {OFFSET_W{1'b0}};
      span_end_reg   <= {OFFSET_W{1'b0}};
      length_reg     <= {LENGTH_W{1'b0}};
    end else begin
      span_on_reg    <= low_on | pair_on_reg[2];
      span_start_reg <= span_first_start ? low_start : pair_start_reg[2];
      span_end_reg   <= span_first_end ? low_end : pair_end_reg[2];
      length_reg     <= span_on_reg ? span_diff + LENGTH_ONE : {LENGTH_W{1'b0}};
    end
  end

  // Slope limit as a product: floor(|dB| * L / 2^(k+3)) > SLOPE exactly when
  // |dB| * L >= (SLOPE + 1) * 2^(k+3)
  reg [SLOPE_W:0] slope_next_reg;
  reg [THRESHOLD_W-1:0] threshold_reg;
  reg slope_on_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      slope_next_reg <= {(SLOPE_W + 1) {1'b0}};
      threshold_reg  <= {THRESHOLD_W{1'b0}};
      slope_on_reg   <= 1'b0;
    end else begin
      slope_next_reg <= {1'b0, drift_slope} + SLOPE_ONE;
      threshold_reg  <= {{(THRESHOLD_W - SLOPE_W - 1) {1'b0}}, slope_next_reg} << slope_log2;
      slope_on_reg   <= drift_slope != {SLOPE_W{1'b0}};
    end
  end

  // Drift pipeline for index n, from the baseline in effect in cycle n
  reg [DIFF_W-1:0] offset_reg;
  reg [DIFF_W-1:0] change_reg;
  reg [DIFF_W-1:0] offset_abs_reg;
  reg [DIFF_W-1:0] change_abs_reg;
  reg [DIFF_W-1:0] change_hold_reg[0:1];
  reg [3:0] armed_reg;
  reg [5:0] far_reg;
  reg fast_reg;
  reg drift_reg;

  wire [DIFF_W-1:0] baseline_diff = {baseline_reg[BASELINE_W-1], baseline_reg};
  wire [DIFF_W-1:0] reference_diff = {reference[BASELINE_W-1], reference};
  wire [DIFF_W-1:0] oldest_diff = {older_reg[UPDATES-1][BASELINE_W-1], older_reg[UPDATES-1]};
  wire signed [MUL_A_W-1:0] multiplicand = $signed(
      {{(MUL_A_W - DIFF_W) {1'b0}}, change_hold_reg[1]}
  );
  wire [DIFF_W-1:0] offset_neg = -offset_reg;
  wire [DIFF_W-1:0] change_neg = -change_reg;
  wire [TAG_W-1:0] slope_tag;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PRODUCT_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      offset_reg         <= {DIFF_W{1'b0}};
      change_reg         <= {DIFF_W{1'b0}};
      offset_abs_reg     <= {DIFF_W{1'b0}};
      change_abs_reg     <= {DIFF_W{1'b0}};
      change_hold_reg[0] <= {DIFF_W{1'b0}};
      change_hold_reg[1] <= {DIFF_W{1'b0}};
      armed_reg          <= 4'b0;
      far_reg            <= 6'b0;
      fast_reg           <= 1'b0;
      drift_reg          <= 1'b0;
    end else begin
      offset_reg <= baseline_diff - reference_diff;
      change_reg <= baseline_diff - oldest_diff;
      offset_abs_reg <= offset_reg[DIFF_W-1] ? offset_neg : offset_reg;
      change_abs_reg <= change_reg[DIFF_W-1] ? change_neg : change_reg;
      change_hold_reg[0] <= change_abs_reg;
      change_hold_reg[1] <= change_hold_reg[0];
      armed_reg <= {armed_reg[2:0], updates_reg == UPDATES_FULL};
      far_reg <= {
        far_reg[4:0],
        (drift_dist != {DIST_W{1'b0}}) & (offset_abs_reg > {{(DIFF_W - DIST_W) {1'b0}}, drift_dist})
      };
      fast_reg <= slope_tag[TAG_W-1] & slope_tag[THRESHOLD_W] & ($unsigned(
          product[MUL_A_W-1:0]
      ) >= {{(MUL_A_W - THRESHOLD_W) {1'b0}}, slope_tag[THRESHOLD_W-1:0]});
      drift_reg <= fast_reg | far_reg[5];
    end
  end

  // Operands in cycle n + 4, product in cycle n + 7. The slope settings ride
  // in the tag, because a set taken just after an event that ends at its
  // trigger index could reach the register before the product.
  /* verilator lint_off PINCONNECTEMPTY */
  kp_mul32x16 #(
      .TAG_W(TAG_W)
  ) u_slope_mul (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (1'b1),
      .in_a       (multiplicand),
      .in_b       ({{(MUL_B_W - LENGTH_W) {1'b0}}, length_reg}),
      .in_tag     ({armed_reg[3], slope_on_reg, threshold_reg}),
      .out_valid  (),
      .out_product(product),
      .out_tag    (slope_tag)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign fault_drift = drift_reg;

endmodule
