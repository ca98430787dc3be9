// Start of a reset miter, included in its module
reg started = 1'b0;

always @(posedge clk) started <= 1'b1;

// Reset in the first cycle. Later resets are left free.
always @(*) begin
  if (!started) assume (!rst_n);
end
