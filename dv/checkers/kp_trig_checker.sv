// Bound checker for kp_trig
`include "kp_defs.vh"
module kp_trig_checker #(
    parameter TIMEOUT_W = 10,
    parameter SPAN_W    = 11,
    parameter FINE_W    = 6
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [         15:0] cfg_timing,
    input logic                 cfg_pending,
    input logic                 cfg_take,
    input logic                 slot_free,
    input logic                 idle,
    input logic                 arm,
    input logic                 rearmed,
    input logic                 step_on,
    input logic                 trigger,
    input logic                 pend_reg,
    input logic [TIMEOUT_W-1:0] pend_left_reg,
    input logic [   SPAN_W-1:0] event_left_reg,
    input logic [   SPAN_W-1:0] span_reg,
    input logic [   FINE_W-1:0] stage_valid_reg,
    input logic                 busy_reg,
    input logic                 live_reg,
    input logic                 trig_valid
);

  logic history_valid;
  logic [SPAN_W-1:0] loaded_span;

  // span_reg follows the active bank's fit window, also inside an event, so
  // the count is held against what the trigger loaded
  always_ff @(posedge clk) begin
    history_valid <= rst_n;
    if (!rst_n) begin
      loaded_span <= '0;
    end else if (trigger) begin
      loaded_span <= span_reg;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Commits
  a_take_needs_pending :
  assert property (cfg_take |-> cfg_pending);
  a_take_only_idle :
  assert property (cfg_take |-> idle && !arm);
  a_take_not_in_flight :
  assert property (cfg_take |-> !trigger && stage_valid_reg == '0);
  a_settings_hold_in_event :
  assert property (history_valid && !idle |=> $stable(cfg_timing));

  // Arm
  a_no_arm_inside_event :
  assert property (arm |-> idle);
  a_arm_needs_free_slot :
  assert property (arm |-> slot_free && stage_valid_reg == '0 && !trigger);
  a_arm_before_rearm_is_step :
  assert property (arm && !rearmed |-> step_on);
  a_trigger_only_when_armed :
  assert property (trigger |-> pend_reg);

  // Live and busy are exclusive, and live needs a slot
  a_live_needs_slot :
  assert property (history_valid && live_reg |-> $past(slot_free));
  a_live_not_busy :
  assert property (!(live_reg && busy_reg));
  a_arm_makes_busy :
  assert property (arm |=> busy_reg && !live_reg);

  // Arm window and event length count down
  a_pending_counts_down :
  assert property (pend_reg && !trigger && pend_left_reg != '0 |=> pend_reg &&
                   pend_left_reg == $past(pend_left_reg) - 1'b1);
  a_event_within_span :
  assert property (event_left_reg <= loaded_span);

  // One trigger in the bisection at a time per arm, and each one leaves
  a_trigger_leaves :
  assert property (trigger |-> ##6 trig_valid);

endmodule

bind kp_trig kp_trig_checker u_kp_trig_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_timing     (cfg[`KP_CFG_ARM_TMO_LSB+:16]),
    .cfg_pending    (cfg_pending),
    .cfg_take       (cfg_take),
    .slot_free      (slot_free),
    .idle           (idle),
    .arm            (arm),
    .rearmed        (rearmed),
    .step_on        (step_on),
    .trigger        (trigger),
    .pend_reg       (pend_reg),
    .pend_left_reg  (pend_left_reg),
    .event_left_reg (event_left_reg),
    .span_reg       (span_reg),
    .stage_valid_reg(stage_valid_reg),
    .busy_reg       (busy_reg),
    .live_reg       (live_reg),
    .trig_valid     (trig_valid)
);
