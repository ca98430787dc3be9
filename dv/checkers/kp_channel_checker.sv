// Bound checker for kp_channel
`include "kp_defs.vh"
module kp_channel_checker #(
    parameter CFG_W      = 512,
    parameter NUM_FEAT   = `KP_NUM_FEAT,
    parameter ENABLE_FIT = 1
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      cfg_take,
    input logic                      cfg_pending,
    input logic [         CFG_W-1:0] cfg_reg,
    input logic                      event_busy,
    input logic                      tail_hold,
    input logic                      live,
    input logic                      slot_free,
    input logic                      trig_valid,
    input logic                      lane_valid,
    input logic                      gap_seen,
    input logic [              13:0] stuck,
    input logic                      ovr_fault,
    input logic [              13:0] stuck_clear,
    input logic                      ovr_clear,
    input logic [               1:0] slot_busy,
    input logic [               1:0] slot_close,
    input logic [    2*NUM_FEAT-1:0] slot_final,
    input logic [               1:0] slot_release,
    input logic [               1:0] gate_close,
    input logic [2*`KP_REASON_W-1:0] slot_reasons
);

  logic history_valid;

  always_ff @(posedge clk) begin
    history_valid <= rst_n;
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The active set changes only when it is taken, and never inside an event
  a_set_only_on_take :
  assert property (history_valid && !$past(cfg_take) |-> $stable(cfg_reg));
  a_take_needs_pending :
  assert property (cfg_take |-> cfg_pending);

  // Every trigger finds a free slot in the integrators
  a_trigger_has_slot :
  assert property (trig_valid |-> slot_free);
  a_live_has_slot :
  assert property (history_valid && live |-> $past(slot_free));
  a_live_not_in_event :
  assert property (!(live && event_busy));

  // The restorer's tail hold starts right after an event and stays outside it
  a_hold_not_in_event :
  assert property (!(tail_hold && event_busy));
  a_hold_starts_after_event :
  assert property (history_valid && tail_hold && !$past(tail_hold) |-> $past(event_busy));

  // Every feature, the fit's included, is final at close. A free slot shows
  // no final bit, but for the fit's constant ones in a build without it.
  localparam NUM_GATE_FEAT = `KP_NUM_GATE_FEAT;
  localparam NUM_FIT_FEAT = NUM_FEAT - NUM_GATE_FEAT;

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    a_final_at_close :
    assert property (slot_close[slot] |-> &slot_final[slot*NUM_FEAT+:NUM_FEAT]);
    a_free_slot_not_final :
    assert property (!slot_busy[slot] |-> slot_final[slot*NUM_FEAT+:NUM_GATE_FEAT] == '0);
    if (ENABLE_FIT != 0) begin : g_fit
      a_free_slot_no_fit_final :
      assert property (!slot_busy[slot] |-> slot_final[slot*NUM_FEAT+NUM_GATE_FEAT+:NUM_FIT_FEAT] == '0);
    end else begin : g_no_fit
      a_fit_final_without_fit :
      assert property (&slot_final[slot*NUM_FEAT+NUM_GATE_FEAT+:NUM_FIT_FEAT]);
    end
  end

  // The close-time reasons are all in when the integrators close the slot,
  // so the later close of a scaled event reads the same ones
  logic [1:0] gate_closed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gate_closed <= '0;
    end else begin
      gate_closed <= (gate_closed | gate_close) & ~slot_release;
    end
  end

  for (genvar slot = 0; slot < 2; slot++) begin : g_reason
    a_reasons_settled :
    assert property ((gate_closed[slot] || gate_close[slot]) && !slot_release[slot] |=> $stable(
        slot_reasons[slot*`KP_REASON_W+:`KP_REASON_W]
    ));
  end

  // A gap is seen in the lane status
  a_gap_seen :
  assert property (!lane_valid |=> gap_seen);

  // STUCK and OVR_FAULT stay set until cleared
  a_stuck_sticky :
  assert property (history_valid |-> ($past(stuck & ~stuck_clear) & ~stuck) == '0);
  a_ovr_fault_sticky :
  assert property (history_valid && $past(ovr_fault && !ovr_clear) |-> ovr_fault);

endmodule

bind kp_channel kp_channel_checker #(
    .CFG_W     ($bits(cfg_reg)),
    .NUM_FEAT  (`KP_NUM_FEAT),
    .ENABLE_FIT(ENABLE_FIT)
) u_kp_channel_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_take(cfg_take),
    .cfg_pending(cfg_pending),
    .cfg_reg(cfg_reg),
    .event_busy(event_busy),
    .tail_hold(tail_hold),
    .live(live),
    .slot_free(slot_free),
    .trig_valid(trig_valid),
    .lane_valid(s_adc_valid),
    .gap_seen(gap_seen_reg),
    .stuck(stuck_reg),
    .ovr_fault(ovr_fault_reg),
    .stuck_clear(status_clear[13:0]),
    .ovr_clear(status_clear[16]),
    .slot_busy(slot_busy),
    .slot_close(slot_close),
    .slot_final(slot_final),
    .slot_release(slot_release),
    .gate_close(gate_close),
    .slot_reasons({
      slot_meta[`KP_META_W+`KP_META_REASON_LSB+:`KP_REASON_W],
      slot_meta[`KP_META_REASON_LSB+:`KP_REASON_W]
    })
);
