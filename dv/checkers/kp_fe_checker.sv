// Bound checker for kp_fe
module kp_fe_checker #(
    parameter Y_W        = 21,
    parameter BASELINE_W = 20,
    parameter COUNT_W    = 10,
    parameter QUIET_W    = 5
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [          11:0] freeze_timeout,
    input logic                  freeze_on,
    input logic                  add,
    input logic                  busy,
    input logic                  block_done,
    input logic                  restart_reg,
    input logic [   QUIET_W-1:0] quiet_reg,
    input logic [   COUNT_W-1:0] count_base,
    input logic [   COUNT_W-1:0] count_last,
    input logic [BASELINE_W-1:0] baseline_reg,
    input logic [       Y_W-1:0] y_reg,
    input logic                  valid_reg,
    input logic                  gap_reg,
    input logic                  ovr_reg
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Conditioned signal
  a_gap_is_zero :
  assert property (!valid_reg |-> y_reg == '0);
  a_gap_not_valid :
  assert property (!(gap_reg && valid_reg));
  a_overrange_only_valid :
  assert property (ovr_reg |-> valid_reg);

  // Restorer: quiet samples only, whole blocks, no update in between
  a_add_only_quiet :
  assert property (add |-> !busy && quiet_reg == 5'd16);
  a_count_in_block :
  assert property (count_base <= count_last);
  a_baseline_holds :
  assert property (!block_done |=> $stable(baseline_reg));
  a_restart_empties :
  assert property (restart_reg |-> count_base == '0);

  // No level freeze without a timeout
  a_no_freeze_without_timeout :
  assert property (freeze_timeout == '0 |-> !freeze_on);

endmodule

bind kp_fe kp_fe_checker u_kp_fe_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .freeze_timeout(freeze_timeout),
    .freeze_on     (freeze_on),
    .add           (add),
    .busy          (busy),
    .block_done    (block_done),
    .restart_reg   (restart_reg),
    .quiet_reg     (quiet_reg),
    .count_base    (count_base),
    .count_last    (count_last),
    .baseline_reg  (baseline_reg),
    .y_reg         (y_reg),
    .valid_reg     (valid_reg),
    .gap_reg       (gap_reg),
    .ovr_reg       (ovr_reg)
);
