// Multiply-accumulate lane of the template fit
//
// The first stage reduces the rows of a signed product to a sum and a carry
// word through a tree of carry-save adders, and the second adds both words to
// the running sum with one more carry-save level and one carry-propagate add.
// The tree works at the width of the running sum, so that the two words add up
// to the product modulo 2^SUM_W and need no sign extension of their own.
module kp_fit_mac #(
    parameter A_W   = 21,
    parameter B_W   = 16,
    parameter SUM_W = 43
) (
    input  wire             clk,
    input  wire             product_enable,
    input  wire [  A_W-1:0] in_a,
    input  wire [  B_W-1:0] in_b,
    input  wire             sum_enable,
    input  wire             sum_first,
    output wire [SUM_W-1:0] sum
);

  // Both operands are signed. The row of the sign bit of b has negative
  // weight, so it enters as the complement of a, and one more row holds the
  // one that completes the negation.
  localparam SIGN_ROW = B_W - 1;
  localparam ONE_ROW = B_W;
  localparam NUM_ROWS = B_W + 1;
  // Each adder takes three words and leaves two
  localparam NUM_ADDERS = NUM_ROWS - 2;
  localparam NUM_TERMS = NUM_ROWS + 2 * NUM_ADDERS;

  integer i;

  // Stage 1: rows and carry-save tree
  wire [SUM_W-1:0] a_wide;
  reg [SUM_W-1:0] term[0:NUM_TERMS-1];
  reg [SUM_W-1:0] product_sum_reg;
  reg [SUM_W-1:0] product_carry_reg;

  assign a_wide = {{(SUM_W - A_W) {in_a[A_W-1]}}, in_a};

  // Adder k takes terms 3k to 3k+2 and writes terms NUM_ROWS+2k and
  // NUM_ROWS+2k+1, which gives a tree of logarithmic depth
  always @(*) begin
    for (i = 0; i < SIGN_ROW; i = i + 1) begin
      term[i] = in_b[i] ? (a_wide << i) : {SUM_W{1'b0}};
    end
    term[SIGN_ROW] = in_b[SIGN_ROW] ? (~a_wide << SIGN_ROW) : {SUM_W{1'b0}};
    term[ONE_ROW]  = {{(SUM_W - 1) {1'b0}}, in_b[SIGN_ROW]} << SIGN_ROW;
    for (i = 0; i < NUM_ADDERS; i = i + 1) begin
      term[NUM_ROWS+2*i] = term[3*i] ^ term[3*i+1] ^ term[3*i+2];
      term[NUM_ROWS+2*i+1] = ((term[3*i] & term[3*i+1]) | (term[3*i] & term[3*i+2])
          | (term[3*i+1] & term[3*i+2])) << 1;
    end
  end

  always @(posedge clk) begin
    if (product_enable) begin
      product_sum_reg   <= term[NUM_TERMS-2];
      product_carry_reg <= term[NUM_TERMS-1];
    end
  end

  // Stage 2: running sum
  reg  [SUM_W-1:0] sum_reg;
  wire [SUM_W-1:0] base;
  wire [SUM_W-1:0] level_sum;
  wire [SUM_W-1:0] level_carry;

  assign base = sum_first ? {SUM_W{1'b0}} : sum_reg;
  assign level_sum = base ^ product_sum_reg ^ product_carry_reg;
  assign level_carry = ((base & product_sum_reg) | (base & product_carry_reg)
      | (product_sum_reg & product_carry_reg)) << 1;

  always @(posedge clk) begin
    if (sum_enable) begin
      sum_reg <= level_sum + level_carry;
    end
  end

  assign sum = sum_reg;

endmodule
