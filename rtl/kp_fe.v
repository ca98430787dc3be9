// Input conditioning: lane register, baseline restorer and conditioned signal
//
// We subtract the baseline from each valid sample and put the baseline in place
// of an invalid one. The restorer averages 2^k quiet samples taken 16 indices
// late, so that a leading edge is known before its samples could enter the sum.
// An index is busy while the lane is invalid, while the trigger reports the
// channel inside an event, or while the level freeze holds off pulses that
// cannot arm. A finished average reaches the subtractor four indices later.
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

    // Conditioned sample, index n in cycle n + 1
    output wire [`KP_Y_W-1:0] cond_y,
    output wire               cond_valid,
    output wire               cond_gap,
    output wire               cond_ovr,

    // Over the arm threshold, index n in cycle n + 2
    output wire level_over,

    // Baseline and lane faults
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
  wire [HOLDOFF_W-1:0] holdoff = cfg_take ? cfg_shadow[`KP_CFG_HOLDOFF_LSB+:HOLDOFF_W] :
                                 cfg[`KP_CFG_HOLDOFF_LSB+:HOLDOFF_W];
  wire [   LOG2_W-1:0] bl_log2 = cfg_take ? cfg_shadow[`KP_CFG_BL_LOG2_LSB+:LOG2_W] :
                                 cfg[`KP_CFG_BL_LOG2_LSB+:LOG2_W];

  // Lane register
  reg [SAMPLE_W-1:0] lane_data_reg;
  reg lane_valid_reg;
  reg lane_ovr_reg;
  reg lane_taken_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_data_reg  <= {SAMPLE_W{1'b0}};
      lane_valid_reg <= 1'b0;
      lane_ovr_reg   <= 1'b0;
      lane_taken_reg <= 1'b0;
    end else begin
      lane_data_reg  <= s_adc_data;
      lane_valid_reg <= s_adc_valid;
      lane_ovr_reg   <= s_adc_overrange;
      lane_taken_reg <= 1'b1;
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
      gap_reg   <= lane_taken_reg & !lane_valid_reg;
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
  wire [  Y_W-1:0] thr_scaled = {1'b0, thr_used, {FRAC_W{1'b0}}};

  assign level_over = level_valid_reg & ($signed(level_y_reg) >= $signed(thr_scaled));

  // Level freeze
  reg  [SINCE_W-1:0] since_over_reg;
  reg  [  RUN_W-1:0] freeze_run_reg;
  reg                quiet_block_reg;

  wire               freeze_cond = level_over | (since_over_reg < {1'b0, holdoff});
  wire               freeze_on = freeze_cond & (freeze_run_reg < {1'b0, freeze_timeout});

  always @(posedge clk) begin
    if (!rst_n) begin
      since_over_reg  <= SINCE_MAX;
      freeze_run_reg  <= {RUN_W{1'b0}};
      quiet_block_reg <= 1'b1;
    end else begin
      if (level_over) begin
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

  // Restorer, one index behind the level stage. A take restarts the sum before
  // the candidate of its own index.
  reg [LOG2_W-1:0] log2_reg;
  reg restart_reg;
  reg [QUIET_W-1:0] quiet_reg;
  reg [SUM_W-1:0] sum_reg;
  reg [COUNT_W-1:0] count_reg;

  wire [  LOG2_W-1:0] log2_clamped = (bl_log2 < LOG2_LOW) ? LOG2_LOW :
                                     (bl_log2 > LOG2_HIGH) ? LOG2_HIGH : bl_log2;
  wire busy = quiet_block_reg | event_busy;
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

  // Lane fault detectors are not built yet
  assign fault_stuck = {SAMPLE_W{1'b0}};
  assign fault_ovr_run = 1'b0;
  assign fault_drift = 1'b0;

endmodule
