// Simulation model of the platform macro fakeram7_2048x39, ports as in its Liberty file
module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output wire [38:0] rd_out
);

  kp_model_ram_sp #(
      .DEPTH (2048),
      .WIDTH (39),
      .ADDR_W(11)
  ) u_core (
      .clk  (clk),
      .ce   (ce_in),
      .we   (we_in),
      .addr (addr_in),
      .wdata(wd_in),
      .rdata(rd_out)
  );

endmodule
