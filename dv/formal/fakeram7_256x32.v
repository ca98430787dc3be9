// Proof model of fakeram7_256x32 that keeps no word
//
// Every read returns a free word, which covers every content the real macro
// could hold, so a proof that holds on this model holds for any weights and
// any host data. free_word is left undriven, and the proof tools take an
// undriven wire as a free value in every cycle. A miter of two copies assumes
// that their macros return the same word.
module fakeram7_256x32 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [31:0] wd_in,
    output wire [31:0] rd_out
);

  wire [31:0] free_word;
  reg  [31:0] rd_reg;

  always @(posedge clk) begin
    if (ce_in) begin
      rd_reg <= free_word;
    end
  end

  assign rd_out = rd_reg;

endmodule
