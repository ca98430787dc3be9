// Stuck rules on the shape of the span: the kink in the fall, samples below or
// falling onto the baseline, the rise between flats, the odd fall, the offset
// just before the pulse, and spikes of three to eight samples between flats
//
// We run beside kp_gate_stuck on its stage-1 and step-stage signals, and carry
// its sample line eight samples further back. Every pair that involves the
// newest sample is compared at stage 1 or at the step stage, and what the
// older samples found travels in short chains of flags, so that a window that
// ends with the span's last sample is judged at that sample's step stage.
`include "kp_defs.vh"

module kp_gate_stuck_shape (
    input  wire                          clk,
    input  wire                          rst_n,
    // The event's pile-up threshold T, and 5T registered every cycle, so that it
    // belongs to the sample at stage 1
    input  wire [      `KP_PU_THR_W-1:0] pu_thr,
    input  wire [      `KP_PU_THR_W+2:0] thr_five,
    // Stage 0: the delayed sample
    input  wire [      `KP_SAMPLE_W-1:0] s0_x,
    // Stage 1. The lines hold x[s-1-k] and x[s-1] - x[s-2-k] while sample s is
    // at stage 1, and x[s-k] and x[s] - x[s-1-k] at its step stage.
    input  wire                          s1_valid,
    input  wire                          s1_judged,
    input  wire                          s1_under_half,
    input  wire                          s1_lead_last,
    input  wire [           `KP_Y_W-1:0] s1_y,
    input  wire [           `KP_Y_W-1:0] s1_prev_y,
    input  wire [    7*`KP_SAMPLE_W-1:0] recent_x,
    input  wire [7*(`KP_SAMPLE_W+1)-1:0] recent_diff,
    // Step stage
    input  wire                          step_valid,
    input  wire                          step_last,
    input  wire                          big_rise,
    input  wire                          big_fall,
    input  wire                          three_flat,
    input  wire                          four_flat,
    input  wire                          eight_flat,
    input  wire                          four_flat_before,
    input  wire                          eight_flat_before,
    // Judged samples s to s - 6, and the spike flags of kp_gate_stuck for the
    // five samples before s
    input  wire [                   6:0] judged_line,
    input  wire [                   4:0] higher,
    input  wire [                   4:0] lower,
    input  wire [                   4:0] peak_age,
    output wire                          stuck_next
);

  localparam SAMPLE_W = `KP_SAMPLE_W;
  localparam Y_W = `KP_Y_W;
  localparam RANGE_W = SAMPLE_W + 1;
  localparam PU_THR_W = `KP_PU_THR_W;
  localparam FIVE_W = PU_THR_W + 3;
  localparam NEAR_PAST = 7;
  localparam FAR_PAST = 8;
  localparam BACK = NEAR_PAST + FAR_PAST;
  localparam JUDGED_W = BACK + 1;
  localparam FAR_JUDGED_W = JUDGED_W - NEAR_PAST;

  genvar back;
  genvar width;
  integer far_index;

  // Our own copies of the stage-1 sample and of T and 3T, which the sums below
  // would otherwise load onto the registers of kp_gate_stuck. They load every
  // cycle, so they belong to the sample at stage 1 as those do.
  reg [SAMPLE_W-1:0] s1_x_reg;
  reg [PU_THR_W-1:0] thr_one_reg;
  reg [PU_THR_W+1:0] thr_three_reg;

  always @(posedge clk) begin
    s1_x_reg      <= s0_x;
    thr_one_reg   <= pu_thr;
    thr_three_reg <= {1'b0, pu_thr, 1'b0} + {2'b00, pu_thr};
  end

  // Sample lines. back_x[k - 1] is x[s - k] at stage 1, for k = 1 to 15.
  wire [SAMPLE_W-1:0] near_x[0:NEAR_PAST-1];
  wire [RANGE_W-1:0] near_diff[0:NEAR_PAST-1];
  wire [SAMPLE_W-1:0] back_x[0:BACK-1];
  reg [SAMPLE_W-1:0] far_x_reg[0:FAR_PAST-1];

  generate
    for (back = 0; back < NEAR_PAST; back = back + 1) begin : g_near
      assign near_x[back] = recent_x[back*SAMPLE_W+:SAMPLE_W];
      assign near_diff[back] = recent_diff[back*RANGE_W+:RANGE_W];
      assign back_x[back] = near_x[back];
    end
    for (back = 0; back < FAR_PAST; back = back + 1) begin : g_far
      assign back_x[NEAR_PAST+back] = far_x_reg[back];
    end
  endgenerate

  // The data lines and sums below load every cycle, where those of
  // kp_gate_stuck load with s1_valid, to keep that enable's fanout down. The
  // walk gives a sample every cycle of an event, and what they hold between
  // events only meets samples that the judged line has cleared.
  always @(posedge clk) begin
    far_x_reg[0] <= near_x[NEAR_PAST-1];
    for (far_index = 1; far_index < FAR_PAST; far_index = far_index + 1) begin
      far_x_reg[far_index] <= far_x_reg[far_index-1];
    end
  end

  // Judged samples s to s - 15 at the step stage, cleared between events as
  // the line of kp_gate_stuck is
  reg [FAR_JUDGED_W-1:0] far_judged_reg;
  wire [JUDGED_W-1:0] judged_all = {far_judged_reg, judged_line};

  always @(posedge clk) begin
    if (!rst_n || step_last) begin
      far_judged_reg <= {FAR_JUDGED_W{1'b0}};
    end else if (s1_valid) begin
      far_judged_reg <= {far_judged_reg[FAR_JUDGED_W-2:0], judged_line[NEAR_PAST-1]};
    end
  end

  // Stage 1: levels in 1/64 LSB. y < -40*T is y + 32*T + 8*T < 0, and the sum
  // of three y lies more than 72*T off the baseline.
  localparam LEVEL_W = Y_W + 3;

  reg [Y_W:0] pair_y_reg;
  wire [LEVEL_W-1:0] y_now = {{3{s1_y[Y_W-1]}}, s1_y};
  wire [LEVEL_W-1:0] pair_y = {{2{pair_y_reg[Y_W]}}, pair_y_reg};
  wire [LEVEL_W-1:0] thr_y32 = {{(LEVEL_W - PU_THR_W - 5) {1'b0}}, thr_one_reg, 5'd0};
  wire [LEVEL_W-1:0] thr_y8 = {{(LEVEL_W - PU_THR_W - 3) {1'b0}}, thr_one_reg, 3'd0};
  wire [LEVEL_W-1:0] thr_y64 = {{(LEVEL_W - PU_THR_W - 6) {1'b0}}, thr_one_reg, 6'd0};
  wire [LEVEL_W-1:0] deep = y_now + thr_y32 + thr_y8;
  wire [LEVEL_W-1:0] lead_above = thr_y64 + thr_y8 - y_now - pair_y;
  wire [LEVEL_W-1:0] lead_below = y_now + pair_y + thr_y64 + thr_y8;

  always @(posedge clk) begin
    pair_y_reg <= {s1_y[Y_W-1], s1_y} + {s1_prev_y[Y_W-1], s1_prev_y};
  end

  // Stage 1: steps between the newest sample and those 6 to 11 back of more
  // than 3/8 of the threshold, and the newest sample at or below those 8 to 15
  // back. The nearer pairs come from kp_gate_stuck.
  localparam WIDE_FIRST = 6;
  localparam WIDE_COUNT = 6;
  localparam LOW_FIRST = 8;
  localparam LOW_COUNT = 8;
  localparam APART_SUM_W = SAMPLE_W + 5;

  wire [APART_SUM_W-1:0] apart_now = {{2{s1_x_reg[SAMPLE_W-1]}}, s1_x_reg, 3'd0};
  wire [APART_SUM_W-1:0] apart_thr = {{(APART_SUM_W - PU_THR_W - 2) {1'b0}}, thr_three_reg};
  localparam [APART_SUM_W-1:0] APART_ONE = 1;
  wire [WIDE_COUNT-1:0] wide_above;
  wire [WIDE_COUNT-1:0] wide_below;
  wire [ LOW_COUNT-1:0] far_not_above;

  generate
    for (back = 0; back < WIDE_COUNT; back = back + 1) begin : g_wide_pair
      wire [SAMPLE_W-1:0] older = back_x[WIDE_FIRST+back-1];
      wire [APART_SUM_W-1:0] apart_old = {{2{older[SAMPLE_W-1]}}, older, 3'd0};
      wire [APART_SUM_W-1:0] over = apart_now - apart_old - apart_thr - APART_ONE;
      wire [APART_SUM_W-1:0] under = apart_now - apart_old + apart_thr;

      assign wide_above[back] = !over[APART_SUM_W-1];
      assign wide_below[back] = under[APART_SUM_W-1];
    end
    for (back = 0; back < LOW_COUNT; back = back + 1) begin : g_far_pair
      assign far_not_above[back] = $signed(s1_x_reg) <= $signed(back_x[LOW_FIRST+back-1]);
    end
  endgenerate

  // Stage 1: differences between the newest step d[s] = x[s] - x[s-1] and the
  // steps d[s-k] for k = 1 to 8, within half the threshold
  localparam SLOPE_COUNT = 8;
  localparam SLOPE_W = SAMPLE_W + 4;

  reg [RANGE_W-1:0] far_diff_reg;
  wire [SLOPE_W-1:0] slope_now = {{3{s1_x_reg[SAMPLE_W-1]}}, s1_x_reg, 1'b0};
  wire [SLOPE_W-1:0] slope_thr = {{(SLOPE_W - PU_THR_W) {1'b0}}, thr_one_reg};
  wire [SLOPE_COUNT-1:0] slope_near;

  generate
    for (back = 0; back < SLOPE_COUNT; back = back + 1) begin : g_slope
      wire [SAMPLE_W-1:0] older = back_x[back];
      wire [ SLOPE_W-1:0] slope_old = {{3{older[SAMPLE_W-1]}}, older, 1'b0};
      wire [ SLOPE_W-1:0] slope_prev;
      wire [ SLOPE_W-1:0] over;
      wire [ SLOPE_W-1:0] under;

      // Twice x[s-1] - x[s-1-k], which kp_gate_stuck keeps up to k = 7
      if (back < NEAR_PAST) begin : g_kept
        assign slope_prev = {{2{near_diff[back][RANGE_W-1]}}, near_diff[back], 1'b0};
      end else begin : g_made
        assign slope_prev = {{2{far_diff_reg[RANGE_W-1]}}, far_diff_reg, 1'b0};
      end

      assign over = slope_now - slope_old - slope_prev - slope_thr;
      assign under = slope_old + slope_prev - slope_now - slope_thr;
      assign slope_near[back] = over[SLOPE_W-1] && under[SLOPE_W-1];
    end
  endgenerate

  always @(posedge clk) begin
    far_diff_reg <= {s1_x_reg[SAMPLE_W-1], s1_x_reg} - {back_x[7][SAMPLE_W-1], back_x[7]};
  end

  // Stage 1: the odd fall's sum, 9*d[s-4] + 5*T + x[s-9] - x[s] < 0, built
  // from d[s-4] over two cycles
  localparam ODD_W = SAMPLE_W + 5;

  reg  [RANGE_W-1:0] odd_step_reg;
  reg  [  ODD_W-1:0] odd_base_reg;
  wire [  ODD_W-1:0] odd_step = {{(ODD_W - RANGE_W) {odd_step_reg[RANGE_W-1]}}, odd_step_reg};
  wire [  ODD_W-1:0] odd_step_eight = {odd_step[ODD_W-4:0], 3'd0};
  wire [  ODD_W-1:0] odd_thr = {{(ODD_W - FIVE_W) {1'b0}}, thr_five};
  wire [  ODD_W-1:0] odd_old = {{(ODD_W - SAMPLE_W) {back_x[8][SAMPLE_W-1]}}, back_x[8]};
  wire [  ODD_W-1:0] odd_now = {{(ODD_W - SAMPLE_W) {s1_x_reg[SAMPLE_W-1]}}, s1_x_reg};
  wire [  ODD_W-1:0] odd_sum = odd_base_reg + odd_old - odd_now;

  always @(posedge clk) begin
    odd_step_reg <= {near_x[1][SAMPLE_W-1], near_x[1]} - {near_x[2][SAMPLE_W-1], near_x[2]};
    odd_base_reg <= odd_step_eight + odd_step + odd_thr;
  end

  // Stage 1: second differences b for the kink. The fourth difference at s - 2
  // is b[s-3] - 2*b[s-2] + b[s-1], and the two older terms are summed with
  // its limit here, the larger of 4*T and y[s-4]/512. The limit is taken a
  // stage early from y of the sample before, so that its compare stays off
  // the sums.
  localparam KINK_W = SAMPLE_W + 5;
  localparam BEND_W = SAMPLE_W + 3;

  reg [BEND_W-1:0] bend_reg;
  reg [BEND_W-1:0] bend_prev_reg;
  reg [KINK_W-1:0] kink_high_base_reg;
  reg [KINK_W-1:0] kink_low_base_reg;
  wire [BEND_W-1:0] kink_now = {{(BEND_W - SAMPLE_W) {s1_x_reg[SAMPLE_W-1]}}, s1_x_reg};
  wire [BEND_W-1:0] kink_back = {
    {(BEND_W - SAMPLE_W - 1) {near_x[0][SAMPLE_W-1]}}, near_x[0], 1'b0
  };
  wire [BEND_W-1:0] kink_back2 = {{(BEND_W - SAMPLE_W) {near_x[1][SAMPLE_W-1]}}, near_x[1]};
  localparam HEIGHT_W = Y_W - 9;

  reg [HEIGHT_W-1:0] height_line_reg[0:2];
  reg [KINK_W-1:0] kink_limit_reg;
  wire [KINK_W-1:0] kink_four = {{(KINK_W - PU_THR_W - 2) {1'b0}}, thr_one_reg, 2'd0};
  wire [KINK_W-1:0] kink_height = {
    {(KINK_W - HEIGHT_W) {height_line_reg[2][HEIGHT_W-1]}}, height_line_reg[2]
  };
  localparam [KINK_W-1:0] KINK_ONE = 1;
  wire [KINK_W-1:0] bend = {{(KINK_W - BEND_W) {bend_reg[BEND_W-1]}}, bend_reg};
  wire [KINK_W-1:0] bend_prev = {{(KINK_W - BEND_W) {bend_prev_reg[BEND_W-1]}}, bend_prev_reg};
  wire [KINK_W-1:0] bend_twice = {bend[KINK_W-2:0], 1'b0};

  always @(posedge clk) begin
    bend_reg           <= kink_now - kink_back + kink_back2;
    bend_prev_reg      <= bend_reg;
    kink_high_base_reg <= bend_prev - bend_twice - kink_limit_reg - KINK_ONE;
    kink_low_base_reg  <= bend_prev - bend_twice + kink_limit_reg;
    height_line_reg[0] <= s1_y[Y_W-1:9];
    height_line_reg[1] <= height_line_reg[0];
    height_line_reg[2] <= height_line_reg[1];
    kink_limit_reg     <= ($signed(kink_height) > $signed(kink_four)) ? kink_height : kink_four;
  end

  // Rise between flats. A rise of 5/8 of the threshold at j after a flat eight
  // starts a count, and the sixteen from j are flat while each sample lies
  // within half the threshold of the seven before it and of the extremes of
  // those from j to eight before it. The extremes take in x[j] when j + 7 is
  // at stage 1. A new rise starts the count again, because a rise inside the
  // sixteen breaks the older run anyway.
  localparam RISE_W = 4;
  localparam [RISE_W-1:0] RISE_ONE = 1;
  localparam [RISE_W-1:0] RISE_TRACK = 6;
  localparam [RISE_W-1:0] RISE_EIGHT = 7;
  localparam [RISE_W-1:0] RISE_LAST = 15;
  localparam TRACK_W = SAMPLE_W + 3;

  reg rise_active_reg;
  reg [RISE_W-1:0] rise_age_reg;
  reg [SAMPLE_W-1:0] rise_min_reg;
  reg [SAMPLE_W-1:0] rise_max_reg;
  wire [SAMPLE_W-1:0] rise_enter = near_x[NEAR_PAST-1];
  wire rise_restart = rise_active_reg && (rise_age_reg == RISE_TRACK);
  wire [TRACK_W-1:0] track_now = {{2{s1_x_reg[SAMPLE_W-1]}}, s1_x_reg, 1'b0};
  wire [TRACK_W-1:0] track_min = {{2{rise_min_reg[SAMPLE_W-1]}}, rise_min_reg, 1'b0};
  wire [TRACK_W-1:0] track_max = {{2{rise_max_reg[SAMPLE_W-1]}}, rise_max_reg, 1'b0};
  wire [TRACK_W-1:0] track_thr = {{(TRACK_W - PU_THR_W) {1'b0}}, thr_one_reg};
  wire [TRACK_W-1:0] track_over = track_now - track_min - track_thr;
  wire [TRACK_W-1:0] track_under = track_max - track_now - track_thr;

  always @(posedge clk) begin
    if (rise_restart || ($signed(rise_enter) < $signed(rise_min_reg))) begin
      rise_min_reg <= rise_enter;
    end
    if (rise_restart || ($signed(rise_enter) > $signed(rise_max_reg))) begin
      rise_max_reg <= rise_enter;
    end
  end

  // Stage 1 flags for the step stage
  reg deep_reg;
  reg under_half_reg;
  reg lead_off_reg;
  reg odd_sum_reg;
  reg track_near_reg;
  reg [WIDE_COUNT-1:0] wide_above_reg;
  reg [WIDE_COUNT-1:0] wide_below_reg;
  reg [LOW_COUNT-1:0] far_not_above_reg;
  reg [SLOPE_COUNT-1:0] slope_near_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      deep_reg          <= 1'b0;
      under_half_reg    <= 1'b0;
      lead_off_reg      <= 1'b0;
      odd_sum_reg       <= 1'b0;
      track_near_reg    <= 1'b0;
      wide_above_reg    <= {WIDE_COUNT{1'b0}};
      wide_below_reg    <= {WIDE_COUNT{1'b0}};
      far_not_above_reg <= {LOW_COUNT{1'b0}};
      slope_near_reg    <= {SLOPE_COUNT{1'b0}};
    end else begin
      deep_reg          <= s1_valid && s1_judged && deep[LEVEL_W-1];
      under_half_reg    <= s1_under_half;
      lead_off_reg      <= s1_lead_last && (lead_above[LEVEL_W-1] || lead_below[LEVEL_W-1]);
      odd_sum_reg       <= odd_sum[ODD_W-1];
      track_near_reg    <= track_over[TRACK_W-1] && track_under[TRACK_W-1];
      wide_above_reg    <= wide_above;
      wide_below_reg    <= wide_below;
      far_not_above_reg <= far_not_above;
      slope_near_reg    <= slope_near;
    end
  end

  // Step stage: kink in the fall. The fourth difference at j = s - 2 lies
  // beyond its limit for j from three to eighteen past the peak, and a new
  // peak forgets what the old one found.
  localparam [4:0] KINK_FIRST = 5;
  localparam [4:0] KINK_LAST = 20;

  reg kink_reg;
  wire [KINK_W-1:0] kink_high = kink_high_base_reg + bend;
  wire [KINK_W-1:0] kink_low = kink_low_base_reg + bend;
  wire kink_reach = (peak_age >= KINK_FIRST) && (peak_age <= KINK_LAST);
  wire kink_beyond = !kink_high[KINK_W-1] || kink_low[KINK_W-1];
  wire kink_hit = kink_beyond && kink_reach && (&judged_all[4:0]);
  wire kink_next = ((peak_age != 5'd0) && kink_reg) || kink_hit;

  // Step stage: fall onto the baseline, rise between flats, offset before the
  // pulse
  reg rise_run_reg;
  wire fall_base_hit = big_fall && under_half_reg;
  wire rise_start = big_rise && eight_flat_before;
  wire rise_run_next = (rise_age_reg == RISE_EIGHT) ? eight_flat :
      (rise_run_reg && eight_flat && track_near_reg);
  wire rise_hit = rise_active_reg && (rise_age_reg == RISE_LAST) && rise_run_next;
  wire lead_hit = lead_off_reg && three_flat;

  always @(posedge clk) begin
    if (!rst_n || step_last) begin
      rise_active_reg <= 1'b0;
      rise_age_reg    <= {RISE_W{1'b0}};
      rise_run_reg    <= 1'b0;
    end else if (step_valid) begin
      if (rise_start) begin
        rise_active_reg <= 1'b1;
        rise_age_reg    <= RISE_ONE;
      end else if (rise_active_reg) begin
        rise_active_reg <= rise_age_reg != RISE_LAST;
        rise_age_reg    <= rise_age_reg + RISE_ONE;
      end
      rise_run_reg <= rise_run_next;
    end
  end

  // Step stage: odd fall. The steps d[s-3] to d[s] lie within half the
  // threshold of each other, so do d[s-8] to d[s-5], and the chain checks
  // each of the newer four against the older four.
  localparam ODD_BACK = 5;
  localparam CROSSED_W = 3;

  reg slope_two_reg;
  reg slope_three_reg;
  reg [ODD_BACK-1:0] slope_line_reg;
  reg [CROSSED_W-1:0] crossed_reg;
  wire slope_two = slope_near_reg[0];
  wire slope_three = slope_two_reg && (&slope_near_reg[1:0]);
  wire slope_four = slope_three_reg && (&slope_near_reg[2:0]);
  wire [CROSSED_W:0] crossed = {
    crossed_reg[2] && (&slope_near_reg[7:4]),
    crossed_reg[1] && (&slope_near_reg[6:3]),
    crossed_reg[0] && (&slope_near_reg[5:2]),
    &slope_near_reg[4:1]
  };
  wire odd_hit = slope_four && slope_line_reg[ODD_BACK-1] && crossed[CROSSED_W] && odd_sum_reg &&
      (&judged_all[9:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      slope_two_reg   <= 1'b0;
      slope_three_reg <= 1'b0;
      slope_line_reg  <= {ODD_BACK{1'b0}};
      crossed_reg     <= {CROSSED_W{1'b0}};
    end else if (step_valid) begin
      slope_two_reg   <= slope_two;
      slope_three_reg <= slope_three;
      slope_line_reg  <= {slope_line_reg[ODD_BACK-2:0], slope_four};
      crossed_reg     <= crossed[CROSSED_W-1:0];
    end
  end

  // Step stage: spikes of three to eight samples between flat fours. Bit p of
  // a run says that the samples from s - p to s all stand 3/8 of the threshold
  // above (or below) every sample of the flat four before s - p. A run that
  // ends at e = s - 4 then needs the four after it. Those above must all lie
  // at or below some sample of the four before, which is the largest-sample
  // condition, and those below must all stand 3/8 of the threshold above
  // every sample of the run.
  localparam WIDE_MAX = 8;
  localparam ABOVE_W = 11;
  localparam NOT_ABOVE_W = 12;
  localparam PHASE_W = 3;

  wire [3:0] near_not_above;
  wire [ABOVE_W-1:0] above;
  wire [ABOVE_W-1:0] below;
  wire [NOT_ABOVE_W-1:0] not_above;
  reg [WIDE_MAX-1:0] up_run_reg;
  reg [WIDE_MAX-1:0] down_run_reg;
  wire [WIDE_MAX-1:0] up_run;
  wire [WIDE_MAX-1:0] down_run;
  wire [WIDE_MAX-1:0] wide_hit;

  // x[s] <= x[s-k] for k = 4 to 7 from the sign of the kept differences
  generate
    for (back = 0; back < 4; back = back + 1) begin : g_near_low
      wire [RANGE_W-1:0] diff = near_diff[back+3];

      assign near_not_above[back] = diff[RANGE_W-1] || (diff == {RANGE_W{1'b0}});
    end
  endgenerate

  assign above = {wide_above_reg, higher};
  assign below = {wide_below_reg, lower};
  assign not_above = {far_not_above_reg, near_not_above};

  assign up_run[0] = four_flat_before && (&above[3:0]);
  assign down_run[0] = four_flat_before && (&below[3:0]);

  generate
    for (back = 1; back < WIDE_MAX; back = back + 1) begin : g_run
      assign up_run[back]   = up_run_reg[back-1] && (&above[back+3:back]);
      assign down_run[back] = down_run_reg[back-1] && (&below[back+3:back]);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      up_run_reg   <= {WIDE_MAX{1'b0}};
      down_run_reg <= {WIDE_MAX{1'b0}};
    end else if (step_valid) begin
      up_run_reg   <= up_run;
      down_run_reg <= down_run;
    end
  end

  // Phase r - 1 of width w holds the chain after the r-th sample of the four
  // after the run. Sample e + r of them is compared with x[e-w-3] to x[e-w]
  // at offsets r + w to r + w + 3, and with the run at offsets r to r + w - 1.
  generate
    for (width = 0; width < WIDE_MAX; width = width + 1) begin : g_wide
      if (width < 2) begin : g_narrow
        assign wide_hit[width] = 1'b0;
      end else begin : g_judged
        localparam LENGTH = width + 1;

        reg [PHASE_W-1:0] up_phase_reg;
        reg [PHASE_W-1:0] down_phase_reg;
        wire [PHASE_W:0] up_phase = {
          up_phase_reg[2] && (|not_above[LENGTH+3:LENGTH]),
          up_phase_reg[1] && (|not_above[LENGTH+2:LENGTH-1]),
          up_phase_reg[0] && (|not_above[LENGTH+1:LENGTH-2]),
          up_run_reg[LENGTH-1] && (|not_above[LENGTH:LENGTH-3])
        };
        wire [PHASE_W:0] down_phase = {
          down_phase_reg[2] && (&above[LENGTH+2:3]),
          down_phase_reg[1] && (&above[LENGTH+1:2]),
          down_phase_reg[0] && (&above[LENGTH:1]),
          down_run_reg[LENGTH-1] && (&above[LENGTH-1:0])
        };

        always @(posedge clk) begin
          if (!rst_n) begin
            up_phase_reg   <= {PHASE_W{1'b0}};
            down_phase_reg <= {PHASE_W{1'b0}};
          end else if (step_valid) begin
            up_phase_reg   <= up_phase[PHASE_W-1:0];
            down_phase_reg <= down_phase[PHASE_W-1:0];
          end
        end

        assign wide_hit[width] = four_flat && (&judged_all[LENGTH+7:0]) &&
            (up_phase[PHASE_W] || down_phase[PHASE_W]);
      end
    end
  endgenerate

  // Verdict of these rules up to the sample at the step stage. The hits of the
  // other rules reach their sticky flag a cycle late, through a plain register,
  // because they end paths that start in the flat groups of kp_gate_stuck.
  // The hit at the last sample is not kept, so it cannot reach the next event.
  reg  shape_hit_reg;
  reg  shape_reg;
  wire shape_hit = deep_reg || fall_base_hit || rise_hit || odd_hit || lead_hit || (|wide_hit);

  always @(posedge clk) begin
    if (!rst_n) begin
      shape_hit_reg <= 1'b0;
    end else begin
      shape_hit_reg <= step_valid && !step_last && shape_hit;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || step_last) begin
      kink_reg  <= 1'b0;
      shape_reg <= 1'b0;
    end else begin
      if (step_valid) begin
        kink_reg <= kink_next;
      end
      shape_reg <= shape_reg || shape_hit_reg;
    end
  end

  assign stuck_next = kink_next || shape_reg || shape_hit_reg || shape_hit;

endmodule
