// Cover points of waveform capture
module kp_wave_cover (
    input logic clk,
    input logic rst_n,
    input logic skipped
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // A candidate the engines could not take
  trace_skipped :
  cover property (skipped);

endmodule

bind kp_wave kp_wave_cover u_kp_wave_cover (
    .clk    (clk),
    .rst_n  (rst_n),
    .skipped(|skipped_inc)
);
