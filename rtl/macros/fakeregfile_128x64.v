// Simulation model of the platform macro fakeregfile_128x64, ports as in its Liberty file
module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output wire [63:0] rdata_out,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  kp_model_regfile #(
      .DEPTH (128),
      .WIDTH (64),
      .ADDR_W(7)
  ) u_core (
      .rclk (rclk),
      .wclk (wclk),
      .ren  (ren_in),
      .raddr(raddr_in),
      .rdata(rdata_out),
      .wen  (wen_in),
      .waddr(waddr_in),
      .wdata(wdata_in),
      .wmask(wmask_in)
  );

endmodule
