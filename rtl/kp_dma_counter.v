// Saturating 32-bit event counter
//
// The increment is registered before the add, so a count shows up two cycles
// after its event. Only the low 12 bits take the add, and the upper 20 bits step
// on its carry in two 10-bit segments. A carry into two segments of all ones
// saturates the count.
module kp_dma_counter #(
    parameter INC_W = 6
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [INC_W-1:0] inc,
    output wire [     31:0] count
);

  // The add must be at least as wide as the increment, so that it carries at most one
  localparam LOW_W = (INC_W > 12) ? INC_W : 12;
  localparam MIDDLE_W = (32 - LOW_W) / 2;
  localparam HIGH_W = 32 - LOW_W - MIDDLE_W;
  localparam [LOW_W-1:0] LOW_MAX = {LOW_W{1'b1}};
  localparam [MIDDLE_W-1:0] MIDDLE_ONE = 1;
  localparam [HIGH_W-1:0] HIGH_ONE = 1;

  reg  [   INC_W-1:0] inc_reg;
  reg  [   LOW_W-1:0] low_reg;
  reg  [MIDDLE_W-1:0] middle_reg;
  reg  [  HIGH_W-1:0] high_reg;
  wire [     LOW_W:0] low_sum;
  wire                carry;
  wire                middle_full;
  wire                high_full;
  wire                saturate;

  // The all-ones flags are read off the segments rather than kept in registers
  // of their own. They settle beside the low add, and every state of the count
  // steps as the 33-bit add did, so an induction proof meets no flag that
  // disagrees with its segment.
  assign low_sum = {1'b0, low_reg} + {{(LOW_W + 1 - INC_W) {1'b0}}, inc_reg};
  assign carry = low_sum[LOW_W];
  assign middle_full = &middle_reg;
  assign high_full = &high_reg;
  assign saturate = carry && middle_full && high_full;

  always @(posedge clk) begin
    if (!rst_n) begin
      inc_reg    <= {INC_W{1'b0}};
      low_reg    <= {LOW_W{1'b0}};
      middle_reg <= {MIDDLE_W{1'b0}};
      high_reg   <= {HIGH_W{1'b0}};
    end else begin
      inc_reg <= inc;

      // Saturated, the upper segments are all ones already and stay so
      if (saturate) begin
        low_reg <= LOW_MAX;
      end else begin
        low_reg <= low_sum[LOW_W-1:0];
        if (carry) begin
          middle_reg <= middle_reg + MIDDLE_ONE;
          if (middle_full) begin
            high_reg <= high_reg + HIGH_ONE;
          end
        end
      end
    end
  end

  assign count = {high_reg, middle_reg, low_reg};

endmodule
