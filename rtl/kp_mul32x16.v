// Three-stage signed 32 x unsigned 16 multiplier
//
// The first stage forms the four products of a with the 4-bit digits of b,
// the second adds them in pairs, and the third adds the two halves. Each stage
// then holds one carry-propagate add of at most 48 bits. The tag travels with
// its operands, and valid is the only reset state.
module kp_mul32x16 #(
    parameter TAG_W = 1
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    in_valid,
    input  wire signed [     31:0] in_a,
    input  wire        [     15:0] in_b,
    input  wire        [TAG_W-1:0] in_tag,
    output wire                    out_valid,
    output wire signed [     47:0] out_product,
    output wire        [TAG_W-1:0] out_tag
);

  localparam A_W = 32;
  localparam DIGIT_W = 4;
  localparam DIGIT_PRODUCT_W = A_W + DIGIT_W;
  localparam PAIR_W = DIGIT_PRODUCT_W + DIGIT_W;
  localparam PRODUCT_W = 48;

  // Stage 1: digit products
  wire signed [DIGIT_PRODUCT_W-1:0] a_wide;
  wire signed [DIGIT_PRODUCT_W-1:0] digit_0;
  wire signed [DIGIT_PRODUCT_W-1:0] digit_1;
  wire signed [DIGIT_PRODUCT_W-1:0] digit_2;
  wire signed [DIGIT_PRODUCT_W-1:0] digit_3;
  reg signed [DIGIT_PRODUCT_W-1:0] product_0_reg;
  reg signed [DIGIT_PRODUCT_W-1:0] product_1_reg;
  reg signed [DIGIT_PRODUCT_W-1:0] product_2_reg;
  reg signed [DIGIT_PRODUCT_W-1:0] product_3_reg;
  reg [TAG_W-1:0] tag_1_reg;
  reg valid_1_reg;

  assign a_wide  = $signed({{DIGIT_W{in_a[A_W-1]}}, in_a});
  assign digit_0 = $signed({{(DIGIT_PRODUCT_W - DIGIT_W) {1'b0}}, in_b[3:0]});
  assign digit_1 = $signed({{(DIGIT_PRODUCT_W - DIGIT_W) {1'b0}}, in_b[7:4]});
  assign digit_2 = $signed({{(DIGIT_PRODUCT_W - DIGIT_W) {1'b0}}, in_b[11:8]});
  assign digit_3 = $signed({{(DIGIT_PRODUCT_W - DIGIT_W) {1'b0}}, in_b[15:12]});

  always @(posedge clk) begin
    if (in_valid) begin
      product_0_reg <= a_wide * digit_0;
      product_1_reg <= a_wide * digit_1;
      product_2_reg <= a_wide * digit_2;
      product_3_reg <= a_wide * digit_3;
      tag_1_reg <= in_tag;
    end
  end

  // Stage 2: pair sums
  wire signed [PAIR_W-1:0] pair_low;
  wire signed [PAIR_W-1:0] pair_high;
  reg signed [PAIR_W-1:0] pair_low_reg;
  reg signed [PAIR_W-1:0] pair_high_reg;
  reg [TAG_W-1:0] tag_2_reg;
  reg valid_2_reg;

  assign pair_low = $signed(
      {{DIGIT_W{product_0_reg[DIGIT_PRODUCT_W-1]}}, product_0_reg}
  ) + $signed(
      {product_1_reg, {DIGIT_W{1'b0}}}
  );
  assign pair_high = $signed(
      {{DIGIT_W{product_2_reg[DIGIT_PRODUCT_W-1]}}, product_2_reg}
  ) + $signed(
      {product_3_reg, {DIGIT_W{1'b0}}}
  );

  always @(posedge clk) begin
    if (valid_1_reg) begin
      pair_low_reg <= pair_low;
      pair_high_reg <= pair_high;
      tag_2_reg <= tag_1_reg;
    end
  end

  // Stage 3: final sum
  wire signed [PRODUCT_W-1:0] product;
  reg signed [PRODUCT_W-1:0] product_reg;
  reg [TAG_W-1:0] tag_3_reg;
  reg valid_3_reg;

  assign product = $signed(
      {{(PRODUCT_W - PAIR_W) {pair_low_reg[PAIR_W-1]}}, pair_low_reg}
  ) + $signed(
      {pair_high_reg, {(2 * DIGIT_W) {1'b0}}}
  );

  always @(posedge clk) begin
    if (valid_2_reg) begin
      product_reg <= product;
      tag_3_reg   <= tag_2_reg;
    end
  end

  // Valid pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_1_reg <= 1'b0;
      valid_2_reg <= 1'b0;
      valid_3_reg <= 1'b0;
    end else begin
      valid_1_reg <= in_valid;
      valid_2_reg <= valid_1_reg;
      valid_3_reg <= valid_2_reg;
    end
  end

  assign out_valid = valid_3_reg;
  assign out_product = product_reg;
  assign out_tag = tag_3_reg;

endmodule
