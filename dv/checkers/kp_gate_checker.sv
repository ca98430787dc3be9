// Bound checker for kp_gate
`include "kp_defs.vh"
module kp_gate_checker #(
    parameter NUM_FEAT      = 8,
    parameter CLOSE_LAG     = 5,
    parameter FIT_CLOSE_LAG = `KP_FIT_CLOSE_LAG
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  trig_valid,
    input logic                  slot_free,
    input logic [           1:0] slot_busy,
    input logic [           1:0] slot_trigger,
    input logic                  trig_fit_on,
    input logic [           1:0] slot_gate_end,
    input logic [           1:0] slot_close,
    input logic [           1:0] slot_release,
    input logic [2*NUM_FEAT-1:0] slot_final,
    input logic                  event_open,
    input logic                  event_last,
    input logic                  event_slot,
    input logic                  sub_valid,
    input logic [           1:0] slot_recovered,
    input logic [           1:0] pu_in
);

  // Slots that have closed since their trigger, and whose event has the fit on
  logic [1:0] closed;
  logic [1:0] fit_on;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closed <= '0;
      fit_on <= '0;
    end else begin
      closed <= (closed | slot_close) & ~slot_trigger;
      for (int slot = 0; slot < 2; slot++) begin
        if (slot_trigger[slot]) fit_on[slot] <= trig_fit_on;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Allocation
  a_free_flag :
  assert property (slot_free == !(&slot_busy));
  a_trigger_needs_free_slot :
  assert property (trig_valid |-> slot_free);
  a_trigger_takes_one_slot :
  assert property (trig_valid |-> $onehot(slot_trigger));
  a_trigger_only_when_valid :
  assert property (!trig_valid |-> slot_trigger == '0);
  a_trigger_takes_free_slot :
  assert property ((slot_trigger & slot_busy) == '0);

  // One open gate per channel. The previous event's last sample must have left
  // stage 0 when the next trigger arrives.
  a_one_open_gate :
  assert property (trig_valid |-> !event_open || event_last);

  // Close and release
  a_one_close :
  assert property ($onehot0(slot_close));
  a_one_gate_end :
  assert property ($onehot0(slot_gate_end));
  a_close_of_busy_slot :
  assert property ((slot_close & ~slot_busy) == '0);
  a_gate_end_of_busy_slot :
  assert property ((slot_gate_end & ~slot_busy) == '0);
  a_close_once :
  assert property ((slot_close & closed) == '0);
  a_release_of_busy_slot :
  assert property ((slot_release & ~slot_busy) == '0);
  a_release_after_close :
  assert property ((slot_release & ~closed) == '0);

  // Pile-up recovery: the substitute runs from the cut to the event's last
  // sample without a break, and a recovered event never reports PU_IN
  a_sub_in_event :
  assert property (sub_valid |-> event_open);
  a_sub_to_the_end :
  assert property (sub_valid && !event_last |=> sub_valid);
  a_recovered_busy :
  assert property ((slot_recovered & ~slot_busy) == '0);

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    a_recovered_by_sub :
    assert property (!slot_recovered[slot] && !slot_trigger[slot] && !slot_release[slot] |=>
                     slot_recovered[slot] == $past(
        sub_valid && event_open && event_slot == slot
    ));
    a_recovered_held :
    assert property (slot_recovered[slot] && !slot_release[slot] |=> slot_recovered[slot]);
    a_recovered_no_pu_in :
    assert property (slot_recovered[slot] |-> !pu_in[slot]);

    a_trigger_makes_busy :
    assert property (slot_trigger[slot] |=> slot_busy[slot]);
    a_busy_until_release :
    assert property (slot_busy[slot] && !slot_release[slot] |=> slot_busy[slot]);
    a_release_frees :
    assert property (slot_release[slot] |=> !slot_busy[slot]);
    a_busy_only_by_trigger :
    assert property (!slot_busy[slot] && !slot_trigger[slot] |=> !slot_busy[slot]);
    // The fit's close offset can put the close up to FIT_CLOSE_LAG samples
    // after the last window's end
    a_close_after_gate_end :
    assert property (slot_gate_end[slot] && !fit_on[slot] |-> ##CLOSE_LAG slot_close[slot]);
    a_close_after_fit_gate_end :
    assert property (slot_gate_end[slot] && fit_on[slot] |->
                     ##[CLOSE_LAG:CLOSE_LAG+FIT_CLOSE_LAG] slot_close[slot]);
    a_final_at_close :
    assert property (slot_close[slot] |-> &slot_final[slot*NUM_FEAT+:NUM_FEAT]);

    for (genvar feature = 0; feature < NUM_FEAT; feature++) begin : g_feature
      a_final_holds :
      assert property (slot_busy[slot] && slot_final[slot*NUM_FEAT+feature] && !slot_release[slot]
                       |=> slot_final[slot*NUM_FEAT+feature]);
    end
  end

endmodule

bind kp_gate kp_gate_checker u_kp_gate_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .trig_valid    (trig_valid),
    .slot_free     (slot_free),
    .slot_busy     (slot_busy),
    .slot_trigger  (slot_trigger),
    .trig_fit_on   (cfg_fit_on),
    .slot_gate_end (slot_gate_end),
    .slot_close    (slot_close),
    .slot_release  (slot_release),
    .slot_final    (slot_final),
    .event_open    (event_open_reg),
    .event_last    (s0_last),
    .event_slot    (event_slot_reg),
    .sub_valid     (sub_valid),
    .slot_recovered(slot_recovered),
    .pu_in         ({pu_reason[REASON_W+`KP_REASON_PU_IN], pu_reason[`KP_REASON_PU_IN]})
);
