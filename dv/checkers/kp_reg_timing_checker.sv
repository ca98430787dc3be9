// Bound checker for the two-cycle register access that the layout constraints assume
//
// The unit constraints time the paths from a register request (address, write
// and data) to the answer (ready, read data and error) over two cycles. That
// holds only while the request stays put until the answer and no unit answers
// in the first cycle of a request, which these properties check on every unit
// with a register port. kp_reg_port_checker adds the one-cycle answer of the
// units that give it.
module kp_reg_timing_checker #(
    parameter ADDR_W = 20
) (
    input logic              clk,
    input logic              rst_n,
    input logic              valid,
    input logic              write,
    input logic [ADDR_W-1:0] addr,
    input logic [      31:0] wdata,
    input logic              ready
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  a_no_answer_first :
  assert property (valid && (!$past(valid) || $past(ready)) |-> !ready);
  a_request_held :
  assert property (valid && !ready |=> valid && $stable({write, addr, wdata}));

endmodule

bind kp_tree kp_reg_timing_checker #(
    .ADDR_W($bits(s_reg_addr))
) u_kp_reg_timing_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(s_reg_valid),
    .write(s_reg_write),
    .addr (s_reg_addr),
    .wdata(s_reg_wdata),
    .ready(s_reg_ready)
);

bind kp_dma kp_reg_timing_checker #(
    .ADDR_W($bits(s_reg_addr))
) u_kp_reg_timing_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(s_reg_valid),
    .write(s_reg_write),
    .addr (s_reg_addr),
    .wdata(s_reg_wdata),
    .ready(s_reg_ready)
);

bind kp_rate kp_reg_timing_checker #(
    .ADDR_W($bits(s_reg_addr))
) u_kp_reg_timing_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(s_reg_valid),
    .write(s_reg_write),
    .addr (s_reg_addr),
    .wdata(s_reg_wdata),
    .ready(s_reg_ready)
);

bind kp_hist kp_reg_timing_checker #(
    .ADDR_W($bits(s_reg_addr))
) u_kp_reg_timing_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(s_reg_valid),
    .write(s_reg_write),
    .addr (s_reg_addr),
    .wdata(s_reg_wdata),
    .ready(s_reg_ready)
);

bind kp_wave kp_reg_timing_checker #(
    .ADDR_W($bits(s_reg_addr))
) u_kp_reg_timing_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(s_reg_valid),
    .write(s_reg_write),
    .addr (s_reg_addr),
    .wdata(s_reg_wdata),
    .ready(s_reg_ready)
);

bind kp_coinc kp_reg_timing_checker #(
    .ADDR_W($bits(s_reg_addr))
) u_kp_reg_timing_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(s_reg_valid),
    .write(s_reg_write),
    .addr (s_reg_addr),
    .wdata(s_reg_wdata),
    .ready(s_reg_ready)
);

bind kp_led kp_reg_timing_checker #(
    .ADDR_W($bits(s_reg_addr))
) u_kp_reg_timing_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(s_reg_valid),
    .write(s_reg_write),
    .addr (s_reg_addr),
    .wdata(s_reg_wdata),
    .ready(s_reg_ready)
);
