// Bound checker for a unit register port that answers the cycle after a request
module kp_reg_port_checker (
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic ready,
    input logic error
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  a_ready_with_valid :
  assert property (ready |-> valid);
  a_error_with_ready :
  assert property (error |-> ready);
  a_answer_next :
  assert property (valid && !ready |=> ready);
  a_answer_once :
  assert property (ready |=> !ready);

endmodule

bind kp_rate kp_reg_port_checker u_kp_reg_port_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(s_reg_valid),
    .ready(s_reg_ready),
    .error(s_reg_error)
);

bind kp_coinc kp_reg_port_checker u_kp_reg_port_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(s_reg_valid),
    .ready(s_reg_ready),
    .error(s_reg_error)
);
