// Live time, event rates and the neutron rate alarm
//
// Events are registered into one stage first, so that a PPS pulse seen at edge
// L splits them exactly at L: the counters copy their running value at L + 1
// and restart with the events of edge L. The live flags and the ring's drop
// count arrive already one edge late and are counted as they come. Live and
// dead take one flag per edge, so live plus dead equals the elapsed edges in
// every interval. Register reads are taken one edge before the access
// completes.
`include "kp_defs.vh"

module kp_rate #(
    // Narrower counts only shorten saturation and wrap tests
    parameter COUNT_W = 32,
    parameter TIME_W  = 48
) (
    input wire clk,
    input wire rst_n,

    // Interval boundary
    input wire pps_pulse,

    // Live flags, index n in the cycle after edge n + KP_LIVE_LAG
    input wire [`KP_NUM_CH-1:0] ch_live,

    // Retire stream, watched
    input wire                 rec_valid,
    input wire                 rec_ready,
    input wire [`KP_REC_W-1:0] rec_data,

    // Drops
    input wire [`KP_NUM_CH-1:0] rob_drop,
    input wire [           7:0] ring_drop_items,

    // Alarm interrupt, one pulse per firing
    output wire irq_alarm,

    // Register port
    input  wire                      s_reg_valid,
    input  wire                      s_reg_write,
    input  wire [`KP_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [              31:0] s_reg_wdata,
    output wire                      s_reg_ready,
    output wire [              31:0] s_reg_rdata,
    output wire                      s_reg_error
);

  localparam NUM_CH = `KP_NUM_CH;
  localparam REASON_W = `KP_REASON_W;


  // Counts of a channel, in register order from GAMMA
  localparam NUM_CLASS_COUNTS = 5;
  localparam COUNT_VETOED = 4;
  localparam RECOVERED_FIRST = NUM_CH * NUM_CLASS_COUNTS + `KP_REASON_W + 1;
  localparam LED_FIRST = RECOVERED_FIRST + NUM_CH;
  localparam NUM_STEP_COUNTS = LED_FIRST + NUM_CH;
  localparam NUM_CLASS_BITS = NUM_CH * NUM_CLASS_COUNTS * COUNT_W;

  // Global register words of the rate page
  localparam [5:0] WORD_LATCHES = 6'h00;
  localparam [5:0] WORD_SEQUENCE = 6'h01;
  localparam [5:0] WORD_ELAPSED_LO = 6'h02;
  localparam [5:0] WORD_ELAPSED_HI = 6'h03;
  localparam [5:0] WORD_ROB_DROPS = 6'h04;
  localparam [5:0] WORD_RING_DROPS = 6'h05;
  localparam [5:0] WORD_ALARM_WINDOW = 6'h08;
  localparam [5:0] WORD_ALARM_THRESHOLD = 6'h09;
  localparam [5:0] WORD_ALARM_STATUS = 6'h0A;
  localparam [5:0] WORD_REASON = 6'h10;
  localparam [5:0] WORD_RECOVERED = 6'h20;
  localparam [5:0] WORD_LED = 6'h30;

  // Channel page words
  localparam [2:0] WORD_LIVE_LO = 3'd0;
  localparam [2:0] WORD_DEAD_LO = 3'd1;
  localparam [2:0] WORD_LIVE_DEAD_HI = 3'd2;

  // Input stage
  reg                                   valid_reg;
  reg                                   latch_reg;
  reg     [NUM_CH*NUM_CLASS_COUNTS-1:0] class_inc_reg;
  reg     [               REASON_W-1:0] reason_inc_reg;
  reg                                   record_reg;
  reg                                   neutron_reg;
  reg                                   rob_drop_reg;
  reg     [                 NUM_CH-1:0] recovered_inc_reg;
  reg     [                 NUM_CH-1:0] led_inc_reg;

  wire                                  handover = rec_valid && rec_ready;
  wire    [           `KP_CH_IDX_W-1:0] rec_channel = rec_data[`KP_REC_CH_LSB+:`KP_CH_IDX_W];
  wire    [            `KP_CLASS_W-1:0] rec_class = rec_data[`KP_REC_CLASS_LSB+:`KP_CLASS_W];
  wire                                  rec_veto = rec_data[`KP_REC_VETO];
  wire    [               REASON_W-1:0] rec_reasons = rec_data[`KP_REC_REASON_LSB+:REASON_W];
  wire                                  rec_recovered = rec_data[`KP_REC_RECOVERED];
  wire                                  rec_led = rec_data[`KP_REC_LED];
  reg     [       NUM_CLASS_COUNTS-1:0] rec_count_sel;
  reg     [NUM_CH*NUM_CLASS_COUNTS-1:0] class_inc;
  reg     [                 NUM_CH-1:0] recovered_inc;
  reg     [                 NUM_CH-1:0] led_inc;
  integer                               ch;

  always @(*) begin
    rec_count_sel = {NUM_CLASS_COUNTS{1'b0}};
    if (rec_veto) begin
      rec_count_sel[COUNT_VETOED] = 1'b1;
    end else begin
      rec_count_sel[{1'b0, rec_class}] = 1'b1;
    end
    class_inc = {(NUM_CH * NUM_CLASS_COUNTS) {1'b0}};
    recovered_inc = {NUM_CH{1'b0}};
    led_inc = {NUM_CH{1'b0}};
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
      if (handover && (rec_channel == ch[`KP_CH_IDX_W-1:0])) begin
        class_inc[ch*NUM_CLASS_COUNTS+:NUM_CLASS_COUNTS] = rec_count_sel;
        recovered_inc[ch] = rec_recovered;
        led_inc[ch] = rec_led;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg         <= 1'b0;
      latch_reg         <= 1'b0;
      class_inc_reg     <= {(NUM_CH * NUM_CLASS_COUNTS) {1'b0}};
      reason_inc_reg    <= {REASON_W{1'b0}};
      record_reg        <= 1'b0;
      neutron_reg       <= 1'b0;
      rob_drop_reg      <= 1'b0;
      recovered_inc_reg <= {NUM_CH{1'b0}};
      led_inc_reg       <= {NUM_CH{1'b0}};
    end else begin
      valid_reg         <= 1'b1;
      latch_reg         <= pps_pulse;
      class_inc_reg     <= class_inc;
      reason_inc_reg    <= handover ? rec_reasons : {REASON_W{1'b0}};
      record_reg        <= handover;
      neutron_reg       <= handover && !rec_veto && (rec_class == `KP_CLASS_NEUTRON);
      rob_drop_reg      <= |rob_drop;
      recovered_inc_reg <= recovered_inc;
      led_inc_reg       <= led_inc;
    end
  end

  // Elapsed, live and dead
  wire [                         TIME_W-1:0] elapsed_latched;
  wire [                         TIME_W-1:0] elapsed_running;
  wire [                  NUM_CH*TIME_W-1:0] live_latched;
  wire [                  NUM_CH*TIME_W-1:0] live_running;
  wire [                  NUM_CH*TIME_W-1:0] dead_latched;
  wire [                  NUM_CH*TIME_W-1:0] dead_running;
  wire [NUM_CH*NUM_CLASS_COUNTS*COUNT_W-1:0] class_latched;
  wire [               REASON_W*COUNT_W-1:0] reason_latched;
  wire [                        COUNT_W-1:0] rob_drops_latched;
  wire [                        COUNT_W-1:0] ring_drops_latched;
  wire [                 NUM_CH*COUNT_W-1:0] recovered_latched;
  wire [                 NUM_CH*COUNT_W-1:0] led_latched;
  wire [                NUM_STEP_COUNTS-1:0] step_inc;
  wire [        NUM_STEP_COUNTS*COUNT_W-1:0] step_latched;

  kp_rate_counter #(
      .WIDTH   (TIME_W),
      .SATURATE(0)
  ) u_elapsed (
      .clk    (clk),
      .rst_n  (rst_n),
      .inc    (valid_reg),
      .latch  (latch_reg),
      .running(elapsed_running),
      .latched(elapsed_latched)
  );

  genvar index;
  generate
    for (index = 0; index < NUM_CH; index = index + 1) begin : g_channel
      kp_rate_counter #(
          .WIDTH   (TIME_W),
          .SATURATE(0)
      ) u_live (
          .clk    (clk),
          .rst_n  (rst_n),
          .inc    (valid_reg && ch_live[index]),
          .latch  (latch_reg),
          .running(live_running[index*TIME_W+:TIME_W]),
          .latched(live_latched[index*TIME_W+:TIME_W])
      );

      kp_rate_counter #(
          .WIDTH   (TIME_W),
          .SATURATE(0)
      ) u_dead (
          .clk    (clk),
          .rst_n  (rst_n),
          .inc    (valid_reg && !ch_live[index]),
          .latch  (latch_reg),
          .running(dead_running[index*TIME_W+:TIME_W]),
          .latched(dead_latched[index*TIME_W+:TIME_W])
      );
    end

    // Single-step counts: class and veto per channel, reasons, reorder-buffer
    // drops, recovered and LED events per channel
    for (index = 0; index < NUM_STEP_COUNTS; index = index + 1) begin : g_count
      wire [COUNT_W-1:0] unused_running;

      kp_rate_counter #(
          .WIDTH(COUNT_W)
      ) u_count (
          .clk    (clk),
          .rst_n  (rst_n),
          .inc    (step_inc[index]),
          .latch  (latch_reg),
          .running(unused_running),
          .latched(step_latched[index*COUNT_W+:COUNT_W])
      );
    end
  endgenerate

  assign step_inc = {led_inc_reg, recovered_inc_reg, rob_drop_reg, reason_inc_reg, class_inc_reg};
  assign class_latched = step_latched[0+:NUM_CLASS_BITS];
  assign reason_latched = step_latched[NUM_CLASS_BITS+:REASON_W*COUNT_W];
  assign rob_drops_latched = step_latched[NUM_CLASS_BITS+REASON_W*COUNT_W+:COUNT_W];
  assign recovered_latched = step_latched[RECOVERED_FIRST*COUNT_W+:NUM_CH*COUNT_W];
  assign led_latched = step_latched[LED_FIRST*COUNT_W+:NUM_CH*COUNT_W];

  wire [COUNT_W-1:0] unused_ring_running;

  // The ring's drop count is registered inside the DMA unit, so it is
  // already aligned with the input stage
  kp_rate_counter #(
      .WIDTH(COUNT_W),
      .INC_W(8)
  ) u_ring_drops (
      .clk    (clk),
      .rst_n  (rst_n),
      .inc    (ring_drop_items),
      .latch  (latch_reg),
      .running(unused_ring_running),
      .latched(ring_drops_latched)
  );

  // Latches and the sequence boundary
  reg [31:0] latches_reg;
  reg [15:0] sequence_reg;
  reg [15:0] sequence_latched_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      latches_reg          <= 32'd0;
      sequence_reg         <= 16'd0;
      sequence_latched_reg <= 16'd0;
    end else begin
      sequence_reg <= sequence_reg + {15'd0, record_reg};
      if (latch_reg) begin
        latches_reg          <= latches_reg + 32'd1;
        sequence_latched_reg <= sequence_reg;
      end
    end
  end

  // Register access: decide and read at the first edge, answer at the next
  reg busy_reg;
  reg [31:0] rdata_reg;
  reg error_reg;
  reg [31:0] read_value;
  wire in_channel_page = (s_reg_addr[11:10] == 2'b00) && !s_reg_addr[5];
  wire in_rate_page = (s_reg_addr[11:8] == 4'h4);
  wire [`KP_CH_IDX_W-1:0] reg_channel = s_reg_addr[9:6];
  wire [2:0] channel_word = s_reg_addr[4:2];
  wire [5:0] rate_word = s_reg_addr[7:2];
  wire access_done = s_reg_valid && busy_reg;
  wire unused_fields = &{1'b0, rec_data, s_reg_addr};
  wire reg_write = access_done && s_reg_write && !error_reg;
  wire rate_write = reg_write && in_rate_page;

  // Alarm registers
  reg [31:0] alarm_window_reg;
  reg [31:0] alarm_before_last_reg;
  reg alarm_single_reg;
  reg [31:0] alarm_threshold_reg;
  reg alarm_start_reg;
  reg alarm_wrap_reg;
  reg [31:0] alarm_budget_reg;
  reg alarm_status_reg;
  reg alarm_irq_reg;
  wire [31:0] alarm_phase;
  wire [31:0] unused_alarm_latched;
  wire alarm_on = (alarm_window_reg != 32'd0) && (alarm_threshold_reg != 32'd0);
  wire alarm_window_write = rate_write && (rate_word == WORD_ALARM_WINDOW);
  wire alarm_threshold_write = rate_write && (rate_word == WORD_ALARM_THRESHOLD);
  wire alarm_restart = alarm_window_write || alarm_threshold_write;
  wire alarm_zero = alarm_restart || alarm_wrap_reg;
  wire [31:0] alarm_budget = alarm_start_reg ? alarm_threshold_reg : alarm_budget_reg;
  wire alarm_fire = alarm_on && neutron_reg && (alarm_budget == 32'd1);
  wire alarm_clear = rate_write && (rate_word == WORD_ALARM_STATUS) && s_reg_wdata[0];

  // Window phase, restarted at 0 by its latch input
  kp_rate_counter #(
      .WIDTH   (32),
      .SATURATE(0)
  ) u_alarm_phase (
      .clk    (clk),
      .rst_n  (rst_n),
      .inc    (!alarm_zero),
      .latch  (alarm_zero),
      .running(alarm_phase),
      .latched(unused_alarm_latched)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      alarm_window_reg      <= 32'd0;
      alarm_before_last_reg <= 32'hFFFF_FFFE;
      alarm_single_reg      <= 1'b0;
      alarm_threshold_reg   <= 32'd0;
      alarm_start_reg       <= 1'b1;
      alarm_wrap_reg        <= 1'b0;
      alarm_budget_reg      <= 32'd0;
      alarm_status_reg      <= 1'b0;
      alarm_irq_reg         <= 1'b0;
    end else begin
      if (alarm_window_write) begin
        alarm_window_reg      <= s_reg_wdata;
        alarm_before_last_reg <= s_reg_wdata - 32'd2;
        alarm_single_reg      <= s_reg_wdata == 32'd1;
      end
      if (alarm_threshold_write) begin
        alarm_threshold_reg <= s_reg_wdata;
      end

      // The record of the restart edge is the first of the new window. The
      // wrap flag is compared one edge ahead, so that no wide compare sits
      // in front of the phase count.
      alarm_start_reg <= alarm_zero;
      if (alarm_window_write) begin
        alarm_wrap_reg <= s_reg_wdata == 32'd1;
      end else if (alarm_zero) begin
        alarm_wrap_reg <= alarm_single_reg;
      end else begin
        alarm_wrap_reg <= alarm_phase == alarm_before_last_reg;
      end
      if (neutron_reg && (alarm_budget != 32'd0)) begin
        alarm_budget_reg <= alarm_budget - 32'd1;
      end else begin
        alarm_budget_reg <= alarm_budget;
      end

      alarm_status_reg <= (alarm_status_reg && !alarm_clear) || alarm_fire;
      alarm_irq_reg    <= alarm_fire;
    end
  end

  assign irq_alarm = alarm_irq_reg;

  // Read data, every count widened to its register
  wire [NUM_CH*NUM_CLASS_COUNTS*32-1:0] class_words;
  wire [REASON_W*32-1:0] reason_words;
  wire [NUM_CH*32-1:0] recovered_words;
  wire [NUM_CH*32-1:0] led_words;
  wire [31:0] rob_drops_word;
  wire [31:0] ring_drops_word;
  wire [47:0] elapsed_word;
  wire [NUM_CH*48-1:0] live_words;
  wire [NUM_CH*48-1:0] dead_words;

  function automatic [31:0] widen_count(input reg [COUNT_W-1:0] value);
    begin
      widen_count = 32'd0;
      widen_count[COUNT_W-1:0] = value;
    end
  endfunction

  function automatic [47:0] widen_time(input reg [TIME_W-1:0] value);
    begin
      widen_time = 48'd0;
      widen_time[TIME_W-1:0] = value;
    end
  endfunction

  generate
    for (index = 0; index < NUM_CH * NUM_CLASS_COUNTS; index = index + 1) begin : g_class_word
      assign class_words[index*32+:32] = widen_count(class_latched[index*COUNT_W+:COUNT_W]);
    end
    for (index = 0; index < REASON_W; index = index + 1) begin : g_reason_word
      assign reason_words[index*32+:32] = widen_count(reason_latched[index*COUNT_W+:COUNT_W]);
    end
    for (index = 0; index < NUM_CH; index = index + 1) begin : g_channel_count_word
      assign recovered_words[index*32+:32] = widen_count(recovered_latched[index*COUNT_W+:COUNT_W]);
      assign led_words[index*32+:32] = widen_count(led_latched[index*COUNT_W+:COUNT_W]);
    end
    for (index = 0; index < NUM_CH; index = index + 1) begin : g_time_word
      assign live_words[index*48+:48] = widen_time(live_latched[index*TIME_W+:TIME_W]);
      assign dead_words[index*48+:48] = widen_time(dead_latched[index*TIME_W+:TIME_W]);
    end
  endgenerate

  assign rob_drops_word = widen_count(rob_drops_latched);
  assign ring_drops_word = widen_count(ring_drops_latched);
  assign elapsed_word = widen_time(elapsed_latched);

  wire [47:0] live_word = live_words[reg_channel*48+:48];
  wire [47:0] dead_word = dead_words[reg_channel*48+:48];
  wire [NUM_CLASS_COUNTS*32-1:0] class_row =
      class_words[reg_channel*NUM_CLASS_COUNTS*32+:NUM_CLASS_COUNTS*32];

  // Reasons and the per-channel counts padded to sixteen words, so that the
  // page's word index selects. A zero-width pad is not legal, so a full set of
  // channels takes the counts as they are.
  wire [16*32-1:0] reason_table = {{((16 - REASON_W) * 32) {1'b0}}, reason_words};
  wire [16*32-1:0] recovered_table;
  wire [16*32-1:0] led_table;

  generate
    if (NUM_CH < 16) begin : g_channel_pad
      assign recovered_table = {{((16 - NUM_CH) * 32) {1'b0}}, recovered_words};
      assign led_table = {{((16 - NUM_CH) * 32) {1'b0}}, led_words};
    end else begin : g_channel_full
      assign recovered_table = recovered_words;
      assign led_table = led_words;
    end
  endgenerate

  always @(*) begin
    read_value = 32'd0;
    if (in_channel_page) begin
      case (channel_word)
        WORD_LIVE_LO: read_value = live_word[31:0];
        WORD_DEAD_LO: read_value = dead_word[31:0];
        WORD_LIVE_DEAD_HI: read_value = {dead_word[47:32], live_word[47:32]};
        3'd3: read_value = class_row[0+:32];
        3'd4: read_value = class_row[32+:32];
        3'd5: read_value = class_row[64+:32];
        3'd6: read_value = class_row[96+:32];
        default: read_value = class_row[128+:32];
      endcase
    end else if (rate_word[5:4] == WORD_REASON[5:4]) begin
      read_value = reason_table[rate_word[3:0]*32+:32];
    end else if (rate_word[5:4] == WORD_RECOVERED[5:4]) begin
      read_value = recovered_table[rate_word[3:0]*32+:32];
    end else if (rate_word[5:4] == WORD_LED[5:4]) begin
      read_value = led_table[rate_word[3:0]*32+:32];
    end else begin
      case (rate_word)
        WORD_LATCHES: read_value = latches_reg;
        WORD_SEQUENCE: read_value = {16'd0, sequence_latched_reg};
        WORD_ELAPSED_LO: read_value = elapsed_word[31:0];
        WORD_ELAPSED_HI: read_value = {16'd0, elapsed_word[47:32]};
        WORD_ROB_DROPS: read_value = rob_drops_word;
        WORD_RING_DROPS: read_value = ring_drops_word;
        WORD_ALARM_WINDOW: read_value = alarm_window_reg;
        WORD_ALARM_THRESHOLD: read_value = alarm_threshold_reg;
        WORD_ALARM_STATUS: read_value = {31'd0, alarm_status_reg};
        default: read_value = 32'd0;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg  <= 1'b0;
      rdata_reg <= 32'd0;
      error_reg <= 1'b0;
    end else if (access_done) begin
      busy_reg <= 1'b0;
    end else if (s_reg_valid) begin
      busy_reg  <= 1'b1;
      error_reg <= !(in_channel_page || in_rate_page);
      rdata_reg <= (in_channel_page || in_rate_page) ? read_value : 32'd0;
    end
  end

  assign s_reg_ready = busy_reg;
  assign s_reg_rdata = (busy_reg && !s_reg_write) ? rdata_reg : 32'd0;
  assign s_reg_error = busy_reg && error_reg;

endmodule
