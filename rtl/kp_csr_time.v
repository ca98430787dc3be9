// Time base, PPS detection and the armed time load
//
// The 48-bit count runs as a 32-bit low half and a 16-bit high half, and the
// low half's wrap is known one cycle ahead, so no edge carries more than a
// 32-bit increment. A PPS edge at k shows up behind the synchronizer in the
// cycle before edge k+2, which is the edge that must see TIME_LOAD, so time_now
// is switched to the load value in that cycle while the halves take it plus
// one. The load value plus one is formed when the load registers are written,
// so that synthesis cannot share one incrementer behind the late load select.
// time_lagged is a delay line of time_now, which stays exact however close
// together the loads come.
`include "kp_defs.vh"

module kp_csr_time #(
    parameter TIME_LAG = 8
) (
    input wire clk,
    input wire rst_n,

    // Register writes and reads
    input  wire        load_lo_write,
    input  wire        load_hi_write,
    input  wire        arm_write,
    input  wire        time_lo_read,
    input  wire [31:0] wdata,
    output wire [31:0] load_lo,
    output wire [15:0] load_hi,
    output wire        armed,
    output wire [15:0] time_hi_hold,

    // Time and PPS
    input  wire                  pps,
    output wire [`KP_TIME_W-1:0] time_now,
    output wire [`KP_TIME_W-1:0] time_lagged,
    output wire                  pps_pulse,
    output wire                  loaded
);

  localparam TIME_W = `KP_TIME_W;
  localparam LO_W = 32;
  localparam HI_W = TIME_W - LO_W;
  localparam [LO_W-1:0] LO_ONE = 1;
  localparam [LO_W-1:0] LO_LAST = {LO_W{1'b1}};
  localparam [LO_W-1:0] LO_BEFORE_LAST = {{(LO_W - 1) {1'b1}}, 1'b0};

  reg  [LO_W-1:0] load_lo_reg;
  reg  [HI_W-1:0] load_hi_reg;
  reg             load_lo_last_reg;
  reg             load_lo_before_last_reg;
  reg  [LO_W-1:0] load_lo_next_reg;
  reg  [HI_W-1:0] load_hi_next_reg;
  reg             armed_reg;
  reg  [LO_W-1:0] count_lo_reg;
  reg  [HI_W-1:0] count_hi_reg;
  reg             count_lo_last_reg;
  reg             pps_prev_reg;
  reg  [HI_W-1:0] hold_reg;
  wire            pps_sync;
  wire            pps_edge;
  wire            load_now;

  // Load value and arm
  always @(posedge clk) begin
    if (!rst_n) begin
      load_lo_reg <= {LO_W{1'b0}};
      load_hi_reg <= {HI_W{1'b0}};
      load_lo_last_reg <= 1'b0;
      load_lo_before_last_reg <= 1'b0;
      load_lo_next_reg <= LO_ONE;
      load_hi_next_reg <= {HI_W{1'b0}};
    end else begin
      if (load_lo_write) begin
        load_lo_reg <= wdata;
        load_lo_last_reg <= (wdata == LO_LAST);
        load_lo_before_last_reg <= (wdata == LO_BEFORE_LAST);
        load_lo_next_reg <= wdata + LO_ONE;
        load_hi_next_reg <= load_hi_reg + {{(HI_W - 1) {1'b0}}, (wdata == LO_LAST)};
      end
      if (load_hi_write) begin
        load_hi_reg <= wdata[HI_W-1:0];
        load_hi_next_reg <= wdata[HI_W-1:0] + {{(HI_W - 1) {1'b0}}, load_lo_last_reg};
      end
    end
  end

  // An arm write in the load cycle wins, so it waits for the next PPS edge
  always @(posedge clk) begin
    if (!rst_n) begin
      armed_reg <= 1'b0;
    end else if (arm_write) begin
      armed_reg <= 1'b1;
    end else if (load_now) begin
      armed_reg <= 1'b0;
    end
  end

  // PPS edge
  kp_sync #(
      .WIDTH(1)
  ) u_pps_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(pps),
      .sync_out(pps_sync)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      pps_prev_reg <= 1'b0;
    end else begin
      pps_prev_reg <= pps_sync;
    end
  end

  assign pps_edge = pps_sync && !pps_prev_reg;
  assign load_now = pps_edge && armed_reg;

  // Counter halves
  always @(posedge clk) begin
    if (!rst_n) begin
      count_lo_reg <= {LO_W{1'b0}};
      count_hi_reg <= {HI_W{1'b0}};
      count_lo_last_reg <= 1'b0;
    end else if (load_now) begin
      count_lo_reg <= load_lo_next_reg;
      count_hi_reg <= load_hi_next_reg;
      count_lo_last_reg <= load_lo_before_last_reg;
    end else begin
      count_lo_reg <= count_lo_reg + LO_ONE;
      count_hi_reg <= count_hi_reg + {{(HI_W - 1) {1'b0}}, count_lo_last_reg};
      count_lo_last_reg <= (count_lo_reg == LO_BEFORE_LAST);
    end
  end

  assign time_now = load_now ? {load_hi_reg, load_lo_reg} : {count_hi_reg, count_lo_reg};

  // Lagged copy
  generate
    if (TIME_LAG == 0) begin : g_no_lag
      assign time_lagged = time_now;
    end else begin : g_lag
      reg [TIME_W-1:0] lag_reg[0:TIME_LAG-1];
      integer stage;

      // Stages leave reset holding the counts before zero, so the copy is
      // exact from the first edge.
      always @(posedge clk) begin
        if (!rst_n) begin
          for (stage = 0; stage < TIME_LAG; stage = stage + 1) begin
            lag_reg[stage] <= {TIME_W{1'b1}} - {{(TIME_W - 32) {1'b0}}, stage};
          end
        end else begin
          lag_reg[0] <= time_now;
          for (stage = 1; stage < TIME_LAG; stage = stage + 1) begin
            lag_reg[stage] <= lag_reg[stage-1];
          end
        end
      end

      assign time_lagged = lag_reg[TIME_LAG-1];
    end
  endgenerate

  // High half for the next TIME_HI read
  always @(posedge clk) begin
    if (!rst_n) begin
      hold_reg <= {HI_W{1'b0}};
    end else if (time_lo_read) begin
      hold_reg <= time_now[TIME_W-1:LO_W];
    end
  end

  assign load_lo = load_lo_reg;
  assign load_hi = load_hi_reg;
  assign armed = armed_reg;
  assign time_hi_hold = hold_reg;
  assign pps_pulse = pps_edge;
  assign loaded = load_now;

endmodule
