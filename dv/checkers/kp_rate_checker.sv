// Bound checker for kp_rate: time sums, latches and alarm
module kp_rate_checker #(
    parameter NUM_CH = 16,
    parameter TIME_W = 48
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     pps_pulse,
    input logic                     latch,
    input logic [             31:0] latches,
    input logic [       TIME_W-1:0] elapsed_running,
    input logic [       TIME_W-1:0] elapsed_latched,
    input logic [NUM_CH*TIME_W-1:0] live_running,
    input logic [NUM_CH*TIME_W-1:0] live_latched,
    input logic [NUM_CH*TIME_W-1:0] dead_running,
    input logic [NUM_CH*TIME_W-1:0] dead_latched,
    input logic                     neutron,
    input logic                     alarm_fire,
    input logic                     irq_alarm
);

  logic history_valid;

  always_ff @(posedge clk) history_valid <= rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Live plus dead equals elapsed, running and latched, on every channel
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_channel
    a_running_sum :
    assert property (live_running[ch*TIME_W+:TIME_W] + dead_running[ch*TIME_W+:TIME_W] ==
                     elapsed_running);
    a_latched_sum :
    assert property (live_latched[ch*TIME_W+:TIME_W] + dead_latched[ch*TIME_W+:TIME_W] ==
                     elapsed_latched);
  end

  // One latch per PPS pulse, the cycle after it
  a_latch_after_pps :
  assert property (history_valid |-> latch == $past(pps_pulse));
  a_latch_counted :
  assert property (history_valid && $past(latch) |-> latches == $past(latches) + 32'd1);
  a_latched_stable :
  assert property (history_valid && !$past(latch) |-> $stable(elapsed_latched) &&
                   $stable(live_latched) && $stable(dead_latched) && $stable(latches));
  a_elapsed_steps :
  assert property (history_valid && !$past(latch) && $past(history_valid) |->
                   elapsed_running == $past(elapsed_running) + TIME_W'(1));

  // The alarm fires on a neutron record and raises one interrupt pulse
  a_fire_on_neutron :
  assert property (alarm_fire |-> neutron);
  a_irq_follows_fire :
  assert property (history_valid |-> irq_alarm == $past(alarm_fire));

endmodule

bind kp_rate kp_rate_checker #(
    .NUM_CH($bits(ch_live)),
    .TIME_W(TIME_W)
) u_kp_rate_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .pps_pulse      (pps_pulse),
    .latch          (latch_reg),
    .latches        (latches_reg),
    .elapsed_running(elapsed_running),
    .elapsed_latched(elapsed_latched),
    .live_running   (live_running),
    .live_latched   (live_latched),
    .dead_running   (dead_running),
    .dead_latched   (dead_latched),
    .neutron        (neutron_reg),
    .alarm_fire     (alarm_fire),
    .irq_alarm      (irq_alarm)
);
