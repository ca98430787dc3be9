// Miter of the recovery engine against a mutated copy from one power-up state
`include "kp_defs.vh"

module kp_recover_miter (
    input wire clk,

    // Free inputs, shared by both copies
    input wire                         rst_n,
    input wire [          `KP_Y_W-1:0] s_y,
    input wire                         s_valid,
    input wire [          `KP_Y_W-1:0] s_line_y,
    input wire                         s_line_valid,
    input wire                         take,
    input wire                         cfg_enable,
    input wire [   `KP_CUT_BACK_W-1:0] cfg_cut_back,
    input wire [   `KP_FIT_LOG2_W-1:0] cfg_fit_log2,
    input wire [`KP_RECOVER_MIN_W-1:0] cfg_min,
    input wire [     `KP_MARGIN_W-1:0] cfg_margin,
    input wire [   `KP_FRACTION_W-1:0] cfg_f0,
    input wire [   `KP_FRACTION_W-1:0] cfg_f1,
    input wire [   `KP_FRACTION_W-1:0] cfg_f2,
    input wire [   `KP_FRACTION_W-1:0] cfg_r3,
    input wire [     `KP_MARGIN_W-1:0] cfg_check_margin,
    input wire [   `KP_FRACTION_W-1:0] cfg_r32,
    input wire                         edge_valid,
    input wire [     `KP_OFFSET_W-1:0] edge_offset,
    input wire [   `KP_PEAK_AGE_W-1:0] edge_peak_age,
    input wire [          `KP_Y_W-2:0] edge_level,
    input wire                         stop
);

  `include "miter_reset.svh"

  // Outputs of each copy
  wire gold_sub_valid;
  wire [`KP_Y_W-1:0] gold_sub_y;

  wire gate_sub_valid;
  wire [`KP_Y_W-1:0] gate_sub_y;

  // Design and mutated copy, inputs connected by name
  kp_recover gold (
      .sub_valid(gold_sub_valid),
      .sub_y(gold_sub_y),
      .*
  );

  kp_recover_gate gate (
      .sub_valid(gate_sub_valid),
      .sub_y(gate_sub_y),
      .*
  );

  // Outputs agree in every cycle after the first
  always @(*) begin
    if (started) begin
      assert (gold_sub_valid == gate_sub_valid);
      assert (gold_sub_y == gate_sub_y);
    end
  end

  // Both copies power up in one state, and every register but the changed
  // one agrees from then on. The list is written for each row from the
  // registers of the unit.
  `include "miter_state.svh"

endmodule
