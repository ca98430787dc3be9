// LED pulser, LED windows, gain tracking and the LED register page
//
// A fire restarts one count of edges since the fire, and every later step of
// it is an equality on that count: the pulse end, the dead level of the
// window and, eight edges behind it, the window level that the slot triggers
// see. The window's triggers and busy flags are gathered per channel and
// judged once the level falls. Block ends queue their channels for the shared
// update engine, which serves the lowest pending channel once the fire is
// 4,096 edges old and writes its gain exactly 96 edges after the start.
`include "kp_defs.vh"

module kp_led #(
    parameter NUM_CH = `KP_NUM_CH
) (
    input wire clk,
    input wire rst_n,

    // Pulser
    output wire                  led_fire,
    input  wire [`KP_TIME_W-1:0] time_now,
    input  wire                  run,
    input  wire                  slot_held,

    // Window
    output wire [  NUM_CH-1:0] led_window,
    input  wire [2*NUM_CH-1:0] slot_trigger,
    output wire [  NUM_CH-1:0] led_dead,
    input  wire [  NUM_CH-1:0] ch_inside,

    // Gains
    output wire [NUM_CH*`KP_GAIN_W-1:0] gain,
    output wire                         scale,

    // Admission tap
    input wire                       adm_valid,
    input wire [ $clog2(NUM_CH)-1:0] adm_channel,
    input wire                       adm_led,
    input wire [`KP_LED_REASONS-1:0] adm_reasons,
    input wire                       adm_recovered,
    input wire [               31:0] adm_total,

    // Alarm interrupt, a level
    output wire irq_led,

    // Register port
    input  wire                      s_reg_valid,
    input  wire                      s_reg_write,
    input  wire [`KP_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [              31:0] s_reg_wdata,
    output wire                      s_reg_ready,
    output wire [              31:0] s_reg_rdata,
    output wire                      s_reg_error
);

  localparam CH_W = $clog2(NUM_CH);
  localparam PER_CH = `KP_SLOTS_PER_CH;
  localparam TIME_W = `KP_TIME_W;
  localparam GAIN_W = `KP_GAIN_W;
  localparam WIDTH_W = 8;
  localparam DELAY_W = 11;
  localparam WINDOW_W = 8;
  localparam AVG_W = 4;
  localparam SMOOTH_W = 3;
  localparam LIMIT_W = `KP_LED_COUNT_W;
  localparam AGE_W = 14;
  localparam EDGE_W = 12;
  localparam WORD_W = 32;
  localparam WINDOW_LAG = `KP_TAKE_LAG - `KP_LIVE_LAG;
  localparam [AGE_W-1:0] AGE_FAR = `KP_LED_MIN_GAP;
  localparam [AGE_W-1:0] AGE_ONE = 1;
  localparam [AGE_W-1:0] AGE_SERVICE = `KP_LED_SERVICE;
  localparam [EDGE_W-1:0] DEAD_LAG = `KP_LIVE_LAG;
  localparam [WORD_W-1:0] PERIOD_MIN = `KP_LED_MIN_GAP;
  localparam [WORD_W-1:0] PERIOD_MAX = {WORD_W{1'b1}};
  localparam [3:0] AVG_MAX = `KP_LED_AVG_MAX;

  // Global words of the page
  localparam [5:0] WORD_CTRL = 6'd0;
  localparam [5:0] WORD_FIRE = 6'd1;
  localparam [5:0] WORD_PERIOD = 6'd2;
  localparam [5:0] WORD_WIDTH = 6'd3;
  localparam [5:0] WORD_DELAY = 6'd4;
  localparam [5:0] WORD_WINDOW = 6'd5;
  localparam [5:0] WORD_MASK = 6'd6;
  localparam [5:0] WORD_AVG = 6'd7;
  localparam [5:0] WORD_SMOOTH = 6'd8;
  localparam [5:0] WORD_LOW = 6'd9;
  localparam [5:0] WORD_HIGH = 6'd10;
  localparam [5:0] WORD_GAIN_MIN = 6'd11;
  localparam [5:0] WORD_GAIN_MAX = 6'd12;
  localparam [5:0] WORD_MISS_LIMIT = 6'd13;
  localparam [5:0] WORD_FIRES = 6'd14;
  localparam [5:0] WORD_TIME_LO = 6'd15;
  localparam [5:0] WORD_TIME_HI = 6'd16;
  localparam [5:0] WORD_ALARM_MISS = 6'd17;
  localparam [5:0] WORD_ALARM_RANGE = 6'd18;
  localparam [5:0] WORD_STATUS = 6'd19;

  // Channel words
  localparam [2:0] WORD_GAIN = 3'd0;
  localparam [2:0] WORD_REF = 3'd1;
  localparam [2:0] WORD_MEAN = 3'd2;
  localparam [2:0] WORD_MISS = 3'd3;
  localparam [2:0] WORD_BUSY = 3'd4;
  localparam [2:0] WORD_OUTLIER = 3'd5;
  localparam [2:0] WORD_RUN = 3'd6;
  localparam [2:0] WORD_BLOCK = 3'd7;

  localparam [6:0] FIRST_CHANNEL_PAGE = 7'd8;
  localparam [`KP_REG_ADDR_W-1:0] LED_BASE = `KP_ADDR_LED;
  localparam CTRL_ENABLE = 0;
  localparam CTRL_TRACK = 1;
  localparam CTRL_SCALE = 2;
  localparam STATUS_BUSY = 16;

  integer index;

  // Address decode
  wire [6:0] page = s_reg_addr[11:5];
  wire [6:0] channel_page = page - FIRST_CHANNEL_PAGE;
  wire in_region = s_reg_addr[`KP_REG_ADDR_W-1:12] == LED_BASE[`KP_REG_ADDR_W-1:12];
  wire in_global = page < FIRST_CHANNEL_PAGE;
  wire in_channel = !in_global && (channel_page < NUM_CH);
  wire [5:0] global_word = s_reg_addr[7:2];
  wire [2:0] channel_word = s_reg_addr[4:2];
  wire [CH_W-1:0] reg_channel = channel_page[CH_W-1:0];
  wire unused_addr = &{1'b0, s_reg_addr[1:0], channel_page};

  // Register port, answered at the edge after the request. Refusals that
  // depend on the time of the fire or on the run are judged in the answering
  // cycle, because they belong to the completing edge.
  reg port_busy_reg;
  reg error_reg;
  wire access_done = s_reg_valid && port_busy_reg;
  wire global_access = in_region && in_global;
  wire channel_access = in_region && in_channel;
  reg enable_reg;
  reg track_reg;
  reg scale_reg;
  reg [AGE_W-1:0] age_reg;
  wire        fire_refused = s_reg_write && global_access && (global_word == WORD_FIRE) &&
      s_reg_wdata[0] && (age_reg < AGE_FAR);
  wire        scale_refused = s_reg_write && global_access && (global_word == WORD_CTRL) &&
      (s_reg_wdata[CTRL_SCALE] != scale_reg) && (run || slot_held);
  wire refused = error_reg || fire_refused || scale_refused;
  wire reg_write = access_done && s_reg_write && !refused;
  wire global_write = reg_write && global_access;
  wire channel_write = reg_write && channel_access;
  reg request_error;

  always @(*) begin
    request_error = !(global_access || channel_access);
    if (s_reg_write && global_access) begin
      case (global_word)
        WORD_PERIOD: request_error = s_reg_wdata < PERIOD_MIN;
        WORD_WIDTH: request_error = s_reg_wdata[WIDTH_W-1:0] == {WIDTH_W{1'b0}};
        WORD_WINDOW: request_error = s_reg_wdata[WINDOW_W-1:0] == {WINDOW_W{1'b0}};
        WORD_AVG: request_error = s_reg_wdata[AVG_W-1:0] > AVG_MAX;
        default: request_error = 1'b0;
      endcase
    end
    if (s_reg_write && channel_access && (channel_word == WORD_GAIN)) begin
      request_error = track_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      port_busy_reg <= 1'b0;
      error_reg     <= 1'b0;
    end else if (access_done) begin
      port_busy_reg <= 1'b0;
    end else if (s_reg_valid) begin
      port_busy_reg <= 1'b1;
      error_reg     <= request_error;
    end
  end

  // Settings
  reg  [  WORD_W-1:0] period_reg;
  reg  [ WIDTH_W-1:0] width_reg;
  reg  [ DELAY_W-1:0] delay_reg;
  reg  [WINDOW_W-1:0] window_reg;
  reg  [  NUM_CH-1:0] mask_reg;
  reg  [   AVG_W-1:0] avg_reg;
  reg  [SMOOTH_W-1:0] smooth_reg;
  reg  [  WORD_W-1:0] low_reg;
  reg  [  WORD_W-1:0] high_reg;
  reg  [  GAIN_W-1:0] gain_min_reg;
  reg  [  GAIN_W-1:0] gain_max_reg;
  reg  [ LIMIT_W-1:0] miss_limit_reg;
  wire                ctrl_write = global_write && (global_word == WORD_CTRL);
  wire [  WORD_W-1:0] low_next;
  wire [  WORD_W-1:0] high_next;
  wire [   AVG_W-1:0] avg_next;
  wire                enable_rise = ctrl_write && s_reg_wdata[CTRL_ENABLE] && !enable_reg;
  wire                track_fall = ctrl_write && !s_reg_wdata[CTRL_TRACK] && track_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg     <= 1'b0;
      track_reg      <= 1'b0;
      scale_reg      <= 1'b0;
      period_reg     <= PERIOD_MIN;
      width_reg      <= {{(WIDTH_W - 1) {1'b0}}, 1'b1};
      delay_reg      <= {DELAY_W{1'b0}};
      window_reg     <= {{(WINDOW_W - 1) {1'b0}}, 1'b1};
      mask_reg       <= {NUM_CH{1'b0}};
      avg_reg        <= {AVG_W{1'b0}};
      smooth_reg     <= {SMOOTH_W{1'b0}};
      low_reg        <= {WORD_W{1'b0}};
      high_reg       <= {1'b0, {(WORD_W - 1) {1'b1}}};
      gain_min_reg   <= {GAIN_W{1'b0}};
      gain_max_reg   <= {GAIN_W{1'b1}};
      miss_limit_reg <= {LIMIT_W{1'b0}};
    end else if (global_write) begin
      case (global_word)
        WORD_CTRL: begin
          enable_reg <= s_reg_wdata[CTRL_ENABLE];
          track_reg  <= s_reg_wdata[CTRL_TRACK];
          scale_reg  <= s_reg_wdata[CTRL_SCALE];
        end
        WORD_PERIOD: period_reg <= s_reg_wdata;
        WORD_WIDTH: width_reg <= s_reg_wdata[WIDTH_W-1:0];
        WORD_DELAY: delay_reg <= s_reg_wdata[DELAY_W-1:0];
        WORD_WINDOW: window_reg <= s_reg_wdata[WINDOW_W-1:0];
        WORD_MASK: mask_reg <= s_reg_wdata[NUM_CH-1:0];
        WORD_AVG: avg_reg <= s_reg_wdata[AVG_W-1:0];
        WORD_SMOOTH: smooth_reg <= s_reg_wdata[SMOOTH_W-1:0];
        WORD_LOW: low_reg <= s_reg_wdata;
        WORD_HIGH: high_reg <= s_reg_wdata;
        WORD_GAIN_MIN: gain_min_reg <= s_reg_wdata[GAIN_W-1:0];
        WORD_GAIN_MAX: gain_max_reg <= s_reg_wdata[GAIN_W-1:0];
        WORD_MISS_LIMIT: miss_limit_reg <= s_reg_wdata[LIMIT_W-1:0];
        default: ;
      endcase
    end
  end

  // The tap judges its events with these as they stand after the next edge
  assign low_next  = (global_write && (global_word == WORD_LOW)) ? s_reg_wdata : low_reg;
  assign high_next = (global_write && (global_word == WORD_HIGH)) ? s_reg_wdata : high_reg;
  assign avg_next  = (global_write && (global_word == WORD_AVG)) ? s_reg_wdata[AVG_W-1:0] : avg_reg;

  // Fires. The period count restarts at a fire and when ENABLE is set, and
  // the age of the last fire saturates at the minimum gap, which is also its
  // value after reset, so that a command is taken from the first cycle.
  reg  [WORD_W-1:0] since_start_reg;
  wire              periodic_due = enable_reg && (since_start_reg >= period_reg);
  wire              command = global_write && (global_word == WORD_FIRE) && s_reg_wdata[0];
  wire              fire = periodic_due || command;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_start_reg <= {WORD_W{1'b0}};
      age_reg         <= AGE_FAR;
    end else begin
      if (fire || enable_rise) begin
        since_start_reg <= 32'd1;
      end else if (since_start_reg != PERIOD_MAX) begin
        since_start_reg <= since_start_reg + 32'd1;
      end
      if (fire) begin
        age_reg <= AGE_ONE;
      end else if (age_reg < AGE_FAR) begin
        age_reg <= age_reg + AGE_ONE;
      end
    end
  end

  // Fire record
  reg [WORD_W-1:0] fires_reg;
  reg [TIME_W-1:0] fire_time_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fires_reg     <= {WORD_W{1'b0}};
      fire_time_reg <= {TIME_W{1'b0}};
    end else if (fire) begin
      fires_reg     <= fires_reg + 32'd1;
      fire_time_reg <= time_now;
    end
  end

  // Pulse and window levels. The dead level covers indices n in cycle
  // (n+3, n+4], beside the channels' live bits, and the window level the same
  // indices seven cycles later, in cycle (n+10, n+11], beside the slot
  // triggers. The verdict comes one edge after the window level falls.
  reg  [ WIDTH_W-1:0] width_fire_reg;
  reg  [  EDGE_W-1:0] dead_open_reg;
  reg  [  EDGE_W-1:0] dead_close_reg;
  reg  [  NUM_CH-1:0] mask_fire_reg;
  reg                 pulse_reg;
  reg                 dead_reg;
  reg  [WINDOW_LAG:0] lag_reg;
  wire                window_level = lag_reg[WINDOW_LAG-1];
  wire                verdict = lag_reg[WINDOW_LAG] && !window_level;
  wire [  EDGE_W-1:0] dead_open = {1'b0, delay_reg} + DEAD_LAG;
  wire [  EDGE_W-1:0] dead_close = dead_open + {{(EDGE_W - WINDOW_W) {1'b0}}, window_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      width_fire_reg <= {WIDTH_W{1'b0}};
      dead_open_reg  <= {EDGE_W{1'b0}};
      dead_close_reg <= {EDGE_W{1'b0}};
      mask_fire_reg  <= {NUM_CH{1'b0}};
      pulse_reg      <= 1'b0;
      dead_reg       <= 1'b0;
      lag_reg        <= {(WINDOW_LAG + 1) {1'b0}};
    end else begin
      if (fire) begin
        width_fire_reg <= width_reg;
        dead_open_reg  <= dead_open;
        dead_close_reg <= dead_close;
        mask_fire_reg  <= mask_reg;
      end
      if (fire) begin
        pulse_reg <= 1'b1;
      end else if (age_reg == {{(AGE_W - WIDTH_W) {1'b0}}, width_fire_reg}) begin
        pulse_reg <= 1'b0;
      end
      if (age_reg == {{(AGE_W - EDGE_W) {1'b0}}, dead_open_reg}) begin
        dead_reg <= 1'b1;
      end else if (age_reg == {{(AGE_W - EDGE_W) {1'b0}}, dead_close_reg}) begin
        dead_reg <= 1'b0;
      end
      lag_reg <= {lag_reg[WINDOW_LAG-1:0], dead_reg};
    end
  end

  assign led_fire   = pulse_reg;
  assign led_window = mask_fire_reg & {NUM_CH{window_level}};
  assign led_dead   = mask_fire_reg & {NUM_CH{dead_reg}};

  // LED triggers and busy channels of the window
  reg  [NUM_CH-1:0] seen_reg;
  reg  [NUM_CH-1:0] inside_reg;
  reg  [NUM_CH-1:0] channel_trigger;
  wire [NUM_CH-1:0] fire_miss = {NUM_CH{verdict}} & mask_fire_reg & ~seen_reg & ~inside_reg;
  wire [NUM_CH-1:0] fire_busy = {NUM_CH{verdict}} & mask_fire_reg & ~seen_reg & inside_reg;

  always @(*) begin
    for (index = 0; index < NUM_CH; index = index + 1) begin
      channel_trigger[index] = |slot_trigger[index*PER_CH+:PER_CH];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_reg   <= {NUM_CH{1'b0}};
      inside_reg <= {NUM_CH{1'b0}};
    end else if (fire) begin
      seen_reg   <= {NUM_CH{1'b0}};
      inside_reg <= {NUM_CH{1'b0}};
    end else begin
      seen_reg   <= seen_reg | (channel_trigger & led_window);
      inside_reg <= inside_reg | (ch_inside & led_dead);
    end
  end

  // Channel references
  reg [WORD_W-1:0] ref_reg[0:NUM_CH-1];
  reg [NUM_CH-1:0] ref_nonzero;
  wire ref_write = channel_write && (channel_word == WORD_REF);

  always @(posedge clk) begin
    if (!rst_n) begin
      for (index = 0; index < NUM_CH; index = index + 1) begin
        ref_reg[index] <= {WORD_W{1'b0}};
      end
    end else if (ref_write) begin
      ref_reg[reg_channel] <= s_reg_wdata;
    end
  end

  always @(*) begin
    for (index = 0; index < NUM_CH; index = index + 1) begin
      ref_nonzero[index] = ref_reg[index] != {WORD_W{1'b0}};
    end
  end

  // Sums, blocks, runs and alarms
  wire [   NUM_CH-1:0] pending;
  wire [   NUM_CH-1:0] miss_alarm;
  wire [NUM_CH*32-1:0] means;
  wire [NUM_CH*16-1:0] miss_counts;
  wire [NUM_CH*16-1:0] busy_counts;
  wire [NUM_CH*16-1:0] outlier_counts;
  wire [NUM_CH*16-1:0] runs;
  wire [NUM_CH*11-1:0] blocks;
  wire [   NUM_CH-1:0] miss_clear;
  wire [   NUM_CH-1:0] pending_clear;
  wire [   NUM_CH-1:0] serve;

  assign miss_clear = (global_write && (global_word == WORD_ALARM_MISS)) ?
      s_reg_wdata[NUM_CH-1:0] : {NUM_CH{1'b0}};

  kp_led_track #(
      .NUM_CH(NUM_CH)
  ) u_track (
      .clk          (clk),
      .rst_n        (rst_n),
      .fire         (fire),
      .fire_miss    (fire_miss),
      .fire_busy    (fire_busy),
      .adm_valid    (adm_valid),
      .adm_channel  (adm_channel),
      .adm_led      (adm_led),
      .adm_reasons  (adm_reasons),
      .adm_recovered(adm_recovered),
      .adm_total    (adm_total),
      .led_low      (low_next),
      .led_high     (high_next),
      .led_avg      (avg_next),
      .miss_limit   (miss_limit_reg),
      .track        (track_reg && !track_fall),
      .ref_nonzero  (ref_nonzero),
      .miss_clear   (miss_clear),
      .pending_clear(pending_clear),
      .pending      (pending),
      .miss_alarm   (miss_alarm),
      .mean         (means),
      .miss_count   (miss_counts),
      .busy_count   (busy_counts),
      .outlier_count(outlier_counts),
      .run          (runs),
      .block        (blocks)
  );

  // Update queue. The lowest pending channel is served once the last fire is
  // old enough, and a TRACK clear cancels the update in flight, empties the
  // queue and holds back a start at its own edge.
  reg  [  CH_W-1:0] serve_channel;
  reg  [  CH_W-1:0] update_channel_reg;
  reg  [WORD_W-1:0] serve_mean;
  reg  [WORD_W-1:0] serve_ref;
  reg  [GAIN_W-1:0] serve_gain;
  reg  [GAIN_W-1:0] gain_reg                                                          [0:NUM_CH-1];
  wire              engine_busy;
  wire              engine_done;
  wire [GAIN_W-1:0] engine_target;
  wire [GAIN_W-1:0] engine_gain;
  wire              engine_range;
  wire              service_open = age_reg >= AGE_SERVICE;
  wire              start = !engine_busy && (|pending) && service_open && !track_fall;

  assign serve = pending & (~pending + {{(NUM_CH - 1) {1'b0}}, 1'b1});
  assign pending_clear = track_fall ? {NUM_CH{1'b1}} : (start ? serve : {NUM_CH{1'b0}});

  always @(*) begin
    serve_channel = {CH_W{1'b0}};
    serve_mean = {WORD_W{1'b0}};
    serve_ref = {WORD_W{1'b0}};
    serve_gain = {GAIN_W{1'b0}};
    for (index = 0; index < NUM_CH; index = index + 1) begin
      if (serve[index]) begin
        serve_channel = serve_channel | index[CH_W-1:0];
        serve_mean = serve_mean | means[index*32+:32];
        serve_ref = serve_ref | ref_reg[index];
        serve_gain = serve_gain | gain_reg[index];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      update_channel_reg <= {CH_W{1'b0}};
    end else if (start) begin
      update_channel_reg <= serve_channel;
    end
  end

  kp_led_engine u_engine (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .mean     (serve_mean),
      .ref_level(serve_ref),
      .gain     (serve_gain),
      .smooth   (smooth_reg),
      .gain_min (gain_min_reg),
      .gain_max (gain_max_reg),
      .cancel   (track_fall),
      .busy     (engine_busy),
      .done     (engine_done),
      .target   (engine_target),
      .new_gain (engine_gain),
      .range    (engine_range)
  );

  wire unused_target = &{1'b0, engine_target};

  // Gains and range alarms
  reg [NUM_CH-1:0] range_reg;
  wire gain_write = channel_write && (channel_word == WORD_GAIN);
  wire [NUM_CH-1:0] range_clear = (global_write && (global_word == WORD_ALARM_RANGE)) ?
      s_reg_wdata[NUM_CH-1:0] : {NUM_CH{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      range_reg <= {NUM_CH{1'b0}};
      for (index = 0; index < NUM_CH; index = index + 1) begin
        gain_reg[index] <= `KP_GAIN_ONE;
      end
    end else begin
      for (index = 0; index < NUM_CH; index = index + 1) begin
        if (engine_done && (update_channel_reg == index[CH_W-1:0])) begin
          gain_reg[index]  <= engine_gain;
          range_reg[index] <= range_reg[index] || engine_range;
        end else begin
          range_reg[index] <= range_reg[index] && !range_clear[index];
        end
      end
      if (gain_write) begin
        gain_reg[reg_channel] <= s_reg_wdata[GAIN_W-1:0];
      end
    end
  end

  genvar ch;
  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_gain
      assign gain[ch*GAIN_W+:GAIN_W] = gain_reg[ch];
    end
  endgenerate

  assign scale   = scale_reg;
  assign irq_led = (|miss_alarm) || (|range_reg);

  // Read data of the completing edge
  reg  [WORD_W-1:0] global_value;
  reg  [WORD_W-1:0] channel_value;
  wire [WORD_W-1:0] miss_word = {16'd0, miss_counts[reg_channel*16+:16]};
  wire [WORD_W-1:0] busy_word = {16'd0, busy_counts[reg_channel*16+:16]};
  wire [WORD_W-1:0] outlier_word = {16'd0, outlier_counts[reg_channel*16+:16]};
  wire [WORD_W-1:0] run_word = {16'd0, runs[reg_channel*16+:16]};
  wire [WORD_W-1:0] block_word = {21'd0, blocks[reg_channel*11+:11]};
  wire [WORD_W-1:0] gain_word = {16'd0, gain_reg[reg_channel]};
  wire [WORD_W-1:0] mask_word = widen_channels(mask_reg);
  wire [WORD_W-1:0] pending_word = widen_channels(pending);
  wire [WORD_W-1:0] miss_alarm_word = widen_channels(miss_alarm);
  wire [WORD_W-1:0] range_word = widen_channels(range_reg);

  function automatic [WORD_W-1:0] widen_channels(input reg [NUM_CH-1:0] value);
    begin
      widen_channels = {WORD_W{1'b0}};
      widen_channels[NUM_CH-1:0] = value;
    end
  endfunction

  always @(*) begin
    case (global_word)
      WORD_CTRL: global_value = {29'd0, scale_reg, track_reg, enable_reg};
      WORD_PERIOD: global_value = period_reg;
      WORD_WIDTH: global_value = {24'd0, width_reg};
      WORD_DELAY: global_value = {21'd0, delay_reg};
      WORD_WINDOW: global_value = {24'd0, window_reg};
      WORD_MASK: global_value = mask_word;
      WORD_AVG: global_value = {28'd0, avg_reg};
      WORD_SMOOTH: global_value = {29'd0, smooth_reg};
      WORD_LOW: global_value = low_reg;
      WORD_HIGH: global_value = high_reg;
      WORD_GAIN_MIN: global_value = {16'd0, gain_min_reg};
      WORD_GAIN_MAX: global_value = {16'd0, gain_max_reg};
      WORD_MISS_LIMIT: global_value = {16'd0, miss_limit_reg};
      WORD_FIRES: global_value = fires_reg;
      WORD_TIME_LO: global_value = fire_time_reg[31:0];
      WORD_TIME_HI: global_value = {16'd0, fire_time_reg[TIME_W-1:32]};
      WORD_ALARM_MISS: global_value = miss_alarm_word;
      WORD_ALARM_RANGE: global_value = range_word;
      WORD_STATUS: begin
        global_value = pending_word;
        global_value[STATUS_BUSY] = engine_busy;
      end
      default: global_value = {WORD_W{1'b0}};
    endcase
    case (channel_word)
      WORD_GAIN: channel_value = gain_word;
      WORD_REF: channel_value = ref_reg[reg_channel];
      WORD_MEAN: channel_value = means[reg_channel*32+:32];
      WORD_MISS: channel_value = miss_word;
      WORD_BUSY: channel_value = busy_word;
      WORD_OUTLIER: channel_value = outlier_word;
      WORD_RUN: channel_value = run_word;
      WORD_BLOCK: channel_value = block_word;
      default: channel_value = {WORD_W{1'b0}};
    endcase
  end

  assign s_reg_ready = port_busy_reg;
  assign s_reg_rdata = (port_busy_reg && !s_reg_write && !error_reg) ?
      (in_global ? global_value : channel_value) : {WORD_W{1'b0}};
  assign s_reg_error = port_busy_reg && refused;

endmodule
