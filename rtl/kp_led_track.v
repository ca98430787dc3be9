// Per-channel LED sums, blocks, runs and miss alarms
//
// Admission brings at most one event a cycle, so the channel state is a
// register file behind one registered read port and one 42-bit adder. An LED
// event at the tap at edge a is read at a + 1, summed at a + 2 and written
// back at a + 3, judged as if it arrived at a + 3. Only the first LED event of
// a channel per fire writes, and fires are far apart, so the read needs no
// forwarding. The window verdicts and the host's alarm clears act on every
// channel at once, so the runs and the miss and busy counts keep their own
// incrementers.
`include "kp_defs.vh"

module kp_led_track #(
    parameter NUM_CH = `KP_NUM_CH,
    parameter CH_W   = $clog2(NUM_CH)
) (
    input wire clk,
    input wire rst_n,

    // Fire and its window verdicts
    input wire              fire,
    input wire [NUM_CH-1:0] fire_miss,
    input wire [NUM_CH-1:0] fire_busy,

    // Admission tap
    input wire                       adm_valid,
    input wire [           CH_W-1:0] adm_channel,
    input wire                       adm_led,
    input wire [`KP_LED_REASONS-1:0] adm_reasons,
    input wire                       adm_recovered,
    input wire [               31:0] adm_total,

    // Settings
    input wire [      31:0] led_low,
    input wire [      31:0] led_high,
    input wire [       3:0] led_avg,
    input wire [      15:0] miss_limit,
    input wire              track,
    input wire [NUM_CH-1:0] ref_nonzero,

    // Host clears and the queue
    input wire [NUM_CH-1:0] miss_clear,
    input wire [NUM_CH-1:0] pending_clear,

    // Channel state
    output wire [   NUM_CH-1:0] pending,
    output wire [   NUM_CH-1:0] miss_alarm,
    output wire [ NUM_CH*32-1:0] mean,
    output wire [ NUM_CH*16-1:0] miss_count,
    output wire [ NUM_CH*16-1:0] busy_count,
    output wire [ NUM_CH*16-1:0] outlier_count,
    output wire [ NUM_CH*16-1:0] run,
    output wire [ NUM_CH*11-1:0] block
);

  localparam SUM_W = `KP_LED_SUM_W;
  localparam TOTAL_W = 32;
  localparam COUNT_W = `KP_LED_COUNT_W;
  localparam BLOCK_W = `KP_LED_AVG_MAX + 1;
  localparam AVG_W = 4;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam [BLOCK_W-1:0] BLOCK_ONE = 1;

  integer index;

  // Channel register file
  reg [SUM_W-1:0] sum_reg[0:NUM_CH-1];
  reg [BLOCK_W-1:0] block_reg[0:NUM_CH-1];
  reg [AVG_W-1:0] block_avg_reg[0:NUM_CH-1];
  reg [TOTAL_W-1:0] mean_reg[0:NUM_CH-1];
  reg [COUNT_W-1:0] outlier_reg[0:NUM_CH-1];
  reg [COUNT_W-1:0] miss_reg[0:NUM_CH-1];
  reg [COUNT_W-1:0] busy_reg[0:NUM_CH-1];
  reg [COUNT_W-1:0] run_reg[0:NUM_CH-1];
  reg [NUM_CH-1:0] taken_reg;
  reg [NUM_CH-1:0] pending_reg;
  reg [NUM_CH-1:0] miss_alarm_reg;

  // Stage 0: LED events only
  reg valid_0_reg;
  reg [CH_W-1:0] channel_0_reg;
  reg clean_0_reg;
  reg [TOTAL_W-1:0] total_0_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_0_reg <= 1'b0;
    end else begin
      valid_0_reg <= adm_valid && adm_led;
    end
  end

  always @(posedge clk) begin
    channel_0_reg <= adm_channel;
    clean_0_reg   <= (adm_reasons == {`KP_LED_REASONS{1'b0}}) && !adm_recovered;
    total_0_reg   <= adm_total;
  end

  // Stage 1: channel read
  reg valid_1_reg;
  reg [CH_W-1:0] channel_1_reg;
  reg clean_1_reg;
  reg [TOTAL_W-1:0] total_1_reg;
  reg [SUM_W-1:0] sum_1_reg;
  reg [BLOCK_W-1:0] block_1_reg;
  reg [AVG_W-1:0] block_avg_1_reg;
  reg [COUNT_W-1:0] outlier_1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_1_reg <= 1'b0;
    end else begin
      valid_1_reg <= valid_0_reg;
    end
  end

  always @(posedge clk) begin
    channel_1_reg   <= channel_0_reg;
    clean_1_reg     <= clean_0_reg;
    total_1_reg     <= total_0_reg;
    sum_1_reg       <= sum_reg[channel_0_reg];
    block_1_reg     <= block_reg[channel_0_reg];
    block_avg_1_reg <= block_avg_reg[channel_0_reg];
    outlier_1_reg   <= outlier_reg[channel_0_reg];
  end

  // Stage 2: verdict, sum and block count, with the band and LED_AVG as they
  // will stand at the write-back edge. A block takes LED_AVG at its first good
  // event.
  reg valid_2_reg;
  reg [CH_W-1:0] channel_2_reg;
  reg good_2_reg;
  reg outlier_2_reg;
  reg [SUM_W-1:0] sum_2_reg;
  reg [BLOCK_W-1:0] block_2_reg;
  reg [AVG_W-1:0] avg_2_reg;
  reg last_2_reg;
  reg [COUNT_W-1:0] outlier_count_2_reg;
  wire in_band = ($signed(
      total_1_reg
  ) >= $signed(
      led_low
  )) && ($signed(
      total_1_reg
  ) <= $signed(
      led_high
  ));
  wire [AVG_W-1:0] avg_1 = (block_1_reg == {BLOCK_W{1'b0}}) ? led_avg : block_avg_1_reg;
  wire [BLOCK_W-1:0] block_last = ~({BLOCK_W{1'b1}} << avg_1);

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_2_reg <= 1'b0;
    end else begin
      valid_2_reg <= valid_1_reg;
    end
  end

  always @(posedge clk) begin
    channel_2_reg       <= channel_1_reg;
    good_2_reg          <= clean_1_reg && in_band;
    outlier_2_reg       <= clean_1_reg && !in_band;
    sum_2_reg           <= sum_1_reg + {{(SUM_W - TOTAL_W) {total_1_reg[TOTAL_W-1]}}, total_1_reg};
    block_2_reg         <= block_1_reg + BLOCK_ONE;
    avg_2_reg           <= avg_1;
    last_2_reg          <= block_1_reg == block_last;
    outlier_count_2_reg <= (outlier_1_reg == COUNT_MAX) ? COUNT_MAX : outlier_1_reg + 16'd1;
  end

  // The first LED event of a channel after a fire counts, and a fire at the
  // write-back edge itself opens the new fire.
  wire [SUM_W-1:0] sum_shifted = sum_2_reg >> avg_2_reg;
  wire unused_shifted = &{1'b0, sum_shifted[SUM_W-1:TOTAL_W]};
  wire first = valid_2_reg && (fire || !taken_reg[channel_2_reg]);

  always @(posedge clk) begin
    if (!rst_n) begin
      taken_reg <= {NUM_CH{1'b0}};
    end else begin
      if (fire) begin
        taken_reg <= {NUM_CH{1'b0}};
      end
      if (valid_2_reg) begin
        taken_reg[channel_2_reg] <= 1'b1;
      end
    end
  end

  // Write-back. A host clear of MISS acts first and the events of the same
  // edge then apply to the cleared run.
  reg [ NUM_CH-1:0] hit;
  reg [ NUM_CH-1:0] extend;
  reg [ NUM_CH-1:0] miss_set;
  reg [ NUM_CH-1:0] block_done;
  reg [COUNT_W-1:0] run_extended[0:NUM_CH-1];

  always @(*) begin
    for (index = 0; index < NUM_CH; index = index + 1) begin
      hit[index] = first && (channel_2_reg == index[CH_W-1:0]);
      extend[index] = fire_miss[index] || (hit[index] && !good_2_reg);
      if (miss_clear[index]) begin
        run_extended[index] = {{(COUNT_W - 1) {1'b0}}, 1'b1};
      end else if (run_reg[index] == COUNT_MAX) begin
        run_extended[index] = COUNT_MAX;
      end else begin
        run_extended[index] = run_reg[index] + 16'd1;
      end
      miss_set[index] = extend[index] && (miss_limit != {COUNT_W{1'b0}}) &&
          (run_extended[index] >= miss_limit);
      block_done[index] = hit[index] && good_2_reg && !miss_alarm_reg[index] && last_2_reg &&
          !miss_set[index];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg    <= {NUM_CH{1'b0}};
      miss_alarm_reg <= {NUM_CH{1'b0}};
      for (index = 0; index < NUM_CH; index = index + 1) begin
        sum_reg[index]       <= {SUM_W{1'b0}};
        block_reg[index]     <= {BLOCK_W{1'b0}};
        block_avg_reg[index] <= {AVG_W{1'b0}};
        mean_reg[index]      <= {TOTAL_W{1'b0}};
        outlier_reg[index]   <= {COUNT_W{1'b0}};
        miss_reg[index]      <= {COUNT_W{1'b0}};
        busy_reg[index]      <= {COUNT_W{1'b0}};
        run_reg[index]       <= {COUNT_W{1'b0}};
      end
    end else begin
      for (index = 0; index < NUM_CH; index = index + 1) begin
        // Window verdicts
        if (fire_miss[index] && (miss_reg[index] != COUNT_MAX)) begin
          miss_reg[index] <= miss_reg[index] + 16'd1;
        end
        if (fire_busy[index] && (busy_reg[index] != COUNT_MAX)) begin
          busy_reg[index] <= busy_reg[index] + 16'd1;
        end

        // Run and alarm
        if (hit[index] && good_2_reg) begin
          run_reg[index] <= {COUNT_W{1'b0}};
        end else if (extend[index]) begin
          run_reg[index] <= run_extended[index];
        end else if (miss_clear[index]) begin
          run_reg[index] <= {COUNT_W{1'b0}};
        end
        miss_alarm_reg[index] <= (miss_alarm_reg[index] && !miss_clear[index]) || miss_set[index];

        // Outliers
        if (hit[index] && outlier_2_reg) begin
          outlier_reg[index] <= outlier_count_2_reg;
        end

        // Sum and block, discarded when MISS sets
        if (miss_set[index]) begin
          sum_reg[index]   <= {SUM_W{1'b0}};
          block_reg[index] <= {BLOCK_W{1'b0}};
        end else if (hit[index] && good_2_reg && !miss_alarm_reg[index]) begin
          block_avg_reg[index] <= avg_2_reg;
          if (last_2_reg) begin
            sum_reg[index]   <= {SUM_W{1'b0}};
            block_reg[index] <= {BLOCK_W{1'b0}};
            mean_reg[index]  <= sum_shifted[TOTAL_W-1:0];
          end else begin
            sum_reg[index]   <= sum_2_reg;
            block_reg[index] <= block_2_reg;
          end
        end

        // Queue
        if (block_done[index] && track && ref_nonzero[index]) begin
          pending_reg[index] <= 1'b1;
        end else if (pending_clear[index] || miss_set[index]) begin
          pending_reg[index] <= 1'b0;
        end
      end
    end
  end

  // State out
  genvar ch;
  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_state
      assign mean[ch*32+:32] = mean_reg[ch];
      assign miss_count[ch*16+:16] = miss_reg[ch];
      assign busy_count[ch*16+:16] = busy_reg[ch];
      assign outlier_count[ch*16+:16] = outlier_reg[ch];
      assign run[ch*16+:16] = run_reg[ch];
      assign block[ch*11+:11] = block_reg[ch];
    end
  endgenerate

  assign pending = pending_reg;
  assign miss_alarm = miss_alarm_reg;

endmodule
