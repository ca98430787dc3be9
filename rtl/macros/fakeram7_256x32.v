// Simulation model of the platform macro fakeram7_256x32, ports as in its Liberty file
module fakeram7_256x32 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [31:0] wd_in,
    output wire [31:0] rd_out
);

  kp_model_ram_sp #(
      .DEPTH (256),
      .WIDTH (32),
      .ADDR_W(8)
  ) u_core (
      .clk  (clk),
      .ce   (ce_in),
      .we   (we_in),
      .addr (addr_in),
      .wdata(wd_in),
      .rdata(rd_out)
  );

endmodule
