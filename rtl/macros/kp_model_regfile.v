// Behavioural 1R1W macro core with bit write mask, simulation only
module kp_model_regfile #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 64,
    parameter ADDR_W = 6
) (
    input  wire              rclk,
    input  wire              wclk,
    input  wire              ren,
    input  wire [ADDR_W-1:0] raddr,
    output reg  [ WIDTH-1:0] rdata,
    input  wire              wen,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [ WIDTH-1:0] wdata,
    input  wire [ WIDTH-1:0] wmask
);

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];

  // A set mask bit enables the write of that data bit. The wrappers drive all
  // ones, so the polarity never reaches the design.
  always @(posedge wclk) begin
    if (wen) begin
      mem_reg[waddr] <= (wdata & wmask) | (mem_reg[waddr] & ~wmask);
    end
  end

  // A read of the word being written returns the old word, because both ports
  // sample on the same edge. The output holds between reads.
  always @(posedge rclk) begin
    if (ren) begin
      rdata <= mem_reg[raddr];
    end
  end

endmodule
