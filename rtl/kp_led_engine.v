// Gain update engine of the LED tracking
//
// We find the target gain by bisection from the top bit, one product of the
// three-stage multiplier per step, so each of the 16 steps takes five cycles:
// issue, three product stages and the compare. The smoothing, rounding and
// clamp then run down a short pipeline, and done is raised at a fixed count so
// that every update takes exactly the same time.
`include "kp_defs.vh"

module kp_led_engine (
    input wire clk,
    input wire rst_n,

    // Update request, operands valid with start
    input wire        start,
    input wire [31:0] mean,
    input wire [31:0] ref_level,
    input wire [15:0] gain,
    input wire [ 2:0] smooth,
    input wire [15:0] gain_min,
    input wire [15:0] gain_max,
    input wire        cancel,

    // Result
    output wire        busy,
    output wire        done,
    output wire [15:0] target,
    output wire [15:0] new_gain,
    output wire        range
);

  localparam GAIN_W = `KP_GAIN_W;
  localparam FRAC_W = `KP_GAIN_FRAC;
  localparam MEAN_W = 32;
  localparam PRODUCT_W = 48;
  localparam REF_W = 32;
  localparam BOUND_W = PRODUCT_W + 2;
  localparam SPLIT = 24;
  localparam DIFF_W = GAIN_W + 2;
  localparam COUNT_W = 7;
  localparam PHASE_W = 3;
  localparam [COUNT_W-1:0] DONE_COUNT = `KP_LED_UPDATE_LAG - 1;
  localparam [PHASE_W-1:0] PHASE_ISSUE = 3'd0;
  localparam [PHASE_W-1:0] PHASE_PRODUCT = 3'd3;
  localparam [PHASE_W-1:0] PHASE_DECIDE = 3'd4;
  localparam [GAIN_W-1:0] TOP_BIT = {1'b1, {(GAIN_W - 1) {1'b0}}};

  // Control
  reg                busy_reg;
  reg  [COUNT_W-1:0] count_reg;
  reg  [PHASE_W-1:0] phase_reg;
  wire               accept = start && !busy_reg;
  wire               finish = busy_reg && (count_reg == DONE_COUNT);

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg  <= 1'b0;
      count_reg <= {COUNT_W{1'b0}};
      phase_reg <= PHASE_ISSUE;
    end else if (accept) begin
      busy_reg  <= 1'b1;
      count_reg <= {COUNT_W{1'b0}};
      phase_reg <= PHASE_ISSUE;
    end else if (busy_reg) begin
      if (cancel || finish) begin
        busy_reg <= 1'b0;
      end
      count_reg <= count_reg + {{(COUNT_W - 1) {1'b0}}, 1'b1};
      phase_reg <= (phase_reg == PHASE_DECIDE) ? PHASE_ISSUE : phase_reg + 3'd1;
    end
  end

  // Operands
  reg [MEAN_W-1:0] mean_reg;
  reg [REF_W-1:0] ref_reg;
  reg [GAIN_W-1:0] gain_reg;
  reg [2:0] smooth_reg;
  reg [GAIN_W-1:0] min_reg;
  reg [GAIN_W-1:0] max_reg;

  always @(posedge clk) begin
    if (accept) begin
      mean_reg   <= mean;
      ref_reg    <= ref_level;
      gain_reg   <= gain;
      smooth_reg <= smooth;
      min_reg    <= gain_min;
      max_reg    <= gain_max;
    end
  end

  // Bisection. The multiplier reads the mean as signed, which takes 2^32*g
  // off the product of a mean of 2^31 or more, so we take the same amount off
  // the bound. It touches only the bound's bits from 32 up, and the compare is
  // split at bit 24 over two cycles.
  reg [GAIN_W-1:0] bit_reg;
  reg [GAIN_W-1:0] candidate_reg;
  reg [GAIN_W-1:0] target_reg;
  reg [BOUND_W-1:0] bound_reg;
  reg high_less_reg;
  reg high_equal_reg;
  reg low_fits_reg;
  wire issue = busy_reg && (phase_reg == PHASE_ISSUE) && (bit_reg != {GAIN_W{1'b0}});
  wire signed [PRODUCT_W-1:0] product;
  wire product_valid;
  wire product_tag;
  wire [BOUND_W-1:0] product_wide = {{(BOUND_W - PRODUCT_W) {product[PRODUCT_W-1]}}, product};
  wire [BOUND_W-1:0] ref_scaled = {{(BOUND_W - REF_W - FRAC_W) {1'b0}}, ref_reg, {FRAC_W{1'b0}}};
  wire [BOUND_W-MEAN_W-1:0] bound_high = ref_scaled[BOUND_W-1:MEAN_W] -
      {{(BOUND_W - MEAN_W - GAIN_W) {1'b0}}, mean_reg[MEAN_W-1] ? candidate_reg : {GAIN_W{1'b0}}};
  wire fits = high_less_reg || (high_equal_reg && low_fits_reg);
  wire [GAIN_W-1:0] accepted = fits ? candidate_reg : target_reg;
  wire [GAIN_W-1:0] next_bit = bit_reg >> 1;

  kp_mul32x16 #(
      .TAG_W(1)
  ) u_mul (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (issue),
      .in_a       ($signed(mean_reg)),
      .in_b       (candidate_reg),
      .in_tag     (1'b0),
      .out_valid  (product_valid),
      .out_product(product),
      .out_tag    (product_tag)
  );

  always @(posedge clk) begin
    if (accept) begin
      bit_reg       <= TOP_BIT;
      candidate_reg <= TOP_BIT;
      target_reg    <= {GAIN_W{1'b0}};
    end else if (busy_reg && (phase_reg == PHASE_DECIDE) && (bit_reg != {GAIN_W{1'b0}})) begin
      bit_reg       <= next_bit;
      candidate_reg <= accepted | next_bit;
      target_reg    <= accepted;
    end
    if (phase_reg == PHASE_ISSUE) begin
      bound_reg <= {bound_high, ref_scaled[MEAN_W-1:0]};
    end
    if (phase_reg == PHASE_PRODUCT) begin
      high_less_reg <= $signed(product_wide[BOUND_W-1:SPLIT]) < $signed(bound_reg[BOUND_W-1:SPLIT]);
      high_equal_reg <= product_wide[BOUND_W-1:SPLIT] == bound_reg[BOUND_W-1:SPLIT];
      low_fits_reg <= product_wide[SPLIT-1:0] <= bound_reg[SPLIT-1:0];
    end
  end

  // Smoothing, one operation a stage; the stages settle long before done
  reg signed [DIFF_W-1:0] diff_reg;
  reg signed [DIFF_W-1:0] step_reg;
  reg signed [DIFF_W-1:0] sum_reg;
  reg [GAIN_W-1:0] upper_reg;
  reg [GAIN_W-1:0] new_gain_reg;
  reg range_reg;
  wire [DIFF_W-1:0] half_bit = {{(DIFF_W - 1) {1'b0}}, 1'b1} << (smooth_reg - 3'd1);
  wire signed [DIFF_W-1:0] half = $signed((smooth_reg == 3'd0) ? {DIFF_W{1'b0}} : half_bit);
  wire signed [DIFF_W-1:0] rounded = diff_reg + half;
  wire signed [DIFF_W-1:0] sum_full = $signed({2'b00, gain_reg}) + step_reg;

  always @(posedge clk) begin
    diff_reg <= $signed({2'b00, target_reg}) - $signed({2'b00, gain_reg});
    range_reg <= (target_reg < min_reg) || (target_reg > max_reg);
    step_reg <= rounded >>> smooth_reg;
    sum_reg <= sum_full;
    upper_reg <= (sum_reg[GAIN_W-1:0] > max_reg) ? max_reg : sum_reg[GAIN_W-1:0];
    new_gain_reg <= (upper_reg < min_reg) ? min_reg : upper_reg;
  end

  wire unused_product = &{1'b0, product_valid, product_tag, sum_reg[DIFF_W-1:GAIN_W]};

  assign busy = busy_reg;
  assign done = finish && !cancel;
  assign target = target_reg;
  assign new_gain = new_gain_reg;
  assign range = range_reg;

endmodule
