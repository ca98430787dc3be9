// Miter of the LED unit against a mutated copy from one power-up state
`include "kp_defs.vh"

module kp_led_miter #(
    parameter NUM_CH = `KP_NUM_CH
) (
    input wire clk,

    // Free inputs, shared by both copies
    input wire                       rst_n,
    input wire [     `KP_TIME_W-1:0] time_now,
    input wire                       run,
    input wire                       slot_held,
    input wire [       2*NUM_CH-1:0] slot_trigger,
    input wire [         NUM_CH-1:0] ch_inside,
    input wire                       adm_valid,
    input wire [ $clog2(NUM_CH)-1:0] adm_channel,
    input wire                       adm_led,
    input wire [`KP_LED_REASONS-1:0] adm_reasons,
    input wire                       adm_recovered,
    input wire [               31:0] adm_total,
    input wire                       s_reg_valid,
    input wire                       s_reg_write,
    input wire [ `KP_REG_ADDR_W-1:0] s_reg_addr,
    input wire [               31:0] s_reg_wdata
);

  `include "miter_reset.svh"

  // Outputs of each copy
  wire                         gold_led_fire;
  wire [           NUM_CH-1:0] gold_led_window;
  wire [           NUM_CH-1:0] gold_led_dead;
  wire [NUM_CH*`KP_GAIN_W-1:0] gold_gain;
  wire                         gold_scale;
  wire                         gold_irq_led;
  wire                         gold_s_reg_ready;
  wire [                 31:0] gold_s_reg_rdata;
  wire                         gold_s_reg_error;

  wire                         gate_led_fire;
  wire [           NUM_CH-1:0] gate_led_window;
  wire [           NUM_CH-1:0] gate_led_dead;
  wire [NUM_CH*`KP_GAIN_W-1:0] gate_gain;
  wire                         gate_scale;
  wire                         gate_irq_led;
  wire                         gate_s_reg_ready;
  wire [                 31:0] gate_s_reg_rdata;
  wire                         gate_s_reg_error;

  // Design and mutated copy, inputs connected by name
  kp_led #(
      .NUM_CH(NUM_CH)
  ) gold (
      .led_fire(gold_led_fire),
      .led_window(gold_led_window),
      .led_dead(gold_led_dead),
      .gain(gold_gain),
      .scale(gold_scale),
      .irq_led(gold_irq_led),
      .s_reg_ready(gold_s_reg_ready),
      .s_reg_rdata(gold_s_reg_rdata),
      .s_reg_error(gold_s_reg_error),
      .*
  );

  kp_led_gate #(
      .NUM_CH(NUM_CH)
  ) gate (
      .led_fire(gate_led_fire),
      .led_window(gate_led_window),
      .led_dead(gate_led_dead),
      .gain(gate_gain),
      .scale(gate_scale),
      .irq_led(gate_irq_led),
      .s_reg_ready(gate_s_reg_ready),
      .s_reg_rdata(gate_s_reg_rdata),
      .s_reg_error(gate_s_reg_error),
      .*
  );

  // Outputs agree in every cycle after the first
  always @(*) begin
    if (started) begin
      assert (gold_led_fire == gate_led_fire);
      assert (gold_led_window == gate_led_window);
      assert (gold_led_dead == gate_led_dead);
      assert (gold_gain == gate_gain);
      assert (gold_scale == gate_scale);
      assert (gold_irq_led == gate_irq_led);
      assert (gold_s_reg_ready == gate_s_reg_ready);
      assert (gold_s_reg_rdata == gate_s_reg_rdata);
      assert (gold_s_reg_error == gate_s_reg_error);
    end
  end

  // Both copies power up in one state, and every register but the changed
  // one agrees from then on. The list is written for each row from the
  // registers of the unit.
  `include "miter_state.svh"

endmodule
