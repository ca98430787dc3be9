// Proof model of fakeregfile_128x64 that holds the forest proof's table
//
// A read returns the node word that the forest proof chose for that address,
// so the proof needs no load phase. Bank 0 holds the two trees and every
// other word reads 0. Writes are not modelled, and the proof makes none.
`include "kp_defs.vh"

module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output wire [63:0] rdata_out,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  wire [2*`KP_TREE_NODES*64-1:0] words = kp_tree_proof.table_words;
  reg [63:0] rdata_reg;
  wire unused_write = wclk ^ wen_in ^ (^waddr_in) ^ (^wdata_in) ^ (^wmask_in);

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_reg <= (raddr_in[6] || (raddr_in[4:0] == 5'd31)) ? 64'd0 :
          words[(raddr_in[5]*`KP_TREE_NODES+raddr_in[4:0])*64+:64];
    end
  end

  assign rdata_out = rdata_reg;

endmodule
