// Pile-up recovery engine of one channel
//
// The live stream runs through a short history. Once the first pile-up edge of
// an event is known we sum the L samples before its cut as they leave the
// history, and in the same cycles the check window of the decay test from the
// integrators' delayed stream. We judge the recovery conditions and then run
// the tail recursion on one 32 x 16 multiplier: three products of the level,
// then each product fed back with R3, whose three-cycle latency interleaves
// three phases of one sample a cycle. The substitute leaves in step with the
// delayed stream until stop.
`include "kp_defs.vh"

module kp_recover #(
    // Cycles from the live cycle of index n to its edge, and to its substitute
    parameter EDGE_LAG = 11,
    parameter OUT_LAG  = 74
) (
    input wire clk,
    input wire rst_n,

    // Live conditioned stream, index k in cycle k + 1
    input wire [`KP_Y_W-1:0] s_y,
    input wire               s_valid,

    // Delayed stream as the integrators read it before any substitute, index
    // k in cycle k + 1 + OUT_LAG. Indices taken before a reset are not valid.
    input wire [`KP_Y_W-1:0] s_line_y,
    input wire               s_line_valid,

    // Settings of the event, latched at its trigger
    input wire                         take,
    input wire                         cfg_enable,
    input wire [   `KP_CUT_BACK_W-1:0] cfg_cut_back,
    input wire [   `KP_FIT_LOG2_W-1:0] cfg_fit_log2,
    input wire [`KP_RECOVER_MIN_W-1:0] cfg_min,
    input wire [     `KP_MARGIN_W-1:0] cfg_margin,
    input wire [   `KP_FRACTION_W-1:0] cfg_f0,
    input wire [   `KP_FRACTION_W-1:0] cfg_f1,
    input wire [   `KP_FRACTION_W-1:0] cfg_f2,
    input wire [   `KP_FRACTION_W-1:0] cfg_r3,
    input wire [     `KP_MARGIN_W-1:0] cfg_check_margin,
    input wire [   `KP_FRACTION_W-1:0] cfg_r32,

    // First pile-up edge n of the event, in live cycle n + 1 + EDGE_LAG: its
    // offset n - t, the samples since its peak (saturated), and the detector's
    // lowest level since that peak
    input wire                      edge_valid,
    input wire [  `KP_OFFSET_W-1:0] edge_offset,
    input wire [`KP_PEAK_AGE_W-1:0] edge_peak_age,
    input wire [       `KP_Y_W-2:0] edge_level,

    // Last index of the event, in the cycle its substitute would leave
    input wire stop,

    // Substitute of index k in cycle k + 1 + OUT_LAG, from the cut on
    output wire               sub_valid,
    output wire [`KP_Y_W-1:0] sub_y
);

  localparam Y_W = `KP_Y_W;
  localparam LEVEL_W = Y_W - 1;
  localparam FRAC_W = `KP_FRAC_W;
  localparam CUT_W = `KP_CUT_BACK_W;
  localparam FIT_W = `KP_FIT_LOG2_W;
  localparam MIN_W = `KP_RECOVER_MIN_W;
  localparam MARGIN_W = `KP_MARGIN_W;
  localparam FRACTION_W = `KP_FRACTION_W;
  localparam AGE_W = `KP_PEAK_AGE_W;
  localparam OFFSET_W = `KP_OFFSET_W;
  localparam REL_W = OFFSET_W + 1;
  localparam A_W = 32;
  localparam PRODUCT_W = 48;
  localparam SUM_W = Y_W + 4;
  localparam BOUND_W = LEVEL_W + 2;
  localparam DIFFERENCE_W = Y_W + 1;
  localparam MUL_LAG = 3;

  // The level tap is deep enough that the oldest window sample of any cut, 31
  // indices before its edge, is still in the history when the edge arrives.
  // The check window is the same window 32 indices earlier. We take it from
  // the delayed stream after CHECK_DELAY more cycles, so that it passes the
  // check tap in the same cycles as the level window passes the level tap.
  localparam MAX_REACH = 31;
  localparam CHECK_DISTANCE = 32;
  localparam LEVEL_DEPTH = EDGE_LAG + MAX_REACH + 1;
  localparam CHECK_DELAY = LEVEL_DEPTH + CHECK_DISTANCE - OUT_LAG;
  localparam [AGE_W-1:0] CHECK_REACH = CHECK_DISTANCE;

  // Position of the level tap against the cut, in the cycle after the edge and
  // in the cycle before the first issue. The level, the decay product and the
  // verdict take positions 0 to 6, so OUT_LAG must be at least EDGE_LAG + 43.
  // The check delay needs one flop at least, so OUT_LAG must be at most
  // EDGE_LAG + 63.
  localparam POS_W = 8;
  localparam POS_START = EDGE_LAG + 1 - LEVEL_DEPTH;
  localparam POS_GO = OUT_LAG - MUL_LAG - 1 - LEVEL_DEPTH;
  localparam [POS_W-1:0] POS_ONE = 1;
  localparam [POS_W-1:0] POS_LAST = {POS_W{1'b1}};
  localparam [POS_W-1:0] POS_LEVEL = 0;
  localparam [POS_W-1:0] POS_MARGIN = 1;
  localparam [POS_W-1:0] POS_PRODUCT = 1;
  localparam [POS_W-1:0] POS_DIFFER = POS_PRODUCT + MUL_LAG;
  localparam [POS_W-1:0] POS_CHECK = POS_DIFFER + 1;
  localparam [POS_W-1:0] POS_DECIDE = POS_CHECK + 1;
  localparam [POS_W-1:0] POS_GO_VALUE = POS_GO[POS_W-1:0];
  localparam [POS_W-1:0] POS_START_VALUE = POS_START[POS_W-1:0];

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] STATE_IDLE = 2'd0;
  localparam [STATE_W-1:0] STATE_TRACK = 2'd1;
  localparam [STATE_W-1:0] STATE_RUN = 2'd2;

  localparam PHASE_W = 2;
  localparam [PHASE_W-1:0] PHASE_F0 = 2'd0;
  localparam [PHASE_W-1:0] PHASE_F1 = 2'd1;
  localparam [PHASE_W-1:0] PHASE_F2 = 2'd2;
  localparam [PHASE_W-1:0] PHASE_FEEDBACK = 2'd3;
  localparam [PHASE_W-1:0] PHASE_ONE = 1;

  generate
    if ((OUT_LAG < EDGE_LAG + 43) || (OUT_LAG > EDGE_LAG + 63)) begin : g_bad_lags
      kp_recover_lags_out_of_range u_error ();
    end
  endgenerate

  // Settings of the event
  reg enable_reg;
  reg [CUT_W-1:0] cut_back_reg;
  reg [FIT_W-1:0] fit_log2_reg;
  reg [POS_W-1:0] fit_reg;
  reg [AGE_W-1:0] reach_reg;
  reg [MIN_W-1:0] min_reg;
  reg [MARGIN_W+FRAC_W-1:0] margin_reg;
  reg [FRACTION_W-1:0] f0_reg;
  reg [FRACTION_W-1:0] f1_reg;
  reg [FRACTION_W-1:0] f2_reg;
  reg [FRACTION_W-1:0] r3_reg;
  reg check_on_reg;
  reg [MARGIN_W+FRAC_W-1:0] check_margin_reg;
  reg [FRACTION_W-1:0] r32_reg;
  reg [AGE_W-1:0] peak_reach_reg;

  wire [AGE_W-1:0] cfg_fit = {{(AGE_W - 1) {1'b0}}, 1'b1} << cfg_fit_log2;
  wire [AGE_W-1:0] cfg_reach = {{(AGE_W - CUT_W) {1'b0}}, cfg_cut_back} + cfg_fit;
  wire cfg_check_on = cfg_check_margin != {MARGIN_W{1'b0}};

  // CUT_BACK + L is at most 31, so the check distance lands on a clear bit and
  // needs no adder
  wire [AGE_W-1:0] cfg_peak_reach = cfg_reach | (cfg_check_on ? CHECK_REACH : {AGE_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg <= 1'b0;
    end else if (take) begin
      enable_reg <= cfg_enable;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      cut_back_reg     <= cfg_cut_back;
      fit_log2_reg     <= cfg_fit_log2;
      fit_reg          <= {{(POS_W - AGE_W) {1'b0}}, cfg_fit};
      reach_reg        <= cfg_reach;
      min_reg          <= cfg_min;
      margin_reg       <= {cfg_margin, {FRAC_W{1'b0}}};
      f0_reg           <= cfg_f0;
      f1_reg           <= cfg_f1;
      f2_reg           <= cfg_f2;
      r3_reg           <= cfg_r3;
      check_on_reg     <= cfg_check_on;
      check_margin_reg <= {cfg_check_margin, {FRAC_W{1'b0}}};
      r32_reg          <= cfg_r32;
      peak_reach_reg   <= cfg_peak_reach;
    end
  end

  // History of the live stream, newest first. Indices before a reset count
  // as not valid.
  reg  [LEVEL_DEPTH*Y_W-1:0] history_y_reg;
  reg  [    LEVEL_DEPTH-1:0] history_valid_reg;
  wire [            Y_W-1:0] tap_y = history_y_reg[(LEVEL_DEPTH-1)*Y_W+:Y_W];
  wire                       tap_valid = history_valid_reg[LEVEL_DEPTH-1];

  always @(posedge clk) begin
    history_y_reg <= {history_y_reg[(LEVEL_DEPTH-1)*Y_W-1:0], s_y};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      history_valid_reg <= {LEVEL_DEPTH{1'b0}};
    end else begin
      history_valid_reg <= {history_valid_reg[LEVEL_DEPTH-2:0], s_valid};
    end
  end

  // Delayed stream held for the check tap. Its valid bits are cleared at
  // reset, because for CHECK_DELAY cycles after it they would still hold
  // indices from before it.
  reg  [    CHECK_DELAY*Y_W-1:0] line_y_reg;
  reg  [        CHECK_DELAY-1:0] line_valid_reg;
  wire [(CHECK_DELAY+1)*Y_W-1:0] line_y = {line_y_reg, s_line_y};
  wire [          CHECK_DELAY:0] line_valid = {line_valid_reg, s_line_valid};
  wire [                Y_W-1:0] check_tap_y = line_y[CHECK_DELAY*Y_W+:Y_W];
  wire                           check_tap_valid = line_valid[CHECK_DELAY];

  always @(posedge clk) begin
    line_y_reg <= line_y[CHECK_DELAY*Y_W-1:0];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      line_valid_reg <= {CHECK_DELAY{1'b0}};
    end else begin
      line_valid_reg <= line_valid[CHECK_DELAY-1:0];
    end
  end

  // Event state. pos_reg is the index at the level tap minus the cut.
  reg [STATE_W-1:0] state_reg;
  reg [POS_W-1:0] pos_reg;
  wire tracking = state_reg == STATE_TRACK;
  wire running = state_reg == STATE_RUN;
  wire start = (state_reg == STATE_IDLE) && edge_valid;
  wire go = tracking && (pos_reg == POS_GO_VALUE);
  wire [POS_W-1:0] pos_start = POS_START_VALUE + {{(POS_W - CUT_W) {1'b0}}, cut_back_reg};
  reg decision_reg;

  always @(posedge clk) begin
    if (!rst_n || take || stop) begin
      state_reg <= STATE_IDLE;
    end else if (start) begin
      state_reg <= STATE_TRACK;
    end else if (go) begin
      state_reg <= decision_reg ? STATE_RUN : STATE_IDLE;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      pos_reg <= pos_start;
    end else if (tracking) begin
      pos_reg <= pos_reg + POS_ONE;
    end
  end

  // Conditions that the edge settles: the cut against RECOVER_MIN, the peak
  // before the level window (or the check window with the decay test on), and
  // the margin bound on the level
  reg  [  REL_W-1:0] cut_offset_reg;
  reg                peak_clear_reg;
  reg  [BOUND_W-1:0] bound_reg;
  reg                late_enough_reg;

  wire [  REL_W-1:0] edge_offset_wide = {1'b0, edge_offset};
  wire [  REL_W-1:0] cut_back_wide = {{(REL_W - CUT_W) {1'b0}}, cut_back_reg};
  wire [  REL_W-1:0] min_wide = {{(REL_W - MIN_W) {1'b0}}, min_reg};

  always @(posedge clk) begin
    if (start) begin
      cut_offset_reg <= edge_offset_wide - cut_back_wide;
      peak_clear_reg <= peak_reach_reg < edge_peak_age;
      bound_reg      <= {2'b00, edge_level} + {{(BOUND_W - MARGIN_W - FRAC_W) {1'b0}}, margin_reg};
    end
    late_enough_reg <= !cut_offset_reg[REL_W-1] && (cut_offset_reg >= min_wide);
  end

  // Level window: the L samples before the cut as they leave the level tap,
  // and the check window in the same cycles from the check tap
  reg sum_on_reg;
  reg sum_first_reg;
  reg [SUM_W-1:0] sum_reg;
  reg window_valid_reg;
  reg [SUM_W-1:0] check_sum_reg;
  reg check_valid_reg;
  wire at_window_end = pos_reg == POS_LAST;
  wire sum_first_next = start ? (reach_reg == MAX_REACH) : tracking && (pos_reg == ~fit_reg);
  wire [SUM_W-1:0] sum_base = sum_first_reg ? {SUM_W{1'b0}} : sum_reg;
  wire [SUM_W-1:0] tap_wide = {{(SUM_W - Y_W) {tap_y[Y_W-1]}}, tap_y};
  wire [SUM_W-1:0] check_base = sum_first_reg ? {SUM_W{1'b0}} : check_sum_reg;
  wire [SUM_W-1:0] check_tap_wide = {{(SUM_W - Y_W) {check_tap_y[Y_W-1]}}, check_tap_y};

  always @(posedge clk) begin
    if (!rst_n) begin
      sum_on_reg    <= 1'b0;
      sum_first_reg <= 1'b0;
    end else begin
      sum_on_reg    <= sum_first_next || (sum_on_reg && tracking && !at_window_end);
      sum_first_reg <= sum_first_next;
    end
  end

  always @(posedge clk) begin
    if (sum_on_reg) begin
      sum_reg          <= sum_base + tap_wide;
      window_valid_reg <= (sum_first_reg || window_valid_reg) && tap_valid;
      check_sum_reg    <= check_base + check_tap_wide;
      check_valid_reg  <= (sum_first_reg || check_valid_reg) && check_tap_valid;
    end
  end

  // Multiplier output. Every product is a level times a fraction, so it fits
  // Y_W bits above the fraction.
  wire product_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PRODUCT_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [Y_W-1:0] product_z = product[FRACTION_W+:Y_W];

  // Level A = floor(sum / L) and check level K, then the margin test, the
  // decay test on A - floor(K * R32 / 2^16), and the verdict
  reg [Y_W-1:0] level_reg;
  reg [Y_W-1:0] check_level_reg;
  reg margin_ok_reg;
  reg [DIFFERENCE_W-1:0] difference_reg;
  reg check_ok_reg;
  // Both levels fit Y_W bits, so the top of each shifted sum is only sign
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] level_shifted = $signed(sum_reg) >>> fit_log2_reg;
  wire signed [SUM_W-1:0] check_shifted = $signed(check_sum_reg) >>> fit_log2_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BOUND_W-1:0] level_wide = {{(BOUND_W - Y_W) {level_reg[Y_W-1]}}, level_reg};
  wire signed [DIFFERENCE_W-1:0] difference = $signed(difference_reg);
  wire signed [DIFFERENCE_W-1:0] check_limit = $signed({2'b00, check_margin_reg});

  // ~difference is -difference - 1, so the lower bound needs no negated margin
  wire check_inside = (difference <= check_limit) && (~difference < check_limit);

  always @(posedge clk) begin
    if (tracking && (pos_reg == POS_LEVEL)) begin
      level_reg       <= level_shifted[Y_W-1:0];
      check_level_reg <= check_shifted[Y_W-1:0];
    end
    if (tracking && (pos_reg == POS_MARGIN)) begin
      margin_ok_reg <= $signed(level_wide) <= $signed(bound_reg);
    end
    if (tracking && (pos_reg == POS_DIFFER)) begin
      difference_reg <= {level_reg[Y_W-1], level_reg} - {product_z[Y_W-1], product_z};
    end
    if (tracking && (pos_reg == POS_CHECK)) begin
      check_ok_reg <= check_inside;
    end
    if (tracking && (pos_reg == POS_DECIDE)) begin
      decision_reg <= enable_reg && late_enough_reg && peak_clear_reg && window_valid_reg &&
          margin_ok_reg && (!check_on_reg || (check_valid_reg && check_ok_reg));
    end
  end

  // Multiplier: K*R32 once while tracking, then the recursion A*F0, A*F1,
  // A*F2 and each product times R3 while running. The engine serves one event
  // at a time and the next trigger comes only after the last substitute, so
  // nothing else needs the multiplier while it tracks.
  reg  [   PHASE_W-1:0] phase_reg;
  reg                   out_on_reg;
  wire                  feedback = phase_reg == PHASE_FEEDBACK;
  wire                  issue_check = tracking && (pos_reg == POS_PRODUCT);
  wire                  issue_run = running && !stop;
  reg  [       Y_W-1:0] factor_a;
  reg  [FRACTION_W-1:0] factor_b;

  always @(*) begin
    if (tracking) begin
      factor_a = check_level_reg;
      factor_b = r32_reg;
    end else begin
      factor_a = feedback ? product_z : level_reg;
      case (phase_reg)
        PHASE_F0: factor_b = f0_reg;
        PHASE_F1: factor_b = f1_reg;
        PHASE_F2: factor_b = f2_reg;
        default:  factor_b = r3_reg;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n || !running) begin
      phase_reg <= PHASE_F0;
    end else if (!feedback) begin
      phase_reg <= phase_reg + PHASE_ONE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || take || stop) begin
      out_on_reg <= 1'b0;
    end else if (go && decision_reg) begin
      out_on_reg <= 1'b1;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  kp_mul32x16 #(
      .TAG_W(1)
  ) u_mul (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (issue_run || issue_check),
      .in_a       ($signed({{(A_W - Y_W) {factor_a[Y_W-1]}}, factor_a})),
      .in_b       (factor_b),
      .in_tag     (1'b0),
      .out_valid  (product_valid),
      .out_product(product),
      .out_tag    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign sub_valid = product_valid && out_on_reg;
  assign sub_y     = product_z;

endmodule
