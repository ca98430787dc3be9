// Lowest set bit of a request vector, as a one-hot grant and an index, with
// the prefix OR of the requests below each bit
module kp_rob_lowest #(
    parameter WIDTH   = 32,
    parameter INDEX_W = $clog2(WIDTH)
) (
    input  wire [  WIDTH-1:0] request,
    output wire [  WIDTH-1:0] grant,
    output wire [  WIDTH-1:0] below,
    output reg  [INDEX_W-1:0] index,
    output wire               any
);

  genvar bit_index;
  integer position;
  integer index_bit;

  generate
    if (INDEX_W != $clog2(WIDTH)) begin : g_bad_index_w
      // INDEX_W is derived and must not be overridden
      kp_rob_lowest_index_width_mismatch u_error ();
    end
  endgenerate

  // Each bit wins when no lower bit requests. The per-bit reductions keep
  // the carry chain of request & -request out of the path.
  assign below[0] = 1'b0;
  generate
    for (bit_index = 1; bit_index < WIDTH; bit_index = bit_index + 1) begin : g_below
      assign below[bit_index] = |request[bit_index-1:0];
    end
  endgenerate

  assign grant = request & ~below;

  always @(*) begin
    index = {INDEX_W{1'b0}};
    for (index_bit = 0; index_bit < INDEX_W; index_bit = index_bit + 1) begin
      for (position = 0; position < WIDTH; position = position + 1) begin
        if (((position >> index_bit) & 1) == 1) begin
          index[index_bit] = index[index_bit] | grant[position];
        end
      end
    end
  end

  assign any = |request;

endmodule
