// Bound checker for the histogram unit: record spacing, issue phase, and the
// frozen bank and boundary banks left alone while records still use them
`include "kp_defs.vh"

module kp_hist_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       s_rec_valid,
    input logic       s_rec_ready,
    input logic       s_reg_valid,
    input logic       s_reg_ready,
    input logic       capture_valid_reg,
    input logic       pending_valid_reg,
    input logic       issue,
    input logic       phase_reg,
    input logic       side_read,
    input logic       clearing_reg,
    input logic       complete,
    input logic       do_clear_reg,
    input logic       do_boundary_reg,
    input logic       boundary_bank,
    input logic       psd_bank_reg,
    input logic [1:0] held,
    input logic [5:0] drain_reg,
    input logic       cleared
);

  logic handover;

  assign handover = s_rec_valid && s_rec_ready;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  a_ready_with_valid :
  assert property (s_reg_ready |-> s_reg_valid);

  // Records come at most every second cycle and never queue behind one another
  a_record_spacing :
  assert property (handover |=> !handover);
  a_pending_free :
  assert property (capture_valid_reg |-> !pending_valid_reg || issue);
  a_issue_even :
  assert property (issue |-> !phase_reg);

  // The frozen bank is touched only once the old live bank has drained
  a_read_drained :
  assert property (side_read |-> drain_reg == '0 && !clearing_reg);
  a_clear_drained :
  assert property (complete && do_clear_reg |-> drain_reg == '0);

  // Boundaries change only in a bank that no search uses
  a_boundary_free :
  assert property (complete && do_boundary_reg |-> boundary_bank != psd_bank_reg &&
                   !held[boundary_bank]);

  a_cleared_once :
  assert property (cleared |-> clearing_reg ##1 !clearing_reg);

endmodule

bind kp_hist kp_hist_checker u_hist_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_rec_valid      (s_rec_valid),
    .s_rec_ready      (s_rec_ready),
    .s_reg_valid      (s_reg_valid),
    .s_reg_ready      (s_reg_ready),
    .capture_valid_reg(capture_valid_reg),
    .pending_valid_reg(pending_valid_reg),
    .issue            (issue),
    .phase_reg        (phase_reg),
    .side_read        (side_read),
    .clearing_reg     (clearing_reg),
    .complete         (complete),
    .do_clear_reg     (do_clear_reg),
    .do_boundary_reg  (do_boundary_reg),
    .boundary_bank    (boundary_bank),
    .psd_bank_reg     (psd_bank_reg),
    .held             (held),
    .drain_reg        (drain_reg),
    .cleared          (cleared)
);
