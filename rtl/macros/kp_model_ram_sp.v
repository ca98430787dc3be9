// Behavioural one-port macro core, simulation only
module kp_model_ram_sp #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ce,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output reg  [ WIDTH-1:0] rdata
);

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];

  // A write cycle also reads, and returns the word as it was before the write.
  // The output holds between reads, which the wrappers rely on.
  always @(posedge clk) begin
    if (ce) begin
      if (we) begin
        mem_reg[addr] <= wdata;
      end
      rdata <= mem_reg[addr];
    end
  end

endmodule
