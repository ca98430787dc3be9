// Proof model of fakeram7_2048x39 that keeps one word
//
// Only the word at the bin the histogram proof chose is stored. A read of any
// other address returns a free value, which covers every content the real
// macro could hold there. The word starts unknown, as the macro does.
module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output wire [38:0] rd_out
);

  wire [10:0] kept_addr = kp_hist_proof.chosen_bin;
  wire [38:0] free_word = kp_hist_proof.free_word;
  reg  [38:0] word_reg;
  reg  [38:0] rd_reg;

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in && (addr_in == kept_addr)) begin
        word_reg <= wd_in;
      end
      rd_reg <= (addr_in == kept_addr) ? word_reg : free_word;
    end
  end

  assign rd_out = rd_reg;

endmodule
