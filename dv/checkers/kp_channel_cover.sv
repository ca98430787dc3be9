// Cover points of one channel
module kp_channel_cover (
    input logic clk,
    input logic rst_n,
    input logic arm,
    input logic restorer_adds
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The arm of a pulse finds the restorer frozen, or its guard not yet refilled
  trigger_in_freeze :
  cover property (arm && !restorer_adds);

endmodule

bind kp_channel kp_channel_cover u_kp_channel_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .arm          (u_trig.arm),
    .restorer_adds(u_fe.add)
);
