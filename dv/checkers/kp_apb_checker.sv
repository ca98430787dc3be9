// Bound checker for the APB4 slave port
module kp_apb_checker #(
    parameter ADDR_W = 20
) (
    input logic              clk,
    input logic              rst_n,
    input logic [ADDR_W-1:0] paddr,
    input logic              psel,
    input logic              penable,
    input logic              pwrite,
    input logic [      31:0] pwdata,
    input logic [       3:0] pstrb,
    input logic [       2:0] pprot,
    input logic              pready,
    input logic              pslverr
);

  logic access;
  logic setup;

  assign setup  = psel && !penable;
  assign access = psel && penable;

  default clocking @(posedge clk);
  endclocking

  // Reset holds every transfer off
  a_no_ready_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !pready);

  default disable iff (!rst_n);

  // Setup then access
  a_setup_to_access :
  assert property (setup |=> access);
  a_enable_with_select :
  assert property (penable |-> psel);
  a_access_after_setup :
  assert property (access && !$past(access) |-> $past(setup));
  a_access_ends :
  assert property (access && pready |=> !penable);

  // Request held from setup to completion
  a_setup_stable :
  assert property (setup |=> $stable({paddr, pwrite, pwdata, pstrb, pprot}));
  a_wait_stable :
  assert property (access && !pready |=> access && $stable({paddr, pwrite, pwdata, pstrb, pprot}));

  // Slave answers only in the access phase
  a_ready_in_access :
  assert property (pready |-> access);
  a_error_with_ready :
  assert property (pslverr |-> pready);

endmodule

bind kp_csr kp_apb_checker #(
    .ADDR_W($bits(s_apb_paddr))
) u_kp_apb_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .paddr  (s_apb_paddr),
    .psel   (s_apb_psel),
    .penable(s_apb_penable),
    .pwrite (s_apb_pwrite),
    .pwdata (s_apb_pwdata),
    .pstrb  (s_apb_pstrb),
    .pprot  (s_apb_pprot),
    .pready (s_apb_pready),
    .pslverr(s_apb_pslverr)
);
