// Proof harness for kp_rate: live plus dead equals elapsed in every set
`include "kp_defs.vh"

module kp_rate_proof #(
    parameter COUNT_W = 2,
    parameter TIME_W  = 4
) (
    input wire clk,

    // Free inputs
    input wire                      rst_n,
    input wire                      pps_pulse,
    input wire [   `KP_NUM_CH-1:0] ch_live,
    input wire                      rec_valid,
    input wire                      rec_ready,
    input wire [     `KP_REC_W-1:0] rec_data,
    input wire [   `KP_NUM_CH-1:0] rob_drop,
    input wire [               7:0] ring_drop_items,
    input wire                      s_reg_valid,
    input wire                      s_reg_write,
    input wire [`KP_REG_ADDR_W-1:0] s_reg_addr,
    input wire [              31:0] s_reg_wdata
);

  localparam NUM_CH = `KP_NUM_CH;

  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  // Reset first; PPS pulses at least three edges apart; a register request
  // holds until it is answered
  reg [1:0] pps_recent_reg;
  reg request_open_reg;
  reg [`KP_REG_ADDR_W+32:0] request_reg;
  wire s_reg_ready;
  wire [31:0] s_reg_rdata;
  wire s_reg_error;

  always @(posedge clk) begin
    if (!rst_n) begin
      pps_recent_reg   <= 2'b00;
      request_open_reg <= 1'b0;
    end else begin
      pps_recent_reg   <= {pps_recent_reg[0], pps_pulse};
      request_open_reg <= s_reg_valid && !s_reg_ready;
    end
    request_reg <= {s_reg_write, s_reg_addr, s_reg_wdata};
  end

  always @(*) begin
    if (!started) assume (!rst_n);
    if (pps_pulse) assume (pps_recent_reg == 2'b00);
    if (request_open_reg) begin
      assume (s_reg_valid);
      assume ({s_reg_write, s_reg_addr, s_reg_wdata} == request_reg);
    end
  end

  // Unit under proof
  wire irq_alarm;

  kp_rate #(
      .COUNT_W(COUNT_W),
      .TIME_W (TIME_W)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .pps_pulse      (pps_pulse),
      .ch_live        (ch_live),
      .rec_valid      (rec_valid),
      .rec_ready      (rec_ready),
      .rec_data       (rec_data),
      .rob_drop       (rob_drop),
      .ring_drop_items(ring_drop_items),
      .irq_alarm      (irq_alarm),
      .s_reg_valid    (s_reg_valid),
      .s_reg_write    (s_reg_write),
      .s_reg_addr     (s_reg_addr),
      .s_reg_wdata    (s_reg_wdata),
      .s_reg_ready    (s_reg_ready),
      .s_reg_rdata    (s_reg_rdata),
      .s_reg_error    (s_reg_error)
  );

  // Edges between PPS pulses, counted here. The first interval after reset
  // starts at a fixed offset from reset, so only later ones are compared.
  reg [TIME_W-1:0] since_pps_reg;
  reg [TIME_W-1:0] interval_reg;
  reg [1:0] pulses_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_pps_reg <= {TIME_W{1'b0}};
      pulses_reg    <= 2'd0;
    end else begin
      since_pps_reg <= pps_pulse ? {{(TIME_W - 1) {1'b0}}, 1'b1} : since_pps_reg + 1'b1;
      if (pps_pulse) begin
        interval_reg <= since_pps_reg;
        if (pulses_reg != 2'd3) pulses_reg <= pulses_reg + 1'b1;
      end
    end
  end

  // Properties
  wire [TIME_W-1:0] elapsed_latched = dut.elapsed_latched;
  wire [TIME_W-1:0] elapsed_running = dut.elapsed_running;
  wire [NUM_CH*TIME_W-1:0] live_latched = dut.live_latched;
  wire [NUM_CH*TIME_W-1:0] dead_latched = dut.dead_latched;
  wire [NUM_CH*TIME_W-1:0] live_running = dut.live_running;
  wire [NUM_CH*TIME_W-1:0] dead_running = dut.dead_running;

  // One channel, chosen freely, stands for all sixteen
  reg [`KP_CH_IDX_W-1:0] channel;

  always @(posedge clk) channel <= channel;

  always @(posedge clk) begin
    if (started && rst_n) begin
      assert (live_latched[channel*TIME_W+:TIME_W] + dead_latched[channel*TIME_W+:TIME_W] ==
              elapsed_latched);
      assert (live_running[channel*TIME_W+:TIME_W] + dead_running[channel*TIME_W+:TIME_W] ==
              elapsed_running);
    end
  end

  // A latched set from the second pulse since reset on spans exactly the
  // edges between its two pulses
  always @(posedge clk) begin
    if (started && rst_n && pulses_reg[1] && !dut.latch_reg) begin
      assert (elapsed_latched == interval_reg);
    end
  end

  // Reachability
  always @(posedge clk) begin
    if (started && rst_n) begin
      cover (pulses_reg[1] && (elapsed_latched != 0) &&
             (live_latched[channel*TIME_W+:TIME_W] != 0) &&
             (dead_latched[channel*TIME_W+:TIME_W] != 0));
    end
  end

endmodule
