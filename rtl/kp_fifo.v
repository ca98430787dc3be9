// Synchronous FIFO in flops
//
// Entries live in a flop array of DEPTH words (a power of two, at least 2, and
// at most 4,096 bits in all); larger queues belong in a RAM-backed design. The
// head word is driven straight from the array, and full, empty and s_ready come
// from registers. s_ready is low during reset and in the first cycle after it.
module kp_fifo #(
    parameter WIDTH   = 8,
    parameter DEPTH   = 4,
    parameter COUNT_W = $clog2(DEPTH) + 1
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               s_valid,
    output wire               s_ready,
    input  wire [  WIDTH-1:0] s_data,
    output wire               m_valid,
    input  wire               m_ready,
    output wire [  WIDTH-1:0] m_data,
    output wire [COUNT_W-1:0] count,
    output wire               full,
    output wire               empty
);

  localparam FLOP_MAX_BITS = 4096;
  localparam INDEX_W = $clog2(DEPTH);
  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [INDEX_W-1:0] INDEX_ONE = 1;

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [INDEX_W-1:0] write_index_reg;
  reg [INDEX_W-1:0] read_index_reg;
  reg [COUNT_W-1:0] count_reg;
  reg full_reg;
  reg empty_reg;
  reg ready_reg;
  reg [COUNT_W-1:0] count_next;
  wire push;
  wire pop;

  generate
    if (COUNT_W != INDEX_W + 1) begin : g_bad_count_w
      // COUNT_W is derived and must not be overridden
      kp_fifo_count_width_mismatch u_error ();
    end
    if ((DEPTH < 2) || (DEPTH != (1 << INDEX_W))) begin : g_bad_depth
      kp_fifo_depth_not_power_of_two u_error ();
    end
    if (DEPTH * WIDTH > FLOP_MAX_BITS) begin : g_too_large
      kp_fifo_too_large_for_flops u_error ();
    end
  endgenerate

  assign push = s_valid && ready_reg;
  assign pop  = m_ready && !empty_reg;

  // Occupancy
  always @(*) begin
    count_next = count_reg;
    if (push && !pop) begin
      count_next = count_reg + COUNT_ONE;
    end else if (pop && !push) begin
      count_next = count_reg - COUNT_ONE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_index_reg <= {INDEX_W{1'b0}};
      read_index_reg <= {INDEX_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
      full_reg <= 1'b0;
      empty_reg <= 1'b1;
      ready_reg <= 1'b0;
    end else begin
      if (push) begin
        write_index_reg <= write_index_reg + INDEX_ONE;
      end
      if (pop) begin
        read_index_reg <= read_index_reg + INDEX_ONE;
      end
      count_reg <= count_next;
      full_reg  <= (count_next == COUNT_FULL);
      empty_reg <= (count_next == {COUNT_W{1'b0}});
      ready_reg <= (count_next != COUNT_FULL);
    end
  end

  // Storage
  always @(posedge clk) begin
    if (push) begin
      mem_reg[write_index_reg] <= s_data;
    end
  end

  assign s_ready = ready_reg;
  assign m_valid = !empty_reg;
  assign m_data = mem_reg[read_index_reg];
  assign count = count_reg;
  assign full = full_reg;
  assign empty = empty_reg;

endmodule
