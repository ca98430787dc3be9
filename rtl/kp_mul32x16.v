// Three-stage signed 32 x unsigned 16 multiplier
//
// The first stage reduces the sixteen rows of a, one for each bit of b, to a
// sum and a carry word through a tree of carry-save adders, so that it holds
// no carry-propagate add. The second stage adds the low halves of the two
// words and the third adds the high halves with that carry. The tag travels
// with its operands, and valid is the only reset state.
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
  localparam B_W = 16;
  localparam PRODUCT_W = 48;
  localparam HALF_W = PRODUCT_W / 2;
  // Each adder takes three words and leaves two, so 16 rows take 14 adders
  localparam NUM_ADDERS = B_W - 2;
  localparam NUM_TERMS = B_W + 2 * NUM_ADDERS;

  integer i;

  // Stage 1: rows and carry-save tree
  wire [PRODUCT_W-1:0] a_wide;
  reg [PRODUCT_W-1:0] term[0:NUM_TERMS-1];
  reg [PRODUCT_W-1:0] sum_1_reg;
  reg [PRODUCT_W-1:0] carry_1_reg;
  reg [TAG_W-1:0] tag_1_reg;
  reg valid_1_reg;

  assign a_wide = {{(PRODUCT_W - A_W) {in_a[A_W-1]}}, in_a};

  // Adder k takes terms 3k to 3k+2 and writes terms 16+2k and 17+2k, which
  // gives a tree of six adder levels.
  always @(*) begin
    for (i = 0; i < B_W; i = i + 1) begin
      term[i] = in_b[i] ? (a_wide << i) : {PRODUCT_W{1'b0}};
    end
    for (i = 0; i < NUM_ADDERS; i = i + 1) begin
      term[B_W+2*i] = term[3*i] ^ term[3*i+1] ^ term[3*i+2];
      term[B_W+2*i+1] = ((term[3*i] & term[3*i+1]) | (term[3*i] & term[3*i+2])
          | (term[3*i+1] & term[3*i+2])) << 1;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      sum_1_reg   <= term[NUM_TERMS-2];
      carry_1_reg <= term[NUM_TERMS-1];
      tag_1_reg   <= in_tag;
    end
  end

  // Stage 2: low half
  wire [HALF_W:0] low_sum;
  reg [HALF_W-1:0] low_2_reg;
  reg low_carry_2_reg;
  reg [HALF_W-1:0] high_sum_2_reg;
  reg [HALF_W-1:0] high_carry_2_reg;
  reg [TAG_W-1:0] tag_2_reg;
  reg valid_2_reg;

  assign low_sum = {1'b0, sum_1_reg[HALF_W-1:0]} + {1'b0, carry_1_reg[HALF_W-1:0]};

  always @(posedge clk) begin
    if (valid_1_reg) begin
      low_2_reg <= low_sum[HALF_W-1:0];
      low_carry_2_reg <= low_sum[HALF_W];
      high_sum_2_reg <= sum_1_reg[PRODUCT_W-1:HALF_W];
      high_carry_2_reg <= carry_1_reg[PRODUCT_W-1:HALF_W];
      tag_2_reg <= tag_1_reg;
    end
  end

  // Stage 3: high half
  wire [HALF_W-1:0] high_sum;
  reg [PRODUCT_W-1:0] product_reg;
  reg [TAG_W-1:0] tag_3_reg;
  reg valid_3_reg;

  assign high_sum = high_sum_2_reg + high_carry_2_reg + {{(HALF_W - 1) {1'b0}}, low_carry_2_reg};

  always @(posedge clk) begin
    if (valid_2_reg) begin
      product_reg <= {high_sum, low_2_reg};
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
  assign out_product = $signed(product_reg);
  assign out_tag = tag_3_reg;

endmodule
