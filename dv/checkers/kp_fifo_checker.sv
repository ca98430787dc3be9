// Bound checker for kp_fifo
module kp_fifo_checker #(
    parameter WIDTH   = 8,
    parameter DEPTH   = 4,
    parameter COUNT_W = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               s_valid,
    input logic               s_ready,
    input logic               m_valid,
    input logic               m_ready,
    input logic [  WIDTH-1:0] m_data,
    input logic [COUNT_W-1:0] count,
    input logic               full,
    input logic               empty
);

  logic push;
  logic pop;
  logic history_valid;
  logic [COUNT_W-1:0] count_expected;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  always_ff @(posedge clk) begin
    history_valid  <= rst_n;
    count_expected <= count + COUNT_W'(push) - COUNT_W'(pop);
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Flow control
  a_no_push_when_full :
  assert property (full |-> !s_ready);
  a_no_pop_when_empty :
  assert property (empty |-> !m_valid);
  a_ready_when_not_full :
  assert property (history_valid && !full |-> s_ready);
  a_valid_when_not_empty :
  assert property (!empty |-> m_valid);

  // Occupancy
  a_count_bound :
  assert property (count <= COUNT_W'(DEPTH));
  a_full_flag :
  assert property (full == (count == COUNT_W'(DEPTH)));
  a_empty_flag :
  assert property (empty == (count == '0));
  a_count_step :
  assert property (history_valid |-> count == count_expected);

  // Head word holds until it is taken
  a_head_stable :
  assert property (m_valid && !m_ready |=> m_valid && $stable(m_data));

endmodule

bind kp_fifo kp_fifo_checker #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_kp_fifo_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count),
    .full   (full),
    .empty  (empty)
);
