// Bound checker for the arbiter and write data path of the DMA master
`include "kp_defs.vh"

module kp_dma_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       s_reg_valid,
    input logic       s_reg_ready,
    input logic [1:0] take_request,
    input logic [1:0] take_grant,
    input logic       take_allowed,
    input logic       last_grant_reg,
    input logic       aw_valid_reg,
    input logic [4:0] inflight_total,
    input logic       read_pending_reg,
    input logic [2:0] wout_count,
    input logic       aw_fire,
    input logic       worder_ready
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Register port
  a_ready_with_valid :
  assert property (s_reg_ready |-> s_reg_valid);

  // Arbiter: one grant, only into a free address register, turns alternate
  a_one_grant :
  assert property (!(take_grant[0] && take_grant[1]));
  a_grant_when_free :
  assert property (|take_grant |-> !aw_valid_reg && inflight_total < 5'(`KP_MAX_OUTSTANDING));
  a_grant_requested :
  assert property ((take_grant & ~take_request) == 2'b00);
  a_round_robin :
  assert property (take_allowed && &take_request |-> take_grant[!last_grant_reg]);
  a_inflight_bound :
  assert property (inflight_total <= 5'(`KP_MAX_OUTSTANDING));

  // Write data queues never overflow
  a_wout_room :
  assert property (read_pending_reg |-> wout_count < 3'd4);
  a_worder_room :
  assert property (aw_fire |-> worder_ready);

endmodule

bind kp_dma kp_dma_checker u_dma_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_reg_valid     (s_reg_valid),
    .s_reg_ready     (s_reg_ready),
    .take_request    (take_request),
    .take_grant      (take_grant),
    .take_allowed    (take_allowed),
    .last_grant_reg  (last_grant_reg),
    .aw_valid_reg    (aw_valid_reg),
    .inflight_total  (inflight_total),
    .read_pending_reg(read_pending_reg),
    .wout_count      (wout_count),
    .aw_fire         (aw_fire),
    .worder_ready    (worder_ready_unused)
);
