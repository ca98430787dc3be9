// Saturating 32-bit event counter
//
// The increment is registered before the add, so a count shows up two cycles
// after its event. This keeps the 33-bit add alone in its stage.
module kp_dma_counter #(
    parameter INC_W = 6
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [INC_W-1:0] inc,
    output wire [     31:0] count
);

  localparam [31:0] COUNT_MAX = 32'hFFFF_FFFF;

  reg  [INC_W-1:0] inc_reg;
  reg  [     31:0] count_reg;
  wire [     32:0] sum;

  assign sum = {1'b0, count_reg} + {{(33 - INC_W) {1'b0}}, inc_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      inc_reg   <= {INC_W{1'b0}};
      count_reg <= 32'd0;
    end else begin
      inc_reg   <= inc;
      count_reg <= sum[32] ? COUNT_MAX : sum[31:0];
    end
  end

  assign count = count_reg;

endmodule
