// Bound checker for kp_coinc: slot windows and results
module kp_coinc_checker #(
    parameter NUM_SLOTS = 32,
    parameter NUM_CH    = 16,
    parameter MULT_W    = 5
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [       NUM_SLOTS-1:0] slot_trigger,
    input logic [       NUM_SLOTS-1:0] slot_led,
    input logic [       NUM_SLOTS-1:0] slot_release,
    input logic [       NUM_SLOTS-1:0] new_slot,
    input logic [       NUM_SLOTS-1:0] open,
    input logic [       NUM_SLOTS-1:0] closing,
    input logic [       NUM_SLOTS-1:0] valid,
    input logic [NUM_SLOTS*MULT_W-1:0] mult,
    input logic [                 7:0] window
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // LED marks a trigger and is never seen alone
  a_led_with_trigger :
  assert property ((slot_led & ~slot_trigger) == '0);

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    // A window opens only at a trigger and closes once
    a_open_from_trigger :
    assert property (!open[slot] && !new_slot[slot] |=> !open[slot] || slot_release[slot]);
    a_new_slot_follows_trigger :
    assert property (new_slot[slot] |-> $past(slot_trigger[slot]));
    a_no_trigger_while_open :
    assert property (open[slot] |-> !new_slot[slot]);
    a_result_after_close :
    assert property (closing[slot] && !slot_release[slot] |=> valid[slot] && !open[slot]);
    a_valid_holds :
    assert property (valid[slot] && !slot_release[slot] && !new_slot[slot] |=> valid[slot]);
    a_no_result_while_open :
    assert property (open[slot] |-> !valid[slot]);
    a_mult_bound :
    assert property (mult[slot*MULT_W+:MULT_W] <= MULT_W'(NUM_CH));
    // With W = 0 the window closes in its first cycle
    a_window_bound :
    assert property (new_slot[slot] && window == 8'd0 |-> closing[slot]);
  end

endmodule

bind kp_coinc kp_coinc_checker #(
    .NUM_SLOTS($bits(slot_trigger)),
    .NUM_CH   ($bits(ch_paddle)),
    .MULT_W   (MULT_W)
) u_kp_coinc_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .slot_trigger(slot_trigger),
    .slot_led    (slot_led),
    .slot_release(slot_release),
    .new_slot    (new_slot_reg),
    .open        (open_reg),
    .closing     (closing),
    .valid       (valid_reg),
    .mult        (coinc_mult),
    .window      (window_reg)
);
