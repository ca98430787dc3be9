// Stuck-bit verdict on the span of an event
//
// The hold tracker watches the undelayed lane, and its marks wait in a shift
// line until the delay line hands out their samples. Over the span we keep the
// AND, OR, least and largest of the valid raw samples, the largest fall, the
// largest rise out of a dip and the marked noise bits, and judge them in three
// stages after the last sample. For a bit that sticks or comes free inside the
// span we also keep, per bit, the extremes since the bit last changed and the
// first step of a sawtooth, and over the lane a sudden fall, a quiet spike, a
// flat top and the rules that look at flats: runs of flat fours with the falls
// and spikes between them, the level and spread of the samples before the
// pulse, runs on a shelf, and the bends after the first largest sample.
// kp_gate_stuck_shape adds the rules that read the shape more closely.
`include "kp_defs.vh"

module kp_gate_stuck #(
    parameter DELAY = `KP_TRIG_LAG + `KP_PRE_TRIGGER
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [    `KP_SAMPLE_W-1:0] lane_x,
    input  wire                        lane_gap,
    input  wire                        lane_ovr,
    input  wire [`KP_NOISE_BITS_W-1:0] noise_bits,
    input  wire [    `KP_PU_THR_W-1:0] pu_thr,
    // Stage 0: the delayed sample. The hold windows reach every sample in the
    // span, the range and step rules only the valid ones.
    input  wire                        s0_valid,
    input  wire [    `KP_SAMPLE_W-1:0] s0_x,
    input  wire [         `KP_Y_W-1:0] s0_y,
    input  wire                        s0_ovr,
    input  wire                        s0_in_span,
    input  wire                        s0_span_valid,
    // Indices up to t - 5, and t - 5 itself
    input  wire                        s0_lead_in,
    input  wire                        s0_lead_last,
    // Stage 1 of the walk, shared with the integrators
    input  wire                        s1_valid,
    input  wire                        s1_first,
    input  wire                        s1_last,
    input  wire                        s1_slot,
    output wire                        verdict_valid,
    output wire                        verdict_slot,
    output wire                        verdict_stuck
);

  localparam Y_W = `KP_Y_W;
  localparam SAMPLE_W = `KP_SAMPLE_W;
  localparam PU_THR_W = `KP_PU_THR_W;
  localparam FRAC_W = `KP_FRAC_W;
  localparam NOISE_BITS_W = `KP_NOISE_BITS_W;

  genvar bit_index;

  // Hold tracker on the undelayed lane. A sample is marked when a window of 32
  // clean samples around it kept a noise bit while a higher bit changed. The
  // mark is known 31 samples later, so marks wait in a shift line until the
  // delay line hands out their sample, which lets a window end after the span.
  localparam HOLD_BITS = (1 << NOISE_BITS_W) - 1;
  localparam HOLD_PAIRS = 31;
  localparam RUN_W = 5;
  localparam SINCE_W = RUN_W + 1;
  localparam [RUN_W-1:0] RUN_FULL = HOLD_PAIRS;
  localparam [RUN_W-1:0] RUN_ONE = 1;
  localparam [SINCE_W-1:0] SINCE_FULL = {SINCE_W{1'b1}};
  localparam [SINCE_W-1:0] SINCE_ONE = 1;
  localparam HOLD_STAGES = 4;
  localparam MARK_DELAY = DELAY + 1 - HOLD_STAGES - HOLD_PAIRS;
  localparam MARK_LINE_W = MARK_DELAY * HOLD_BITS;

  reg [SAMPLE_W-1:0] hold_x_reg;
  reg [SAMPLE_W-1:0] hold_prev_x_reg;
  reg hold_ok_reg;
  reg hold_prev_ok_reg;
  reg [HOLD_BITS-1:0] hold_same_reg;
  reg [HOLD_BITS-1:0] hold_higher_reg;
  reg [RUN_W-1:0] hold_run_reg[0:HOLD_BITS-1];
  reg [RUN_W-1:0] hold_age_reg[0:HOLD_BITS-1];
  reg [SINCE_W-1:0] hold_since_reg[0:HOLD_BITS-1];
  reg [MARK_LINE_W-1:0] mark_line_reg;
  wire [SAMPLE_W-1:0] hold_diff = hold_x_reg ^ hold_prev_x_reg;
  wire hold_pair_ok = hold_ok_reg && hold_prev_ok_reg;
  wire [HOLD_BITS-1:0] hold_mark;
  wire [HOLD_BITS-1:0] mark_out = mark_line_reg[MARK_LINE_W-1-:HOLD_BITS];

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_ok_reg      <= 1'b0;
      hold_prev_ok_reg <= 1'b0;
    end else begin
      hold_ok_reg      <= !lane_gap && !lane_ovr;
      hold_prev_ok_reg <= hold_ok_reg;
    end
  end

  always @(posedge clk) begin
    hold_x_reg      <= lane_x;
    hold_prev_x_reg <= hold_x_reg;
  end

  generate
    for (bit_index = 0; bit_index < HOLD_BITS; bit_index = bit_index + 1) begin : g_hold_bit
      wire held = hold_run_reg[bit_index] == RUN_FULL;
      wire changed_recently = hold_age_reg[bit_index] != RUN_FULL;

      always @(posedge clk) begin
        if (!rst_n) begin
          hold_same_reg[bit_index]   <= 1'b0;
          hold_higher_reg[bit_index] <= 1'b0;
          hold_run_reg[bit_index]    <= {RUN_W{1'b0}};
          hold_age_reg[bit_index]    <= RUN_FULL;
          hold_since_reg[bit_index]  <= SINCE_FULL;
        end else begin
          hold_same_reg[bit_index]   <= hold_pair_ok && !hold_diff[bit_index];
          hold_higher_reg[bit_index] <= hold_pair_ok && (|hold_diff[SAMPLE_W-1:bit_index+1]);

          if (!hold_same_reg[bit_index]) begin
            hold_run_reg[bit_index] <= {RUN_W{1'b0}};
          end else if (!held) begin
            hold_run_reg[bit_index] <= hold_run_reg[bit_index] + RUN_ONE;
          end

          if (hold_higher_reg[bit_index]) begin
            hold_age_reg[bit_index] <= {RUN_W{1'b0}};
          end else if (changed_recently) begin
            hold_age_reg[bit_index] <= hold_age_reg[bit_index] + RUN_ONE;
          end

          if (held && changed_recently) begin
            hold_since_reg[bit_index] <= {SINCE_W{1'b0}};
          end else if (hold_since_reg[bit_index] != SINCE_FULL) begin
            hold_since_reg[bit_index] <= hold_since_reg[bit_index] + SINCE_ONE;
          end
        end
      end

      assign hold_mark[bit_index] = !hold_since_reg[bit_index][SINCE_W-1];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      mark_line_reg <= {MARK_LINE_W{1'b0}};
    end else begin
      mark_line_reg <= {mark_line_reg[MARK_LINE_W-HOLD_BITS-1:0], hold_mark};
    end
  end

  // Stage 0: dips below the baseline and the judged marks
  wire steps_on;
  wire [Y_W-1:0] dip_level;
  wire s0_dip;
  wire [HOLD_BITS-1:0] hold_judged;
  wire [HOLD_BITS-1:0] s0_hold;

  // Below half the pile-up threshold: y < -32*PU_THR is ~y >= 32*PU_THR, which
  // needs no adder. The stuck steps are off with the pile-up threshold at 0.
  assign steps_on = pu_thr != {PU_THR_W{1'b0}};
  assign dip_level = {{(Y_W - PU_THR_W - FRAC_W + 1) {1'b0}}, pu_thr, {(FRAC_W - 1) {1'b0}}};
  assign s0_dip = steps_on && ($signed(~s0_y) >= $signed(dip_level));

  generate
    for (bit_index = 0; bit_index < HOLD_BITS; bit_index = bit_index + 1) begin : g_hold_judged
      assign hold_judged[bit_index] = noise_bits > bit_index;
    end
  endgenerate

  assign s0_hold = {HOLD_BITS{s0_in_span}} & hold_judged & mark_out;

  // Judged samples, and the band within half the pile-up threshold of the
  // baseline that a spike's neighbours must lie in
  wire s0_judged = s0_span_valid && !s0_ovr;
  wire s0_below = $signed(~s0_y) >= $signed(dip_level);
  wire s0_above = $signed(s0_y) >= $signed(dip_level);

  // More than sixteen times the pile-up threshold above the baseline, for the
  // flat top. The level needs more bits than y has.
  localparam TOP_W = PU_THR_W + FRAC_W + 5;
  wire signed [TOP_W-1:0] top_level = $signed({1'b0, pu_thr, {(FRAC_W + 4) {1'b0}}});
  wire signed [TOP_W-1:0] top_y = $signed({{(TOP_W - Y_W) {s0_y[Y_W-1]}}, s0_y});
  wire s0_high = s0_judged && (top_y > top_level);

  // Levels of the offset start (a quarter of the threshold), the shelf (the
  // threshold, from below half of it) and the sawtooth's first rise (half of
  // it), all in y
  localparam LEAD_W = Y_W + 1;
  wire [LEAD_W-1:0] lead_level = {
    {(LEAD_W - PU_THR_W - FRAC_W + 2) {1'b0}}, pu_thr, {(FRAC_W - 2) {1'b0}}
  };
  wire [LEAD_W-1:0] lead_y = {s0_y[Y_W-1], s0_y};
  wire [Y_W-1:0] shelf_level = {{(Y_W - PU_THR_W - FRAC_W) {1'b0}}, pu_thr, {FRAC_W{1'b0}}};
  wire s0_shelf_high = s0_judged && ($signed(s0_y) > $signed(shelf_level));
  wire s0_under_half = s0_judged && ($signed(s0_y) < $signed(dip_level));
  wire s0_lifted = $signed(s0_y) > $signed(dip_level);

  // Stage 1 registers
  reg s1_span_valid_reg;
  reg s1_dip_reg;
  reg s1_judged_reg;
  reg s1_quiet_reg;
  reg s1_high_reg;
  reg s1_lead_reg;
  reg s1_shelf_high_reg;
  reg s1_under_half_reg;
  reg s1_lifted_reg;
  reg s1_lead_last_reg;
  reg [HOLD_BITS-1:0] s1_hold_reg;
  reg [SAMPLE_W-1:0] s1_x_reg;
  reg [Y_W-1:0] s1_y_reg;
  reg [LEAD_W-1:0] s1_lead_low_reg;
  reg [LEAD_W-1:0] s1_lead_high_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_span_valid_reg <= 1'b0;
      s1_dip_reg        <= 1'b0;
      s1_judged_reg     <= 1'b0;
      s1_quiet_reg      <= 1'b0;
      s1_high_reg       <= 1'b0;
      s1_lead_reg       <= 1'b0;
      s1_shelf_high_reg <= 1'b0;
      s1_under_half_reg <= 1'b0;
      s1_lifted_reg     <= 1'b0;
      s1_lead_last_reg  <= 1'b0;
      s1_hold_reg       <= {HOLD_BITS{1'b0}};
    end else begin
      s1_span_valid_reg <= s0_span_valid;
      s1_dip_reg        <= s0_span_valid && s0_dip;
      s1_judged_reg     <= s0_judged;
      s1_quiet_reg      <= !s0_below && !s0_above;
      s1_high_reg       <= s0_high;
      s1_lead_reg       <= s0_judged && s0_lead_in;
      s1_shelf_high_reg <= s0_shelf_high;
      s1_under_half_reg <= s0_under_half;
      s1_lifted_reg     <= s0_lifted;
      s1_lead_last_reg  <= s0_lead_last;
      s1_hold_reg       <= s0_hold;
    end
  end

  always @(posedge clk) begin
    if (s0_valid) begin
      s1_x_reg         <= s0_x;
      s1_y_reg         <= s0_y;
      s1_lead_low_reg  <= lead_y - lead_level;
      s1_lead_high_reg <= lead_y + lead_level;
    end
  end

  // Stuck bits over the span: the AND, OR, least and largest of its valid raw
  // samples, taken over by the first one
  reg stuck_any_reg;
  reg [SAMPLE_W-1:0] stuck_and_reg;
  reg [SAMPLE_W-1:0] stuck_or_reg;
  reg [SAMPLE_W-1:0] stuck_min_reg;
  reg [SAMPLE_W-1:0] stuck_max_reg;
  wire stuck_seen = !s1_first && stuck_any_reg;
  wire stuck_any_next = stuck_seen || s1_span_valid_reg;
  wire [SAMPLE_W-1:0] stuck_and_next;
  wire [SAMPLE_W-1:0] stuck_or_next;
  wire [SAMPLE_W-1:0] stuck_min_next;
  wire [SAMPLE_W-1:0] stuck_max_next;
  wire stuck_below = $signed(s1_x_reg) < $signed(stuck_min_reg);
  wire stuck_above = $signed(s1_x_reg) > $signed(stuck_max_reg);

  assign stuck_and_next = !s1_span_valid_reg ? stuck_and_reg :
      !stuck_seen ? s1_x_reg : (stuck_and_reg & s1_x_reg);
  assign stuck_or_next = !s1_span_valid_reg ? stuck_or_reg :
      !stuck_seen ? s1_x_reg : (stuck_or_reg | s1_x_reg);
  assign stuck_min_next = (s1_span_valid_reg && (!stuck_seen || stuck_below)) ? s1_x_reg :
      stuck_min_reg;
  assign stuck_max_next = (s1_span_valid_reg && (!stuck_seen || stuck_above)) ? s1_x_reg :
      stuck_max_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stuck_any_reg <= 1'b0;
    end else if (s1_valid) begin
      stuck_any_reg <= stuck_any_next;
    end
  end

  always @(posedge clk) begin
    if (s1_valid) begin
      stuck_and_reg <= stuck_and_next;
      stuck_or_reg  <= stuck_or_next;
      stuck_min_reg <= stuck_min_next;
      stuck_max_reg <= stuck_max_next;
    end
  end

  // Noise bits marked anywhere in the span
  reg  [HOLD_BITS-1:0] hold_seen_reg;
  wire [HOLD_BITS-1:0] hold_seen_base = s1_first ? {HOLD_BITS{1'b0}} : hold_seen_reg;
  wire [HOLD_BITS-1:0] hold_seen_next = hold_seen_base | s1_hold_reg;

  always @(posedge clk) begin
    if (s1_valid) begin
      hold_seen_reg <= hold_seen_next;
    end
  end

  // Per bit, the least and largest judged sample since the bit last changed
  // between two judged samples. The first judged sample of the span restarts
  // every bit.
  localparam STUCK_BITS = SAMPLE_W - 1;

  reg judged_seen_reg;
  reg [STUCK_BITS-1:0] last_judged_x_reg;
  reg [SAMPLE_W-1:0] tail_min_reg[0:STUCK_BITS-1];
  reg [SAMPLE_W-1:0] tail_max_reg[0:STUCK_BITS-1];
  wire judged_seen = !s1_first && judged_seen_reg;
  wire judged_seen_next = judged_seen || s1_judged_reg;
  wire [STUCK_BITS-1:0] bit_changed =
      {STUCK_BITS{s1_judged_reg && judged_seen}} & (s1_x_reg[STUCK_BITS-1:0] ^ last_judged_x_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      judged_seen_reg <= 1'b0;
    end else if (s1_valid) begin
      judged_seen_reg <= judged_seen_next;
    end
  end

  always @(posedge clk) begin
    if (s1_valid && s1_judged_reg) begin
      last_judged_x_reg <= s1_x_reg[STUCK_BITS-1:0];
    end
  end

  generate
    for (bit_index = 0; bit_index < STUCK_BITS; bit_index = bit_index + 1) begin : g_tail
      wire restart = !judged_seen || bit_changed[bit_index];
      wire below = $signed(s1_x_reg) < $signed(tail_min_reg[bit_index]);
      wire above = $signed(s1_x_reg) > $signed(tail_max_reg[bit_index]);

      always @(posedge clk) begin
        if (s1_valid && s1_judged_reg) begin
          if (restart || below) begin
            tail_min_reg[bit_index] <= s1_x_reg;
          end
          if (restart || above) begin
            tail_max_reg[bit_index] <= s1_x_reg;
          end
        end
      end
    end
  endgenerate

  // Steps between consecutive valid span samples: the largest fall, and the
  // largest rise from a sample below half the pile-up threshold, each a cycle
  // after its step. A stuck bit turns noise at its edge into falls, and makes a
  // folded pulse jump back up from below the baseline.
  localparam RANGE_W = SAMPLE_W + 1;

  reg [SAMPLE_W-1:0] prev_x_reg;
  reg [Y_W-1:0] prev_y_reg;
  reg prev_valid_reg;
  reg prev_dip_reg;
  reg prev_judged_reg;
  reg prev_lifted_reg;
  reg step_valid_reg;
  reg step_first_reg;
  reg step_last_reg;
  reg step_pair_reg;
  reg step_dip_reg;
  reg step_judged_reg;
  reg step_quiet_reg;
  reg step_lifted_reg;
  reg [STUCK_BITS-1:0] step_changed_reg;
  reg [Y_W-1:0] step_y_reg;
  reg [RANGE_W-1:0] step_reg;
  reg [RANGE_W-1:0] fall_reg;
  reg [RANGE_W-1:0] dip_rise_max_reg;
  reg [RANGE_W-1:0] step_min_reg;
  wire [RANGE_W-1:0] dip_rise_base;
  wire [RANGE_W-1:0] dip_rise_max_next;
  wire [RANGE_W-1:0] step_min_base;
  wire [RANGE_W-1:0] step_min_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      prev_valid_reg   <= 1'b0;
      prev_dip_reg     <= 1'b0;
      prev_judged_reg  <= 1'b0;
      prev_lifted_reg  <= 1'b0;
      step_valid_reg   <= 1'b0;
      step_first_reg   <= 1'b0;
      step_last_reg    <= 1'b0;
      step_pair_reg    <= 1'b0;
      step_dip_reg     <= 1'b0;
      step_judged_reg  <= 1'b0;
      step_quiet_reg   <= 1'b0;
      step_lifted_reg  <= 1'b0;
      step_changed_reg <= {STUCK_BITS{1'b0}};
    end else begin
      if (s1_valid) begin
        prev_valid_reg  <= s1_span_valid_reg;
        prev_dip_reg    <= s1_dip_reg;
        prev_judged_reg <= s1_judged_reg;
        prev_lifted_reg <= s1_lifted_reg;
      end
      step_valid_reg   <= s1_valid;
      step_first_reg   <= s1_first;
      step_last_reg    <= s1_last;
      step_pair_reg    <= s1_valid && !s1_first && prev_valid_reg && s1_span_valid_reg;
      step_dip_reg     <= prev_dip_reg;
      step_judged_reg  <= s1_valid && !s1_first && prev_judged_reg && s1_judged_reg;
      step_quiet_reg   <= s1_quiet_reg;
      step_lifted_reg  <= prev_lifted_reg;
      step_changed_reg <= bit_changed;
    end
  end

  always @(posedge clk) begin
    if (s1_valid) begin
      prev_x_reg <= s1_x_reg;
      prev_y_reg <= s1_y_reg;
      step_y_reg <= prev_y_reg;
      step_reg   <= {s1_x_reg[SAMPLE_W-1], s1_x_reg} - {prev_x_reg[SAMPLE_W-1], prev_x_reg};
      fall_reg   <= {prev_x_reg[SAMPLE_W-1], prev_x_reg} - {s1_x_reg[SAMPLE_W-1], s1_x_reg};
    end
  end

  wire step_over_rise = $signed(step_reg) > $signed(dip_rise_base);
  wire step_under_min = $signed(step_reg) < $signed(step_min_base);

  assign dip_rise_base = step_first_reg ? {RANGE_W{1'b0}} : dip_rise_max_reg;
  assign dip_rise_max_next = (step_pair_reg && step_dip_reg && step_over_rise) ? step_reg :
      dip_rise_base;
  assign step_min_base = step_first_reg ? {RANGE_W{1'b0}} : step_min_reg;
  assign step_min_next = (step_pair_reg && step_under_min) ? step_reg : step_min_base;

  always @(posedge clk) begin
    if (step_valid_reg) begin
      dip_rise_max_reg <= dip_rise_max_next;
      step_min_reg <= step_min_next;
    end
  end

  // Sawtooth: per bit, a fall and a rise of 1/2 to 3/2 of its weight between
  // judged neighbours, in either order, while the bit keeps one value. A rise
  // opens the pair only where it turns the lane back up from above half the
  // pile-up threshold. A change of the bit between two judged samples forgets
  // both first steps.
  //
  // The first rises and the trackers of the rules that look at flats, but for
  // the peak, restart at the step of an event's last sample instead of at its
  // first sample, because the first-sample flags already drive the older
  // trackers and their fanout sets the pace of these stages. The next event's
  // first sample can reach stage 1 in that same cycle, so the trackers kept
  // there take it in as they restart.
  reg back_down_reg;
  reg [STUCK_BITS-1:0] fell_reg;
  reg [STUCK_BITS-1:0] rose_reg;
  reg [STUCK_BITS-1:0] saw_reg;
  wire [STUCK_BITS-1:0] fell_base = step_first_reg ? {STUCK_BITS{1'b0}} : fell_reg;
  wire [STUCK_BITS-1:0] saw_base = step_first_reg ? {STUCK_BITS{1'b0}} : saw_reg;
  wire [STUCK_BITS-1:0] fell_next;
  wire [STUCK_BITS-1:0] rose_next;
  wire [STUCK_BITS-1:0] saw_next;
  wire turn_up = back_down_reg && step_lifted_reg;
  wire signed [RANGE_W+1:0] fall_four = $signed({fall_reg, 2'b00});
  wire signed [RANGE_W+1:0] rise_four = $signed({step_reg, 2'b00});

  generate
    for (bit_index = 0; bit_index < STUCK_BITS; bit_index = bit_index + 1) begin : g_saw
      localparam signed [RANGE_W+1:0] SAW_LOW = 2 << bit_index;
      localparam signed [RANGE_W+1:0] SAW_HIGH = 6 << bit_index;
      wire changed = step_changed_reg[bit_index];
      wire kept = step_judged_reg && !changed;
      wire fall_in = kept && (fall_four > SAW_LOW) && (fall_four < SAW_HIGH);
      wire rise_in = kept && (rise_four > SAW_LOW) && (rise_four < SAW_HIGH);

      assign fell_next[bit_index] = !changed && (fell_base[bit_index] || fall_in);
      assign rose_next[bit_index] = !changed && (rose_reg[bit_index] || (rise_in && turn_up));
      assign saw_next[bit_index] = saw_base[bit_index] || (rise_in && fell_base[bit_index]) ||
          (fall_in && rose_reg[bit_index]);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      back_down_reg <= 1'b0;
      fell_reg      <= {STUCK_BITS{1'b0}};
      rose_reg      <= {STUCK_BITS{1'b0}};
      saw_reg       <= {STUCK_BITS{1'b0}};
    end else if (step_valid_reg) begin
      back_down_reg <= step_judged_reg && ($signed(fall_reg) > $signed({RANGE_W{1'b0}}));
      fell_reg      <= fell_next;
      rose_reg      <= step_last_reg ? {STUCK_BITS{1'b0}} : rose_next;
      saw_reg       <= saw_next;
    end
  end

  // Sudden fall: more than the pile-up threshold and more than half the height
  // above the baseline in one step
  reg sudden_reg;
  wire sudden_base = !step_first_reg && sudden_reg;
  wire signed [RANGE_W-1:0] fall_signed = $signed(fall_reg);
  wire signed [RANGE_W-1:0] fall_limit = $signed({1'b0, pu_thr});
  wire signed [Y_W:0] fall_height = $signed({fall_reg, {(FRAC_W + 1) {1'b0}}});
  wire signed [Y_W:0] step_height = $signed({step_y_reg[Y_W-1], step_y_reg});
  wire sudden_hit = step_judged_reg && (fall_signed > fall_limit) && (fall_height > step_height);
  wire sudden_next = sudden_base || sudden_hit;

  always @(posedge clk) begin
    if (!rst_n) begin
      sudden_reg <= 1'b0;
    end else if (step_valid_reg) begin
      sudden_reg <= sudden_next;
    end
  end

  // Quiet spike: a sample more than 5/8 of the pile-up threshold above or below
  // both judged neighbours, which lie within half the threshold of the
  // baseline. We judge it at the step after the spike.
  localparam SPIKE_W = PU_THR_W + 3;

  reg [SPIKE_W-1:0] spike_level_reg;
  reg back_rise_reg;
  reg back_fall_reg;
  reg back_quiet_reg;
  reg back2_quiet_reg;
  reg spike_reg;
  wire signed [RANGE_W+2:0] rise_eight = $signed({step_reg, 3'b000});
  wire signed [RANGE_W+2:0] fall_eight = $signed({fall_reg, 3'b000});
  wire signed [RANGE_W+2:0] spike_limit = $signed(
      {{(RANGE_W + 3 - SPIKE_W) {1'b0}}, spike_level_reg}
  );
  wire big_rise = step_judged_reg && (rise_eight > spike_limit);
  wire big_fall = step_judged_reg && (fall_eight > spike_limit);
  wire spike_hit = step_quiet_reg && back2_quiet_reg &&
      ((back_rise_reg && big_fall) || (back_fall_reg && big_rise));
  wire spike_next = (!step_first_reg && spike_reg) || spike_hit;

  always @(posedge clk) begin
    spike_level_reg <= {1'b0, pu_thr, 2'b00} + {3'b000, pu_thr};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      back_rise_reg   <= 1'b0;
      back_fall_reg   <= 1'b0;
      back_quiet_reg  <= 1'b0;
      back2_quiet_reg <= 1'b0;
    end else if (step_valid_reg) begin
      back_rise_reg   <= big_rise;
      back_fall_reg   <= big_fall;
      back_quiet_reg  <= step_quiet_reg;
      back2_quiet_reg <= back_quiet_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      spike_reg <= 1'b0;
    end else if (step_valid_reg) begin
      spike_reg <= spike_next;
    end
  end

  // Flat top: eight consecutive judged samples high above the baseline, the
  // first seven within a quarter of the pile-up threshold of the last. The
  // run counts the high samples before this one, up to seven.
  localparam FLAT_PAST = 7;
  localparam FLAT_W = RANGE_W + 2;
  localparam RUN_COUNT_W = 3;
  localparam [RUN_COUNT_W-1:0] RUN_COUNT_FULL = FLAT_PAST;
  localparam [RUN_COUNT_W-1:0] RUN_COUNT_ONE = 1;

  reg [SAMPLE_W-1:0] recent_x_reg[0:FLAT_PAST-1];
  reg [RUN_COUNT_W-1:0] high_run_reg;
  reg flat_window_reg;
  reg [RANGE_W-1:0] flat_diff_reg[0:FLAT_PAST-1];
  reg signed [FLAT_W-1:0] flat_limit_reg;
  reg signed [FLAT_W-1:0] flat_limit_neg_reg;
  reg flat_reg;
  wire [RUN_COUNT_W-1:0] high_run_base = s1_first ? {RUN_COUNT_W{1'b0}} : high_run_reg;
  wire high_run_full = high_run_base == RUN_COUNT_FULL;
  wire [FLAT_PAST-1:0] flat_near;
  integer recent_index;

  always @(posedge clk) begin
    if (s1_valid) begin
      recent_x_reg[0] <= s1_x_reg;
      for (recent_index = 1; recent_index < FLAT_PAST; recent_index = recent_index + 1) begin
        recent_x_reg[recent_index] <= recent_x_reg[recent_index-1];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      high_run_reg    <= {RUN_COUNT_W{1'b0}};
      flat_window_reg <= 1'b0;
    end else begin
      if (s1_valid) begin
        high_run_reg <= !s1_high_reg ? {RUN_COUNT_W{1'b0}} :
            high_run_full ? RUN_COUNT_FULL : high_run_base + RUN_COUNT_ONE;
      end
      flat_window_reg <= s1_valid && s1_high_reg && high_run_full;
    end
  end

  generate
    for (bit_index = 0; bit_index < FLAT_PAST; bit_index = bit_index + 1) begin : g_flat
      wire signed [FLAT_W-1:0] diff_four = $signed({flat_diff_reg[bit_index], 2'b00});

      always @(posedge clk) begin
        if (s1_valid) begin
          flat_diff_reg[bit_index] <= {s1_x_reg[SAMPLE_W-1], s1_x_reg} -
              {recent_x_reg[bit_index][SAMPLE_W-1], recent_x_reg[bit_index]};
        end
      end

      assign flat_near[bit_index] = (diff_four < flat_limit_reg) &&
          (diff_four > flat_limit_neg_reg);
    end
  endgenerate

  always @(posedge clk) begin
    flat_limit_reg     <= $signed({{(FLAT_W - PU_THR_W) {1'b0}}, pu_thr});
    flat_limit_neg_reg <= -$signed({{(FLAT_W - PU_THR_W) {1'b0}}, pu_thr});
  end

  wire flat_hit = flat_window_reg && (&flat_near);
  wire flat_next = (!step_first_reg && flat_reg) || flat_hit;

  always @(posedge clk) begin
    if (!rst_n) begin
      flat_reg <= 1'b0;
    end else if (step_valid_reg) begin
      flat_reg <= flat_next;
    end
  end

  // Lines of the rules that look at flats. Bit k of a line kept at the step
  // stage belongs to the sample k + 1 before the one at that stage, and bit k
  // of the judged line, which is kept a stage earlier, to the sample k before.
  // Only the judged line is cleared between events, so the rules ask it that
  // each group starts inside this span.
  localparam JUDGED_LINE_W = 7;
  localparam FOUR_LINE_W = 6;
  localparam FALL_LINE_W = 3;
  localparam EIGHT_LINE_W = 4;
  localparam NEAR_PAST = 7;
  localparam APART_PAST = 5;
  localparam APART_W = RANGE_W + 3;
  localparam CHAIN_W = 3;

  reg [JUDGED_LINE_W-1:0] judged_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      judged_line_reg <= {JUDGED_LINE_W{1'b0}};
    end else if (step_last_reg) begin
      judged_line_reg <= {{(JUDGED_LINE_W - 1) {1'b0}}, s1_valid && s1_judged_reg};
    end else if (s1_valid) begin
      judged_line_reg <= {judged_line_reg[JUDGED_LINE_W-2:0], s1_judged_reg};
    end
  end

  // Flat fours and eights, built up one sample at a time from samples within
  // half the pile-up threshold of each other
  reg pair_flat_reg;
  reg three_flat_reg;
  reg four_flat_reg;
  reg five_flat_reg;
  reg six_flat_reg;
  reg seven_flat_reg;
  reg [FOUR_LINE_W-1:0] four_line_reg;
  reg [EIGHT_LINE_W-1:0] eight_line_reg;
  reg [FALL_LINE_W-1:0] fall_line_reg;
  wire [NEAR_PAST-1:0] near;
  wire pair_flat = step_judged_reg && near[0];
  wire three_flat = pair_flat_reg && pair_flat && near[1];
  wire four_flat = three_flat_reg && pair_flat && (&near[2:1]);
  wire five_flat = four_flat_reg && pair_flat && (&near[3:1]);
  wire six_flat = five_flat_reg && pair_flat && (&near[4:1]);
  wire seven_flat = six_flat_reg && pair_flat && (&near[5:1]);
  wire eight_flat = seven_flat_reg && pair_flat && (&near[6:1]);

  generate
    for (bit_index = 0; bit_index < NEAR_PAST; bit_index = bit_index + 1) begin : g_near
      wire signed [FLAT_W-1:0] diff_two = $signed(
          {flat_diff_reg[bit_index][RANGE_W-1], flat_diff_reg[bit_index], 1'b0}
      );

      assign near[bit_index] = (diff_two < flat_limit_reg) && (diff_two > flat_limit_neg_reg);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      pair_flat_reg  <= 1'b0;
      three_flat_reg <= 1'b0;
      four_flat_reg  <= 1'b0;
      five_flat_reg  <= 1'b0;
      six_flat_reg   <= 1'b0;
      seven_flat_reg <= 1'b0;
      four_line_reg  <= {FOUR_LINE_W{1'b0}};
      eight_line_reg <= {EIGHT_LINE_W{1'b0}};
      fall_line_reg  <= {FALL_LINE_W{1'b0}};
    end else if (step_valid_reg) begin
      pair_flat_reg  <= pair_flat;
      three_flat_reg <= three_flat;
      four_flat_reg  <= four_flat;
      five_flat_reg  <= five_flat;
      six_flat_reg   <= six_flat;
      seven_flat_reg <= seven_flat;
      four_line_reg  <= {four_line_reg[FOUR_LINE_W-2:0], four_flat};
      eight_line_reg <= {eight_line_reg[EIGHT_LINE_W-2:0], eight_flat};
      fall_line_reg  <= {fall_line_reg[FALL_LINE_W-2:0], big_fall};
    end
  end

  // Fall between flats: the four at this step, the eight before them, and the
  // fall of more than 5/8 of the threshold into the first of this four
  reg  fall_flats_reg;
  wire fall_flats_hit = four_flat && judged_line_reg[4] && eight_line_reg[3] && fall_line_reg[2];
  wire fall_flats_next = fall_flats_reg || fall_flats_hit;

  always @(posedge clk) begin
    if (!rst_n || step_last_reg) begin
      fall_flats_reg <= 1'b0;
    end else if (step_valid_reg) begin
      fall_flats_reg <= fall_flats_next;
    end
  end

  // Spike between flats. Per step, the sample stands more than 3/8 of the
  // threshold above or below each of the five before it. A middle sample
  // clears the four before it at its own step, and the four after it along
  // a diagonal chain that ends four or five steps later.
  reg signed [APART_W-1:0] apart_limit_reg;
  reg signed [APART_W-1:0] apart_limit_neg_reg;
  reg [APART_PAST-1:0] rise_before_line_reg;
  reg [APART_PAST-2:0] rise_before_far_line_reg;
  reg [APART_PAST-1:0] drop_before_line_reg;
  reg [APART_PAST-2:0] drop_before_far_line_reg;
  reg [CHAIN_W-1:0] rise_after_reg;
  reg [CHAIN_W-1:0] rise_after_far_reg;
  reg [CHAIN_W-1:0] drop_after_reg;
  reg [CHAIN_W-1:0] drop_after_far_reg;
  reg spike_flats_reg;
  wire [APART_PAST-1:0] higher;
  wire [APART_PAST-1:0] lower;
  wire [APART_W-1:0] apart_twice = {{(APART_W - PU_THR_W - 1) {1'b0}}, pu_thr, 1'b0};
  wire [APART_W-1:0] apart_once = {{(APART_W - PU_THR_W) {1'b0}}, pu_thr};
  wire [APART_W-1:0] apart_level = apart_twice + apart_once;

  always @(posedge clk) begin
    apart_limit_reg     <= $signed(apart_level);
    apart_limit_neg_reg <= -$signed(apart_level);
  end

  generate
    for (bit_index = 0; bit_index < APART_PAST; bit_index = bit_index + 1) begin : g_apart
      wire signed [APART_W-1:0] diff_eight = $signed({flat_diff_reg[bit_index], 3'b000});

      assign higher[bit_index] = diff_eight > apart_limit_reg;
      assign lower[bit_index]  = diff_eight < apart_limit_neg_reg;
    end
  endgenerate

  // Middle sample four back (j) or five and four back (j, j + 1)
  wire rise_before = &higher[APART_PAST-2:0];
  wire rise_before_far = &higher[APART_PAST-1:1];
  wire drop_before = &lower[APART_PAST-2:0];
  wire drop_before_far = &lower[APART_PAST-1:1];
  wire rise_after = rise_after_reg[CHAIN_W-1] && lower[3];
  wire rise_after_far = rise_after_far_reg[CHAIN_W-1] && lower[4];
  wire drop_after = drop_after_reg[CHAIN_W-1] && higher[3];
  wire drop_after_far = drop_after_far_reg[CHAIN_W-1] && higher[4];
  wire rise_one = rise_before_line_reg[3] && rise_after;
  wire drop_one = drop_before_line_reg[3] && drop_after;
  wire rise_two = rise_before_line_reg[4] && rise_before_far_line_reg[3] && rise_after_far &&
      rise_after;
  wire drop_two = drop_before_line_reg[4] && drop_before_far_line_reg[3] && drop_after_far &&
      drop_after;
  wire spike_one = (&judged_line_reg[5:4]) && four_line_reg[4] && (rise_one || drop_one);
  wire spike_two = (&judged_line_reg[6:4]) && four_line_reg[5] && (rise_two || drop_two);
  wire spike_flats_hit = four_flat && (spike_one || spike_two);
  wire spike_flats_next = spike_flats_reg || spike_flats_hit;

  always @(posedge clk) begin
    if (!rst_n) begin
      rise_before_line_reg     <= {APART_PAST{1'b0}};
      rise_before_far_line_reg <= {(APART_PAST - 1) {1'b0}};
      drop_before_line_reg     <= {APART_PAST{1'b0}};
      drop_before_far_line_reg <= {(APART_PAST - 1) {1'b0}};
      rise_after_reg           <= {CHAIN_W{1'b0}};
      rise_after_far_reg       <= {CHAIN_W{1'b0}};
      drop_after_reg           <= {CHAIN_W{1'b0}};
      drop_after_far_reg       <= {CHAIN_W{1'b0}};
    end else if (step_valid_reg) begin
      rise_before_line_reg     <= {rise_before_line_reg[APART_PAST-2:0], rise_before};
      rise_before_far_line_reg <= {rise_before_far_line_reg[APART_PAST-3:0], rise_before_far};
      drop_before_line_reg     <= {drop_before_line_reg[APART_PAST-2:0], drop_before};
      drop_before_far_line_reg <= {drop_before_far_line_reg[APART_PAST-3:0], drop_before_far};
      rise_after_reg           <= {rise_after_reg[CHAIN_W-2:0] & lower[CHAIN_W-1:1], lower[0]};
      rise_after_far_reg       <= {rise_after_far_reg[CHAIN_W-2:0] & lower[CHAIN_W:2], lower[1]};
      drop_after_reg           <= {drop_after_reg[CHAIN_W-2:0] & higher[CHAIN_W-1:1], higher[0]};
      drop_after_far_reg       <= {drop_after_far_reg[CHAIN_W-2:0] & higher[CHAIN_W:2], higher[1]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || step_last_reg) begin
      spike_flats_reg <= 1'b0;
    end else if (step_valid_reg) begin
      spike_flats_reg <= spike_flats_next;
    end
  end

  // Offset start: over the judged samples up to t - 5, their extremes and two
  // running sums of y, less and more a quarter of the threshold per sample.
  // Their mean lies that far off the baseline when the first sum ends above
  // zero or the second below.
  localparam LEAD_SUM_W = LEAD_W + $clog2(`KP_PRE_TRIGGER);

  reg lead_seen_reg;
  reg [SAMPLE_W-1:0] lead_min_reg;
  reg [SAMPLE_W-1:0] lead_max_reg;
  reg [LEAD_SUM_W-1:0] lead_low_sum_reg;
  reg [LEAD_SUM_W-1:0] lead_high_sum_reg;
  wire lead_here = s1_valid && s1_lead_reg;
  wire lead_going = lead_seen_reg && !step_last_reg;
  wire lead_below = $signed(s1_x_reg) < $signed(lead_min_reg);
  wire lead_above = $signed(s1_x_reg) > $signed(lead_max_reg);
  wire [LEAD_SUM_W-1:0] lead_low_step = {
    {(LEAD_SUM_W - LEAD_W) {s1_lead_low_reg[LEAD_W-1]}}, s1_lead_low_reg
  };
  wire [LEAD_SUM_W-1:0] lead_high_step = {
    {(LEAD_SUM_W - LEAD_W) {s1_lead_high_reg[LEAD_W-1]}}, s1_lead_high_reg
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      lead_seen_reg <= 1'b0;
    end else if (step_last_reg || lead_here) begin
      lead_seen_reg <= lead_here;
    end
  end

  always @(posedge clk) begin
    if (lead_here) begin
      if (!lead_going || lead_below) begin
        lead_min_reg <= s1_x_reg;
      end
      if (!lead_going || lead_above) begin
        lead_max_reg <= s1_x_reg;
      end
    end
  end

  // The sums restart behind the adders, which keeps the restart off their path
  always @(posedge clk) begin
    if (!rst_n) begin
      lead_low_sum_reg  <= {LEAD_SUM_W{1'b0}};
      lead_high_sum_reg <= {LEAD_SUM_W{1'b0}};
    end else if (step_last_reg) begin
      lead_low_sum_reg  <= lead_here ? lead_low_step : {LEAD_SUM_W{1'b0}};
      lead_high_sum_reg <= lead_here ? lead_high_step : {LEAD_SUM_W{1'b0}};
    end else if (lead_here) begin
      lead_low_sum_reg  <= lead_low_sum_reg + lead_low_step;
      lead_high_sum_reg <= lead_high_sum_reg + lead_high_step;
    end
  end

  // Shelf: a step from a judged sample below half the threshold onto judged
  // samples above the threshold. The run counts them up to eight, and its
  // extremes cover those eight. Only one run can be open, because a new step
  // needs a sample below half the threshold, which ends the old run. At the
  // restart the span's first sample can only be the one before a step.
  localparam SHELF_COUNT_W = 4;
  localparam [SHELF_COUNT_W-1:0] SHELF_COUNT_FULL = 8;
  localparam [SHELF_COUNT_W-1:0] SHELF_COUNT_ONE = 1;

  reg shelf_ready_reg;
  reg [SHELF_COUNT_W-1:0] shelf_count_reg;
  reg [SAMPLE_W-1:0] shelf_min_reg;
  reg [SAMPLE_W-1:0] shelf_max_reg;
  reg shelf_reg;
  wire shelf_restart = shelf_count_reg == {SHELF_COUNT_W{1'b0}};
  wire shelf_full = shelf_count_reg == SHELF_COUNT_FULL;
  wire shelf_open = s1_shelf_high_reg && (shelf_ready_reg || !shelf_restart);
  wire shelf_take = s1_valid && shelf_open && !shelf_full;
  wire shelf_below = $signed(s1_x_reg) < $signed(shelf_min_reg);
  wire shelf_above = $signed(s1_x_reg) > $signed(shelf_max_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      shelf_ready_reg <= 1'b0;
      shelf_count_reg <= {SHELF_COUNT_W{1'b0}};
    end else if (step_last_reg) begin
      shelf_ready_reg <= s1_valid && s1_under_half_reg;
      shelf_count_reg <= {SHELF_COUNT_W{1'b0}};
    end else if (s1_valid) begin
      shelf_ready_reg <= s1_under_half_reg;
      if (!shelf_open) begin
        shelf_count_reg <= {SHELF_COUNT_W{1'b0}};
      end else if (!shelf_full) begin
        shelf_count_reg <= shelf_count_reg + SHELF_COUNT_ONE;
      end
    end
  end

  always @(posedge clk) begin
    if (shelf_take && !step_last_reg) begin
      if (shelf_restart || shelf_below) begin
        shelf_min_reg <= s1_x_reg;
      end
      if (shelf_restart || shelf_above) begin
        shelf_max_reg <= s1_x_reg;
      end
    end
  end

  // Concave fall: the first largest judged sample and the distance from it,
  // and per step a second difference below minus the threshold. It counts
  // from four to nineteen samples past the peak, for a middle sample three to
  // eighteen past it, and a new peak forgets what the old one found.
  localparam AGE_W = 5;
  localparam [AGE_W-1:0] AGE_FULL = {AGE_W{1'b1}};
  localparam [AGE_W-1:0] AGE_ONE = 1;
  localparam [AGE_W-1:0] CONCAVE_FIRST = 4;
  localparam [AGE_W-1:0] CONCAVE_LAST = 19;
  localparam BEND_W = SAMPLE_W + 3;

  reg [SAMPLE_W-1:0] peak_reg;
  reg [AGE_W-1:0] peak_age_reg;
  reg [AGE_W-1:0] step_peak_age_reg;
  reg step_bend_reg;
  reg concave_reg;
  wire peak_new = s1_judged_reg && (!judged_seen || ($signed(s1_x_reg) > $signed(peak_reg)));
  wire [AGE_W-1:0] peak_age_base = judged_seen ? peak_age_reg : AGE_FULL;
  wire peak_age_full = peak_age_base == AGE_FULL;
  wire [AGE_W-1:0] peak_age_next = peak_new ? {AGE_W{1'b0}} :
      peak_age_full ? AGE_FULL : peak_age_base + AGE_ONE;
  wire [BEND_W-1:0] bend_newest = {{3{s1_x_reg[SAMPLE_W-1]}}, s1_x_reg};
  wire [BEND_W-1:0] bend_oldest = {{3{recent_x_reg[1][SAMPLE_W-1]}}, recent_x_reg[1]};
  wire [BEND_W-1:0] bend_middle = {{2{recent_x_reg[0][SAMPLE_W-1]}}, recent_x_reg[0], 1'b0};
  wire [BEND_W-1:0] bend_limit = {{(BEND_W - PU_THR_W) {1'b0}}, pu_thr};
  wire [BEND_W-1:0] bend = bend_newest + bend_oldest - bend_middle + bend_limit;
  wire peak_moved = step_peak_age_reg == {AGE_W{1'b0}};
  wire concave_reach = (step_peak_age_reg >= CONCAVE_FIRST) && (step_peak_age_reg <= CONCAVE_LAST);
  wire concave_hit = step_bend_reg && step_judged_reg && judged_line_reg[2] && concave_reach;
  wire concave_next = (!peak_moved && concave_reg) || concave_hit;

  always @(posedge clk) begin
    if (s1_valid && peak_new) begin
      peak_reg <= s1_x_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      peak_age_reg      <= AGE_FULL;
      step_peak_age_reg <= AGE_FULL;
      step_bend_reg     <= 1'b0;
    end else begin
      if (s1_valid) begin
        peak_age_reg <= peak_age_next;
      end
      step_peak_age_reg <= peak_age_next;
      step_bend_reg     <= bend[BEND_W-1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || step_last_reg) begin
      concave_reg <= 1'b0;
    end else if (step_valid_reg) begin
      concave_reg <= concave_next;
    end
  end

  // Rules on the shape of the span
  wire shape_next;
  wire [FLAT_PAST*SAMPLE_W-1:0] recent_x_bus;
  wire [FLAT_PAST*RANGE_W-1:0] flat_diff_bus;

  generate
    for (bit_index = 0; bit_index < FLAT_PAST; bit_index = bit_index + 1) begin : g_line_bus
      assign recent_x_bus[bit_index*SAMPLE_W+:SAMPLE_W] = recent_x_reg[bit_index];
      assign flat_diff_bus[bit_index*RANGE_W+:RANGE_W]  = flat_diff_reg[bit_index];
    end
  endgenerate

  kp_gate_stuck_shape u_shape (
      .clk              (clk),
      .rst_n            (rst_n),
      .pu_thr           (pu_thr),
      .thr_five         (spike_level_reg),
      .s0_x             (s0_x),
      .s1_valid         (s1_valid),
      .s1_judged        (s1_judged_reg),
      .s1_under_half    (s1_under_half_reg),
      .s1_lead_last     (s1_lead_last_reg),
      .s1_y             (s1_y_reg),
      .s1_prev_y        (prev_y_reg),
      .recent_x         (recent_x_bus),
      .recent_diff      (flat_diff_bus),
      .step_valid       (step_valid_reg),
      .step_last        (step_last_reg),
      .big_rise         (big_rise),
      .big_fall         (big_fall),
      .three_flat       (three_flat),
      .four_flat        (four_flat),
      .eight_flat       (eight_flat),
      .four_flat_before (four_line_reg[0]),
      .eight_flat_before(eight_line_reg[0]),
      .judged_line      (judged_line_reg),
      .higher           (higher),
      .lower            (lower),
      .peak_age         (step_peak_age_reg),
      .stuck_next       (shape_next)
  );

  // The group before the pulse and the shelf are flat when twice their range
  // stays under the threshold. Their trackers hold still past the last
  // sample, as the per-bit extremes do.
  wire [FLAT_W-1:0] lead_max_twice = {{2{lead_max_reg[SAMPLE_W-1]}}, lead_max_reg, 1'b0};
  wire [FLAT_W-1:0] lead_min_twice = {{2{lead_min_reg[SAMPLE_W-1]}}, lead_min_reg, 1'b0};
  wire [FLAT_W-1:0] shelf_max_twice = {{2{shelf_max_reg[SAMPLE_W-1]}}, shelf_max_reg, 1'b0};
  wire [FLAT_W-1:0] shelf_min_twice = {{2{shelf_min_reg[SAMPLE_W-1]}}, shelf_min_reg, 1'b0};
  wire [FLAT_W-1:0] lead_spread = lead_max_twice - lead_min_twice - $unsigned(flat_limit_reg);
  wire [FLAT_W-1:0] shelf_spread = shelf_max_twice - shelf_min_twice - $unsigned(flat_limit_reg);
  wire lead_low_over = !lead_low_sum_reg[LEAD_SUM_W-1] && (|lead_low_sum_reg);
  wire lead_high_under = lead_high_sum_reg[LEAD_SUM_W-1];
  wire lead_hit = lead_seen_reg && lead_spread[FLAT_W-1] && (lead_low_over || lead_high_under);
  wire shelf_hit = shelf_full && shelf_spread[FLAT_W-1];
  wire shelf_next = shelf_reg || shelf_hit;
  wire flats_next = fall_flats_next || spike_flats_next || concave_next || lead_hit || shelf_next ||
      shape_next;

  always @(posedge clk) begin
    if (!rst_n || step_last_reg) begin
      shelf_reg <= 1'b0;
    end else begin
      shelf_reg <= shelf_next;
    end
  end

  // Stuck verdict in three stages after the last sample: the span's figures,
  // its range and moved bits, then the rule per bit. The steps lag the other
  // figures by a cycle and join at the second stage.
  localparam [RANGE_W-1:0] RANGE_ONE = 1;

  reg stuck2_valid_reg;
  reg stuck2_slot_reg;
  reg stuck2_seen_reg;
  reg [HOLD_BITS-1:0] stuck2_hold_reg;
  reg [SAMPLE_W-1:0] stuck2_moved_reg;
  reg [SAMPLE_W-1:0] stuck2_min_reg;
  reg [SAMPLE_W-1:0] stuck2_max_reg;
  reg stuck2_steps_on_reg;
  reg [STUCK_BITS-1:0] stuck2_high_reg;
  reg stuck3_valid_reg;
  reg stuck3_slot_reg;
  reg stuck3_seen_reg;
  reg [STUCK_BITS-1:0] stuck3_hold_reg;
  reg [SAMPLE_W-1:0] stuck3_moved_reg;
  reg [RANGE_W-1:0] stuck3_range_reg;
  reg [RANGE_W-1:0] stuck3_dip_rise_reg;
  reg [RANGE_W-1:0] stuck3_step_min_reg;
  reg stuck3_steps_on_reg;
  reg [STUCK_BITS-1:0] stuck3_high_reg;
  reg [RANGE_W-1:0] stuck3_tail_range_reg[0:STUCK_BITS-1];
  reg [STUCK_BITS-1:0] stuck3_saw_reg;
  reg stuck3_sudden_reg;
  reg stuck3_spike_reg;
  reg stuck3_flat_reg;
  reg stuck3_flats_reg;
  wire [STUCK_BITS-1:0] stuck_bits;
  wire [STUCK_BITS-1:0] inside_bits;
  wire [STUCK_BITS-1:0] high_bits;

  // Bits above half the pile-up threshold, 2^(i+1) > PU_THR
  generate
    for (bit_index = 0; bit_index < STUCK_BITS; bit_index = bit_index + 1) begin : g_high
      localparam [PU_THR_W:0] HIGH_WEIGHT = 2 << bit_index;
      assign high_bits[bit_index] = {1'b0, pu_thr} < HIGH_WEIGHT;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      stuck2_valid_reg <= 1'b0;
      stuck3_valid_reg <= 1'b0;
    end else begin
      stuck2_valid_reg <= s1_last && (stuck_any_next || (|hold_seen_next));
      stuck3_valid_reg <= stuck2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s1_last) begin
      stuck2_slot_reg <= s1_slot;
      stuck2_seen_reg <= stuck_any_next;
      stuck2_hold_reg <= hold_seen_next;
      stuck2_moved_reg <= stuck_and_next ^ stuck_or_next;
      stuck2_min_reg <= stuck_min_next;
      stuck2_max_reg <= stuck_max_next;
      stuck2_steps_on_reg <= steps_on;
      stuck2_high_reg <= high_bits & {STUCK_BITS{judged_seen_next}};
    end
  end

  always @(posedge clk) begin
    if (stuck2_valid_reg) begin
      stuck3_slot_reg <= stuck2_slot_reg;
      stuck3_seen_reg <= stuck2_seen_reg;
      stuck3_hold_reg <= {{(STUCK_BITS - HOLD_BITS) {1'b0}}, stuck2_hold_reg};
      stuck3_moved_reg <= stuck2_moved_reg;
      stuck3_range_reg <= {stuck2_max_reg[SAMPLE_W-1], stuck2_max_reg} -
          {stuck2_min_reg[SAMPLE_W-1], stuck2_min_reg};
      stuck3_dip_rise_reg <= dip_rise_max_next;
      stuck3_step_min_reg <= step_min_next;
      stuck3_steps_on_reg <= stuck2_steps_on_reg;
      stuck3_high_reg <= stuck2_high_reg;
      stuck3_saw_reg <= saw_next;
      stuck3_sudden_reg <= sudden_next;
      stuck3_spike_reg <= spike_next;
      stuck3_flat_reg <= flat_next;
      stuck3_flats_reg <= flats_next;
    end
  end

  // The trackers hold still until the next event's first sample, which comes
  // at least two cycles after this one
  generate
    for (bit_index = 0; bit_index < STUCK_BITS; bit_index = bit_index + 1) begin : g_tail_range
      always @(posedge clk) begin
        if (stuck2_valid_reg) begin
          stuck3_tail_range_reg[bit_index] <=
              {tail_max_reg[bit_index][SAMPLE_W-1], tail_max_reg[bit_index]} -
              {tail_min_reg[bit_index][SAMPLE_W-1], tail_min_reg[bit_index]};
        end
      end
    end
  endgenerate

  generate
    for (bit_index = 0; bit_index < STUCK_BITS; bit_index = bit_index + 1) begin : g_stuck_bit
      localparam [RANGE_W:0] FALL_LIMIT = {(RANGE_W + 1) {1'b0}} - ({1'b0, RANGE_ONE} << bit_index);
      wire [RANGE_W:0] step_min_twice = {stuck3_step_min_reg, 1'b0};
      wire fall_hit = stuck3_steps_on_reg && ($signed(step_min_twice) < $signed(FALL_LIMIT));

      assign stuck_bits[bit_index] = stuck3_hold_reg[bit_index] ||
          (stuck3_seen_reg && !stuck3_moved_reg[bit_index] &&
          ((stuck3_range_reg > (RANGE_ONE << (bit_index + 1))) ||
          (|stuck3_moved_reg[SAMPLE_W-1:bit_index+1]) ||
          ({stuck3_dip_rise_reg, 1'b0} > {1'b0, RANGE_ONE << bit_index}) || fall_hit));
    end
  endgenerate

  generate
    for (bit_index = 0; bit_index < STUCK_BITS; bit_index = bit_index + 1) begin : g_inside_bit
      localparam [RANGE_W-1:0] TAIL_LIMIT = 2 << bit_index;

      assign inside_bits[bit_index] = stuck3_high_reg[bit_index] &&
          ((stuck3_tail_range_reg[bit_index] > TAIL_LIMIT) || stuck3_saw_reg[bit_index]);
    end
  endgenerate

  assign verdict_valid = stuck3_valid_reg;
  assign verdict_slot = stuck3_slot_reg;
  assign verdict_stuck = (|stuck_bits) ||
      (stuck3_steps_on_reg && ((|inside_bits) || stuck3_sudden_reg || stuck3_spike_reg ||
      stuck3_flat_reg || stuck3_flats_reg));

endmodule
