// Cover points of the histograms' bank changes among traffic
module kp_hist_cover (
    input logic clk,
    input logic rst_n,
    input logic retire,
    input logic snapshot,
    input logic boundary_swap
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // A bank change in the cycle a record arrives
  snapshot_at_retire :
  cover property (snapshot && retire);
  boundary_swap_at_retire :
  cover property (boundary_swap && retire);

endmodule

bind kp_hist kp_hist_cover u_kp_hist_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .retire       (s_rec_valid && s_rec_ready),
    .snapshot     (do_snapshot_reg),
    .boundary_swap(do_swap_reg)
);
