// Bound checker for kp_gain
`include "kp_defs.vh"
module kp_gain_checker #(
    parameter ENABLE_FIT = 1,
    parameter LAG        = `KP_SCALE_LAG
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         scale,
    input logic [                  1:0] slot_trigger,
    input logic [                  1:0] slot_release,
    input logic [                  1:0] raw_close,
    input logic [   2*`KP_NUM_FEAT-1:0] raw_final,
    input logic [2*`KP_SLOT_FEAT_W-1:0] raw_feat,
    input logic [   2*`KP_NUM_FEAT-1:0] scaled_final,
    input logic [                  1:0] slot_close,
    input logic [   2*`KP_NUM_FEAT-1:0] slot_final,
    input logic [2*`KP_SLOT_FEAT_W-1:0] slot_feat,
    input logic                         issue_valid,
    input logic [     `KP_FEAT_IDX_W:0] issue_tag
);

  localparam NUM_FEAT = `KP_NUM_FEAT;
  localparam FEAT_W = `KP_FEAT_W;
  localparam SLOT_FEAT_W = `KP_SLOT_FEAT_W;
  localparam logic [15:0] SCALED = 16'b0000_0000_0011_1111 | (ENABLE_FIT != 0 ? 16'b0000_0011_0000_0000 : 16'd0);

  // Slots held from their trigger to their release, and closed since
  logic [1:0] held;
  logic [1:0] closed;
  logic history_valid;
  logic [LAG-1:0] close_history[2];
  logic [`KP_FEAT_IDX_W:0] issue_bit;
  logic [2*NUM_FEAT-1:0] raw_final_before;

  assign issue_bit = issue_tag[`KP_FEAT_IDX_W] ? NUM_FEAT + issue_tag[`KP_FEAT_IDX_W-1:0] :
      {1'b0, issue_tag[`KP_FEAT_IDX_W-1:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      closed <= '0;
      history_valid <= 1'b0;
    end else begin
      held <= (held | slot_trigger) & ~slot_release;
      closed <= (closed | slot_close) & ~slot_trigger & ~slot_release;
      history_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    raw_final_before <= raw_final;
    for (int slot = 0; slot < 2; slot++) begin
      if (!rst_n) begin
        close_history[slot] <= '0;
      end else begin
        close_history[slot] <= {close_history[slot][LAG-2:0], scale && raw_close[slot]};
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // SCALE changes only while no slot is held
  a_scale_while_idle :
  assert property (history_valid && scale != $past(scale) |-> $past(held) == '0);

  // Only the amplitude features are scaled, and each is issued once, after
  // its raw value is final
  a_issue_scaled_feature :
  assert property (issue_valid |-> SCALED[issue_tag[`KP_FEAT_IDX_W-1:0]]);
  a_issue_needs_raw_final :
  assert property (issue_valid |-> raw_final_before[issue_bit]);

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    // While scaling is on the close comes exactly LAG cycles after the raw one
    a_close_lag :
    assert property (scale && raw_close[slot] |-> ##LAG slot_close[slot]);
    a_close_from_raw :
    assert property (scale |-> slot_close[slot] == close_history[slot][LAG-1]);
    a_raw_close_without_scale :
    assert property (!scale |-> slot_close[slot] == raw_close[slot]);
    a_close_of_held_slot :
    assert property (slot_close[slot] |-> held[slot]);
    a_release_after_close :
    assert property (slot_release[slot] |-> closed[slot]);

    // Every final bit is set at close, and the scaled ones are set at the
    // scaled close even while scaling is off, unless the slot was released
    a_final_at_close :
    assert property (slot_close[slot] |-> &slot_final[slot*NUM_FEAT+:NUM_FEAT]);
    a_scaled_by_lag :
    assert property (raw_close[slot] ##1 (!slot_release[slot])[*(LAG-1)] |=>
                     (scaled_final[slot*NUM_FEAT+:NUM_FEAT] & SCALED[NUM_FEAT-1:0]) == SCALED[NUM_FEAT-1:0]);

    for (genvar feature = 0; feature < NUM_FEAT; feature++) begin : g_feature
      localparam int BIT = slot * NUM_FEAT + feature;
      localparam int LSB = slot * SLOT_FEAT_W + feature * FEAT_W;

      if (SCALED[feature]) begin : g_scaled
        a_scaled_after_raw :
        assert property (scaled_final[BIT] |-> raw_final[BIT]);
        a_scaled_held :
        assert property (scale && slot_final[BIT] && !slot_release[slot] && !slot_trigger[slot]
                         |=> slot_final[BIT] && $stable(
            slot_feat[LSB+:FEAT_W]
        ));
      end else begin : g_raw
        a_raw_passes :
        assert property (slot_final[BIT] == raw_final[BIT] &&
                         slot_feat[LSB+:FEAT_W] == raw_feat[LSB+:FEAT_W]);
      end

      // The raw value of a final feature holds until the slot is freed
      a_raw_held :
      assert property (raw_final[BIT] && !slot_release[slot] && !slot_trigger[slot] |=>
                       raw_final[BIT] && $stable(
          raw_feat[LSB+:FEAT_W]
      ));
    end
  end

endmodule

bind kp_gain kp_gain_checker #(
    .ENABLE_FIT(ENABLE_FIT),
    .LAG       (LAG)
) u_kp_gain_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .scale       (scale),
    .slot_trigger(slot_trigger),
    .slot_release(slot_release),
    .raw_close   (raw_close),
    .raw_final   (raw_final),
    .raw_feat    (raw_feat),
    .scaled_final(scaled_final),
    .slot_close  (slot_close),
    .slot_final  (slot_final),
    .slot_feat   (slot_feat),
    .issue_valid (issue_valid_reg),
    .issue_tag   (issue_tag_reg)
);
