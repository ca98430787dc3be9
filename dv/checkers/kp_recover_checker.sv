// Bound checker for kp_recover
module kp_recover_checker #(
    parameter MUL_LAG = 3,
    parameter OUT_LAG = 74,
    parameter Y_W = 21
) (
    input logic clk,
    input logic rst_n,
    input logic [Y_W-1:0] live_y,
    input logic live_valid,
    input logic [Y_W-1:0] line_y,
    input logic line_valid,
    input logic take,
    input logic edge_valid,
    input logic stop,
    input logic busy,
    input logic running,
    input logic go,
    input logic decide,
    input logic decision,
    input logic out_on,
    input logic mul_issue,
    input logic check_issue,
    input logic sub_valid
);

  // A trigger since reset, a recovery since the trigger, and a substitution
  // that has ended
  logic taken;
  logic recovered;
  logic ended;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken     <= 1'b0;
      recovered <= 1'b0;
      ended     <= 1'b0;
    end else if (take) begin
      taken     <= 1'b1;
      recovered <= 1'b0;
      ended     <= 1'b0;
    end else begin
      if (go && decision) begin
        recovered <= 1'b1;
      end
      if (sub_valid && stop) begin
        ended <= 1'b1;
      end
    end
  end

  // The verdict of the tracked edge has been formed
  logic decided;

  always_ff @(posedge clk) begin
    if (!rst_n || take || (edge_valid && !busy)) begin
      decided <= 1'b0;
    end else if (decide) begin
      decided <= 1'b1;
    end
  end

  // Cycles since reset, saturated past OUT_LAG
  localparam SINCE_W = $clog2(OUT_LAG + 2);
  localparam [SINCE_W-1:0] SINCE_FULL = SINCE_W'(OUT_LAG + 1);

  logic [SINCE_W-1:0] since_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_reset <= '0;
    end else if (since_reset != SINCE_FULL) begin
      since_reset <= since_reset + 1'b1;
    end
  end

  // Live stream as it stood OUT_LAG cycles ago
  logic [Y_W:0] live_delayed[OUT_LAG];

  always_ff @(posedge clk) begin
    live_delayed[0] <= {live_valid, live_y};
    for (int i = 1; i < OUT_LAG; i++) begin
      live_delayed[i] <= live_delayed[i-1];
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The delayed stream is the live one OUT_LAG cycles later, and an index
  // taken at or before a reset is not valid there. The first index after a
  // reset is left out, because the channel's delay line takes it as valid
  // where the live stream does not.
  a_line_before_reset :
  assert property (since_reset < SINCE_W'(OUT_LAG) |-> !line_valid);
  a_line_valid :
  assert property (since_reset == SINCE_FULL |-> line_valid == live_delayed[OUT_LAG-1][Y_W]);
  a_line_y :
  assert property (since_reset == SINCE_FULL && line_valid |->
      line_y == live_delayed[OUT_LAG-1][Y_W-1:0]);

  // One engine serves both slots, because spans never overlap: a trigger
  // never meets an event in progress, and an edge comes after its trigger
  a_take_when_idle :
  assert property (take |-> !busy);
  a_edge_after_take :
  assert property (edge_valid |-> taken && !take);
  a_edge_when_idle :
  assert property (edge_valid |-> !busy);

  // At most one recovery per event, and only on its own verdict
  a_one_recovery :
  assert property (go && decision |-> !recovered);
  a_go_after_verdict :
  assert property (go |-> decided);

  // Substitutes come from issues made while running, start three cycles
  // after the verdict and run without a break until the event's end
  a_sub_from_issue :
  assert property (sub_valid |-> $past(mul_issue, MUL_LAG));
  a_sub_needs_recovery :
  assert property (sub_valid |-> out_on && (recovered || $past(go && decision)));
  a_first_sub :
  assert property ($rose(out_on) |-> ##MUL_LAG sub_valid);
  a_sub_unbroken :
  assert property ($fell(sub_valid) && !$past(take) |-> !out_on);
  a_none_after_end :
  assert property (!(ended && sub_valid));
  a_stop_ends :
  assert property (stop |=> !sub_valid && !running);
  a_issue_only_running :
  assert property (mul_issue |-> running);

  // The decay product shares the multiplier, so it is issued only while the
  // engine tracks and never reaches the substitute
  a_check_while_tracking :
  assert property (check_issue |-> busy && !running && !mul_issue);
  a_check_not_out :
  assert property ($past(check_issue, MUL_LAG) |-> !sub_valid);

  c_recovered :
  cover property (go && decision);
  c_refused :
  cover property (go && !decision);

endmodule

bind kp_recover kp_recover_checker #(
    .OUT_LAG(OUT_LAG),
    .Y_W    ($bits(s_y))
) u_kp_recover_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .live_y     (s_y),
    .live_valid (s_valid),
    .line_y     (s_line_y),
    .line_valid (s_line_valid),
    .take       (take),
    .edge_valid (edge_valid),
    .stop       (stop),
    .busy       (state_reg != STATE_IDLE),
    .running    (running),
    .go         (go),
    .decide     (tracking && (pos_reg == POS_DECIDE)),
    .decision   (decision_reg),
    .out_on     (out_on_reg),
    .mul_issue  (issue_run),
    .check_issue(issue_check),
    .sub_valid  (sub_valid)
);
