// Bound checker for kp_pu
module kp_pu_checker #(
    parameter REASON_W = 12,
    parameter FIELD_W  = 16
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  rise,
    input logic                  peak,
    input logic                  steep,
    input logic [           1:0] slot_trigger,
    input logic [           1:0] slot_release,
    input logic [2*REASON_W-1:0] slot_reason,
    input logic [           1:0] shift_valid,
    input logic [           1:0] shift_reject,
    input logic [           1:0] late_valid,
    input logic [           1:0] pu_post,
    input logic [ 2*FIELD_W-1:0] shift_value
);

  // Longest wait from a trigger: 65 samples before it, the gate end at 1023,
  // the post-gate window of 255 and the pipeline
  localparam int SHIFT_BOUND = 65 + 1023 + 16 + 4;
  localparam int LATE_BOUND = 65 + 1023 + 255 + 4;
  localparam logic [REASON_W-1:0] PU_REASONS = 'h0C0;

  // Cycles since each slot's trigger, while it is held and waits for its results
  logic [1:0] held;
  int waited[2];

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < 2; slot++) begin
      if (!rst_n || slot_release[slot]) begin
        held[slot]   <= 1'b0;
        waited[slot] <= 0;
      end else if (slot_trigger[slot]) begin
        held[slot]   <= 1'b1;
        waited[slot] <= 0;
      end else if (held[slot] && !late_valid[slot] && waited[slot] <= LATE_BOUND) begin
        waited[slot] <= waited[slot] + 1;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Detector
  a_rise_or_peak :
  assert property (!(rise && peak));
  a_steep_is_rise :
  assert property (steep |-> rise);

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    // Only the two pile-up reasons
    a_own_reasons :
    assert property ((slot_reason[slot*REASON_W+:REASON_W] & ~PU_REASONS) == '0);

    // Results come in order and hold until release
    a_reject_with_verdict :
    assert property (shift_reject[slot] |-> shift_valid[slot]);
    a_late_after_verdict :
    assert property (late_valid[slot] |-> shift_valid[slot]);
    a_verdict_held :
    assert property (shift_valid[slot] && !slot_release[slot] && !slot_trigger[slot] |=>
                     shift_valid[slot] && $stable(
        shift_reject[slot]
    ));
    a_late_held :
    assert property (late_valid[slot] && !slot_release[slot] && !slot_trigger[slot] |=>
                     late_valid[slot] && $stable(
        pu_post[slot]
    ) && $stable(
        shift_value[slot*FIELD_W+:FIELD_W]
    ));
    a_released_clear :
    assert property (slot_release[slot] && !slot_trigger[slot] |=> !shift_valid[slot] &&
                     !late_valid[slot] && slot_reason[slot*REASON_W+:REASON_W] == '0);
    a_trigger_clears :
    assert property (slot_trigger[slot] |=> !late_valid[slot] &&
                     slot_reason[slot*REASON_W+:REASON_W] == '0);

    // Every event gets its results within the longest windows
    a_verdict_bound :
    assert property (held[slot] && waited[slot] > SHIFT_BOUND |-> shift_valid[slot]);
    a_late_bound :
    assert property (held[slot] && waited[slot] > LATE_BOUND |-> late_valid[slot]);
  end

endmodule

bind kp_pu kp_pu_checker u_kp_pu_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .rise        (rise_live),
    .peak        (peak_live),
    .steep       (steep_live),
    .slot_trigger(slot_trigger),
    .slot_release(slot_release),
    .slot_reason (slot_reason),
    .shift_valid (shift_valid),
    .shift_reject(shift_reject),
    .late_valid  (late_valid),
    .pu_post     (pu_post),
    .shift_value (shift_value)
);
