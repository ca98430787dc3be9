// Bound checker for kp_csr: unit register ports, interrupt level and time base
module kp_csr_checker #(
    parameter ADDR_W     = 20,
    parameter IRQ_W      = 13,
    parameter NUM_CH     = 16,
    parameter TIME_W     = 48,
    parameter TIME_LAG   = 8,
    parameter UNITS      = 7,
    parameter ENABLE_FIT = 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              pready,
    input logic              pslverr,
    input logic              tree_valid,
    input logic              tree_write,
    input logic [ADDR_W-1:0] tree_addr,
    input logic [      31:0] tree_wdata,
    input logic              tree_ready,
    input logic              tree_error,
    input logic              dma_valid,
    input logic              dma_write,
    input logic [ADDR_W-1:0] dma_addr,
    input logic [      31:0] dma_wdata,
    input logic              dma_ready,
    input logic              dma_error,
    input logic              led_valid,
    input logic [ UNITS-1:0] unit_valid,
    input logic [ UNITS-1:0] unit_ready,
    input logic [ UNITS-1:0] unit_error,
    input logic              forward_write,
    input logic [ADDR_W-1:0] forward_addr,
    input logic [      31:0] forward_wdata,
    input logic [ IRQ_W-1:0] irq_status,
    input logic [ IRQ_W-1:0] irq_enable,
    input logic              irq,
    input logic [NUM_CH-1:0] pending,
    input logic              latency_clear,
    input logic              status_clear,
    input logic [TIME_W-1:0] time_now,
    input logic [TIME_W-1:0] time_lagged,
    input logic              time_loaded,
    input logic              pps_pulse
);

  localparam AGE_W = 8;
  localparam [TIME_W-1:0] TIME_ONE = 1;

  logic [AGE_W-1:0] age;

  // Edges since reset, saturating
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age <= '0;
    end else if (age != '1) begin
      age <= age + 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking

  // Nothing reaches a unit during reset
  a_no_request_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !tree_valid && !dma_valid && unit_valid == '0);

  default disable iff (!rst_n);

  // Unit register ports
  a_one_unit :
  assert property (!(tree_valid && dma_valid));
  a_tree_held :
  assert property (tree_valid && !tree_ready |=> tree_valid && $stable(
      {tree_write, tree_addr, tree_wdata}
  ));
  a_dma_held :
  assert property (dma_valid && !dma_ready |=> dma_valid && $stable(
      {dma_write, dma_addr, dma_wdata}
  ));
  a_tree_completes :
  assert property (tree_valid |-> pready == tree_ready && pslverr == (tree_ready && tree_error));
  a_dma_completes :
  assert property (dma_valid |-> pready == dma_ready && pslverr == (dma_ready && dma_error));
  a_tree_once :
  assert property (tree_valid && tree_ready |=> !tree_valid);
  // The forest gets its tables, and the fit tables only in a build with the fit
  a_tree_region :
  assert property (tree_valid |-> (tree_addr >= 'h10000 && tree_addr < 'h13000) ||
                   (ENABLE_FIT != 0 && tree_addr >= 'h20000 && tree_addr < 'h40000));
  a_dma_once :
  assert property (dma_valid && dma_ready |=> !dma_valid);

  // Every forwarded port, the newer units included
  a_one_forward :
  assert property ($onehot0(unit_valid));
  a_forward_held :
  assert property (|(unit_valid & ~unit_ready) |=> unit_valid == $past(
      unit_valid
  ) && $stable(
      {forward_write, forward_addr, forward_wdata}
  ));
  a_forward_completes :
  assert property (unit_valid != '0 |-> pready == |(unit_valid & unit_ready) &&
                   pslverr == |(unit_valid & unit_ready & unit_error));
  a_forward_once :
  assert property (|(unit_valid & unit_ready) |=> unit_valid == '0);
  // The LED unit gets its whole region in every build
  a_led_region :
  assert property (led_valid |-> forward_addr >= 'h06000 && forward_addr < 'h07000);

  // Interrupt level
  a_irq_level :
  assert property (irq == |(irq_status & irq_enable));

  // Commands are single pulses
  a_latency_clear_pulse :
  assert property (latency_clear |=> !latency_clear);
  a_status_clear_pulse :
  assert property (status_clear |=> !status_clear);
  a_pps_pulse :
  assert property (pps_pulse |=> !pps_pulse);
  a_load_on_pps :
  assert property (time_loaded |-> pps_pulse);

  // Pending bits are set by a commit, for every channel at once
  a_pending_together :
  assert property (age != '0 && (pending & ~$past(pending)) != '0 |-> pending == '1);

  // Time base
  a_time_zero :
  assert property (age == '0 |-> time_now == '0);
  a_time_step :
  assert property (age != '0 && !time_loaded |-> time_now == $past(time_now) + TIME_ONE);

  generate
    if (TIME_LAG > 0) begin : g_lag
      a_time_lagged :
      assert property (age >= AGE_W'(TIME_LAG) |-> time_lagged == $past(time_now, TIME_LAG));
    end else begin : g_no_lag
      a_time_lagged :
      assert property (time_lagged == time_now);
    end
  endgenerate

endmodule

bind kp_csr kp_csr_checker #(
    .ADDR_W    ($bits(s_apb_paddr)),
    .IRQ_W     ($bits(irq_set)),
    .NUM_CH    ($bits(ch_cfg_pending)),
    .TIME_W    ($bits(time_now)),
    .TIME_LAG  (TIME_LAG),
    .UNITS     (NUM_UNITS),
    .ENABLE_FIT(ENABLE_FIT)
) u_kp_csr_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .pready       (s_apb_pready),
    .pslverr      (s_apb_pslverr),
    .tree_valid   (m_tree_reg_valid),
    .tree_write   (m_tree_reg_write),
    .tree_addr    (m_tree_reg_addr),
    .tree_wdata   (m_tree_reg_wdata),
    .tree_ready   (m_tree_reg_ready),
    .tree_error   (m_tree_reg_error),
    .dma_valid    (m_dma_reg_valid),
    .dma_write    (m_dma_reg_write),
    .dma_addr     (m_dma_reg_addr),
    .dma_wdata    (m_dma_reg_wdata),
    .dma_ready    (m_dma_reg_ready),
    .dma_error    (m_dma_reg_error),
    .led_valid    (m_led_reg_valid),
    .unit_valid   (unit_valid),
    .unit_ready   (unit_ready),
    .unit_error   (unit_error),
    .forward_write(write_reg),
    .forward_addr (addr_reg),
    .forward_wdata(wdata_reg),
    .irq_status   (irq_status_reg),
    .irq_enable   (irq_enable_reg),
    .irq          (irq),
    .pending      (ch_cfg_pending),
    .latency_clear(class_latency_clear),
    .status_clear (|ch_status_clear),
    .time_now     (time_now),
    .time_lagged  (time_lagged),
    .time_loaded  (time_loaded),
    .pps_pulse    (pps_pulse)
);
