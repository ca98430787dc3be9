// Latched elapsed count against the PPS pulses that bound it, as concurrent SVA
module kp_rate_interval_sva #(
    parameter TIME_W = 48
) (
    input logic              clk,
    input logic              rst_n,
    input logic              pps_pulse,
    input logic              latch,
    input logic [TIME_W-1:0] elapsed_latched
);

  // Edges between PPS pulses, counted here. The first interval after reset
  // starts at a fixed offset from reset, so only later ones are compared.
  logic [TIME_W-1:0] since_pps;
  logic [TIME_W-1:0] interval;
  logic [1:0] pulses;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_pps <= '0;
      pulses    <= '0;
    end else begin
      since_pps <= pps_pulse ? TIME_W'(1) : since_pps + 1'b1;
      if (pps_pulse) begin
        interval <= since_pps;
        if (pulses != 2'd3) pulses <= pulses + 1'b1;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  a_interval :
  assert property (pulses[1] && !latch |-> elapsed_latched == interval);
  c_interval :
  cover property (pulses[1] && !latch && elapsed_latched != 0);

endmodule

bind kp_rate kp_rate_interval_sva #(
    .TIME_W(TIME_W)
) u_kp_rate_interval_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .pps_pulse      (pps_pulse),
    .latch          (latch_reg),
    .elapsed_latched(elapsed_latched)
);
