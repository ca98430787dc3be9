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
    input logic                  ovr_reg,
    input logic [          15:0] stuck_window,
    input logic [          16:0] window_base,
    input logic                  verdict_reg,
    input logic                  level_ovr_reg,
    input logic [          13:0] fault_stuck,
    input logic                  fault_ovr_run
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

  // Lane faults: a full window waits for a quiet sample with its count held,
  // no verdict on the top bit, runs of over-range
  a_window_in_range :
  assert property (stuck_window != '0 |-> window_base <= {1'b0, stuck_window});
  a_stuck_after_window :
  assert property (fault_stuck != '0 |-> $past(verdict_reg));
  a_top_bit_not_judged :
  assert property (!fault_stuck[13]);
  a_run_after_over_range :
  assert property (fault_ovr_run |-> $past(level_ovr_reg));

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
    .ovr_reg       (ovr_reg),
    .stuck_window  (stuck_window),
    .window_base   (window_base),
    .verdict_reg   (verdict_reg),
    .level_ovr_reg (level_ovr_reg),
    .fault_stuck   (fault_stuck),
    .fault_ovr_run (fault_ovr_run)
);
