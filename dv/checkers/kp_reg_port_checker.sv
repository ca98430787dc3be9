// Bound checker for a unit register port that answers the cycle after a request
module kp_reg_port_checker #(
    parameter ADDR_W = 20
) (
    input logic              clk,
    input logic              rst_n,
    input logic              valid,
    input logic              write,
    input logic [ADDR_W-1:0] addr,
    input logic [      31:0] wdata,
    input logic              ready,
    input logic              error
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  a_ready_with_valid :
  assert property (ready |-> valid);
  a_error_with_ready :
  assert property (error |-> ready);
  a_request_held :
  assert property (valid && !ready |=> valid && $stable({write, addr, wdata}));
  a_answer_next :
  assert property (valid && !ready |=> ready);
  a_answer_once :
  assert property (ready |=> !ready);

endmodule

bind kp_rate kp_reg_port_checker #(
    .ADDR_W($bits(s_reg_addr))
) u_kp_reg_port_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(s_reg_valid),
    .write(s_reg_write),
    .addr (s_reg_addr),
    .wdata(s_reg_wdata),
    .ready(s_reg_ready),
    .error(s_reg_error)
);

bind kp_coinc kp_reg_port_checker #(
    .ADDR_W($bits(s_reg_addr))
) u_kp_reg_port_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(s_reg_valid),
    .write(s_reg_write),
    .addr (s_reg_addr),
    .wdata(s_reg_wdata),
    .ready(s_reg_ready),
    .error(s_reg_error)
);
