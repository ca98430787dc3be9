// Per-channel integrators, peak and rise, and the two event slots
//
// The conditioned stream runs through a delay line of TRIG_LAG + 64 samples, so
// that the oldest sample a gate can start on leaves it in the cycle after the
// trigger arrives. From there one set of integrators walks the event sample by
// sample. Each feature is written into the event's slot with its final bit as
// soon as it is exact, and the slot closes CLOSE_LAG cycles after the event's
// last sample t + Eclose is integrated, which is when the rise time, the
// slowest of our features, is exact at the latest. The template fit reads the
// same stream beside us and is given 24 more samples after its window, so that
// it has finished too. A slot stays busy until the reorder buffer releases it.
// The raw samples ride along in the delay line, so that kp_gate_stuck can judge
// the span for stuck bits before the close.
`include "kp_defs.vh"

module kp_gate #(
    parameter TRIG_LAG = `KP_TRIG_LAG
) (
    input  wire                           clk,
    input  wire                           rst_n,
    // The channel hands over its whole configuration, of which we read a few fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       `KP_CH_CFG_W-1:0] cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [            `KP_Y_W-1:0] cond_y,
    input  wire [       `KP_SAMPLE_W-1:0] cond_x,
    input  wire                           cond_gap,
    input  wire                           cond_ovr,
    input  wire                           trig_valid,
    input  wire [         `KP_TIME_W-1:0] trig_time,
    input  wire [         `KP_FINE_W-1:0] trig_fine,
    input  wire [                    1:0] trig_flags,
    // LED window of the trigger's sample, with trig_valid
    input  wire                           trig_led,
    // Fit setting of the bank that the trigger latches, with trig_valid
    input  wire [      `KP_FIT_SET_W-1:0] trig_fit,
    output wire                           slot_free,
    output wire [                    1:0] slot_busy,
    output wire [                    1:0] slot_trigger,
    output wire [                    1:0] slot_gate_end,
    output wire [                    1:0] slot_close,
    output wire [2*`KP_NUM_GATE_FEAT-1:0] slot_final,
    output wire [  2*`KP_GATE_FEAT_W-1:0] slot_feat,
    output wire [       2*`KP_META_W-1:0] slot_meta,
    input  wire [                    1:0] slot_release,
    // Pile-up inspector and decay test: the delay-line stream before any
    // substitute, not valid where unwritten since reset, the gates it spans
    // and the inspector's reasons
    output wire [            `KP_Y_W-1:0] line_y,
    output wire                           line_valid,
    output wire [                    4:0] gate_enable,
    input  wire [     2*`KP_REASON_W-1:0] pu_reason,
    // Pile-up recovery: the substitute of the delay-line sample, the event's
    // last sample, and the slots that read the substitute
    input  wire                           sub_valid,
    input  wire [            `KP_Y_W-1:0] sub_y,
    output wire                           line_last,
    output wire [                    1:0] slot_recovered,
    // Template fit: the sample we integrate, the first sample of an event and
    // the event's slot
    output wire [            `KP_Y_W-1:0] fit_y,
    output wire                           fit_start,
    output wire                           fit_slot
);

  // Sizes
  localparam NUM_SLOTS = 2;
  localparam NUM_FEAT = `KP_NUM_GATE_FEAT;
  localparam FEAT_W = `KP_FEAT_W;
  localparam SLOT_FEAT_W = `KP_GATE_FEAT_W;
  localparam Y_W = `KP_Y_W;
  localparam SAMPLE_W = `KP_SAMPLE_W;
  localparam OFFSET_W = `KP_OFFSET_W;
  localparam REL_W = OFFSET_W + 1;
  localparam NUM_GATES = 5;
  localparam NUM_WINDOWS = NUM_GATES + 1;
  localparam PEAK_WINDOW = NUM_GATES;
  localparam WINDOW_STRIDE = 32;
  localparam END_OFS = `KP_CFG_GATE_END_OFS;
  localparam TOT_THR_W = 14;
  localparam TOT_W = 12;
  localparam PU_THR_W = `KP_PU_THR_W;
  localparam TAIL_SEL_W = 2;
  localparam REASON_W = `KP_REASON_W;
  localparam FRAC_W = `KP_FRAC_W;
  localparam NOISE_BITS_W = `KP_NOISE_BITS_W;
  localparam FIT_LEN_W = `KP_FIT_LEN_W;

  // Delay line, read at t - 64 in the trigger cycle
  localparam DELAY = TRIG_LAG + `KP_PRE_TRIGGER;
  localparam LINE_DEPTH = DELAY + 1;
  localparam LINE_ADDR_W = $clog2(LINE_DEPTH);
  localparam LINE_W = Y_W + 2 + SAMPLE_W;
  localparam LINE_LAST_INDEX = LINE_DEPTH - 1;
  localparam [LINE_ADDR_W-1:0] LINE_LAST = LINE_LAST_INDEX[LINE_ADDR_W-1:0];
  localparam [LINE_ADDR_W-1:0] LINE_ONE = 1;

  // Relative sample index of the first sample after the trigger
  localparam [REL_W-1:0] REL_PRE = `KP_PRE_TRIGGER;
  localparam [REL_W-1:0] REL_FIRST = {REL_W{1'b0}} - REL_PRE;
  localparam [REL_W-1:0] REL_ONE = 1;
  localparam [REL_W-1:0] SEARCH_SPAN = `KP_PEAK_WINDOW_MAX - 1;
  localparam [REL_W-1:0] REL_LEAD_BACK = 5;
  localparam [REL_W-1:0] REL_LEAD_LAST = {REL_W{1'b0}} - REL_LEAD_BACK;
  localparam [OFFSET_W-1:0] OFFSET_ONE = 1;
  localparam [OFFSET_W-1:0] FIT_CLOSE_EXTRA = `KP_FIT_CLOSE_LAG - 1;

  // Cycles from the integration of the last gate sample to the close
  localparam CLOSE_LAG = 5;

  genvar gate;
  genvar slot;
  genvar feature;

  // Configuration windows, as read at the trigger
  wire [OFFSET_W-1:0] cfg_start[0:NUM_WINDOWS-1];
  wire [OFFSET_W-1:0] cfg_end[0:NUM_WINDOWS-1];
  wire [NUM_WINDOWS-1:0] cfg_enable;
  wire [REL_W-1:0] cfg_peak_start;
  wire [REL_W-1:0] cfg_search_tail;
  wire cfg_tail_later;
  wire [REL_W-1:0] cfg_search_start;
  wire [NUM_FEAT-1:0] cfg_feature_enable;
  reg [REASON_W-1:0] cfg_reasons;

  generate
    for (gate = 0; gate < NUM_WINDOWS; gate = gate + 1) begin : g_cfg_window
      assign cfg_start[gate] = cfg[`KP_CFG_GATE_TOTAL+gate*WINDOW_STRIDE+:OFFSET_W];
      assign cfg_end[gate] = cfg[`KP_CFG_GATE_TOTAL+gate*WINDOW_STRIDE+END_OFS+:OFFSET_W];
      assign cfg_enable[gate] = cfg[`KP_CFG_GATE_TOTAL+gate*WINDOW_STRIDE+`KP_CFG_GATE_ENABLE_OFS];
    end
  endgenerate

  // Only the last 32 samples of the peak window are searched
  assign cfg_peak_start = {cfg_start[PEAK_WINDOW][OFFSET_W-1], cfg_start[PEAK_WINDOW]};
  assign cfg_search_tail = {cfg_end[PEAK_WINDOW][OFFSET_W-1], cfg_end[PEAK_WINDOW]} - SEARCH_SPAN;
  assign cfg_tail_later = $signed(cfg_search_tail) > $signed(cfg_peak_start);
  assign cfg_search_start = cfg_tail_later ? cfg_search_tail : cfg_peak_start;

  assign cfg_feature_enable = {
    cfg_enable[0], cfg_enable[PEAK_WINDOW], cfg_enable[PEAK_WINDOW], cfg_enable[NUM_GATES-1:0]
  };

  // Fit window and its close offset FIT_END + 24, which stay inside the 12-bit
  // offsets because FIT_END is at most 1023 with the fit on
  wire cfg_fit_on = trig_fit[`KP_FIT_SET_ENABLE];
  wire [OFFSET_W-1:0] cfg_fit_start = trig_fit[`KP_FIT_SET_START_LSB+:OFFSET_W];
  wire [OFFSET_W-1:0] cfg_fit_length = {
    {(OFFSET_W - FIT_LEN_W) {1'b0}}, trig_fit[`KP_FIT_SET_LEN_LSB+:FIT_LEN_W]
  };
  wire [OFFSET_W-1:0] cfg_fit_end = cfg_fit_start + cfg_fit_length - OFFSET_ONE;
  wire [OFFSET_W-1:0] cfg_fit_close = cfg_fit_start + cfg_fit_length + FIT_CLOSE_EXTRA;

  // Reasons known at the trigger. A disabled total is 0, which counts as non-positive.
  always @(*) begin
    cfg_reasons = {REASON_W{1'b0}};
    cfg_reasons[`KP_REASON_STUCK] = trig_flags[0];
    cfg_reasons[`KP_REASON_DRIFT] = trig_flags[1];
    cfg_reasons[`KP_REASON_NONPOS] = !cfg_enable[0];
    cfg_reasons[`KP_REASON_PADDLE] = cfg[`KP_CFG_PADDLE];
  end

  // Slot allocation
  reg [NUM_SLOTS-1:0] busy_reg;
  wire [NUM_SLOTS-1:0] take;
  wire take_any;
  wire take_slot;

  assign take[0]   = rst_n && trig_valid && !busy_reg[0];
  assign take[1]   = rst_n && trig_valid && busy_reg[0] && !busy_reg[1];
  assign take_any  = |take;
  assign take_slot = take[1];

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= {NUM_SLOTS{1'b0}};
    end else begin
      busy_reg <= (busy_reg & ~slot_release) | take;
    end
  end

  assign slot_free = !(&busy_reg);
  assign slot_busy = busy_reg;
  assign slot_trigger = take;

  // Delay line
  reg [LINE_ADDR_W-1:0] line_wr_addr_reg;
  reg line_primed_reg;
  reg line_written_reg;
  wire line_wrap;
  wire [LINE_ADDR_W-1:0] line_rd_addr;
  wire line_rd_written;
  wire line_rd_en;
  wire [LINE_W-1:0] line_rd_data;
  reg event_open_reg;

  // The wrap also catches addresses past the last entry, so that the read
  // address stays in range from any state and not only from reset
  assign line_wrap = line_wr_addr_reg >= LINE_LAST;
  assign line_rd_addr = line_wrap ? {LINE_ADDR_W{1'b0}} : line_wr_addr_reg + LINE_ONE;
  assign line_rd_written = line_primed_reg || line_wrap;
  // The pile-up inspector reads the line outside events too
  assign line_rd_en = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      line_wr_addr_reg <= {LINE_ADDR_W{1'b0}};
      line_primed_reg  <= 1'b0;
      line_written_reg <= 1'b0;
    end else begin
      line_wr_addr_reg <= line_rd_addr;
      if (line_wrap) begin
        line_primed_reg <= 1'b1;
      end
      if (line_rd_en) begin
        line_written_reg <= line_rd_written;
      end
    end
  end

  kp_ram_1r1w #(
      .DEPTH(LINE_DEPTH),
      .WIDTH(LINE_W)
  ) u_line (
      .clk    (clk),
      .rd_en  (line_rd_en),
      .rd_addr(line_rd_addr),
      .rd_data(line_rd_data),
      .wr_en  (1'b1),
      .wr_addr(line_wr_addr_reg),
      .wr_data({cond_x, cond_ovr, cond_gap, cond_y})
  );

  // Event settings, latched at the trigger because a commit may land while
  // the delayed samples of the event are still being integrated
  reg [OFFSET_W-1:0] event_start_reg[0:NUM_WINDOWS-1];
  reg [OFFSET_W-1:0] event_end_reg[0:NUM_WINDOWS-1];
  reg [NUM_WINDOWS-1:0] event_enable_reg;
  reg [REL_W-1:0] event_search_start_reg;
  reg [TOT_THR_W-1:0] event_tot_thr_reg;
  reg [PU_THR_W-1:0] event_pu_thr_reg;
  reg [NOISE_BITS_W-1:0] event_noise_bits_reg;
  reg event_slot_reg;
  reg event_fit_on_reg;
  reg [OFFSET_W-1:0] event_fit_start_reg;
  reg [OFFSET_W-1:0] event_fit_end_reg;
  reg [OFFSET_W-1:0] event_fit_close_reg;
  reg [REL_W-1:0] rel_reg;

  generate
    for (gate = 0; gate < NUM_WINDOWS; gate = gate + 1) begin : g_event_window
      always @(posedge clk) begin
        if (take_any) begin
          event_start_reg[gate] <= cfg_start[gate];
          event_end_reg[gate]   <= cfg_end[gate];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (take_any) begin
      event_enable_reg       <= cfg_enable;
      event_search_start_reg <= cfg_search_start;
      event_tot_thr_reg      <= cfg[`KP_CFG_TOT_THR_LSB+:TOT_THR_W];
      event_pu_thr_reg       <= cfg[`KP_CFG_PU_THR_LSB+:PU_THR_W];
      event_noise_bits_reg   <= cfg[`KP_CFG_NOISE_BITS_LSB+:NOISE_BITS_W];
      event_slot_reg         <= take_slot;
      event_fit_on_reg       <= cfg_fit_on;
      event_fit_start_reg    <= cfg_fit_start;
      event_fit_end_reg      <= cfg_fit_end;
      event_fit_close_reg    <= cfg_fit_close;
    end
  end

  // Stage 0: place the delayed sample in the event's windows
  wire signed [REL_W-1:0] rel;
  wire signed [REL_W-1:0] search_start;
  wire signed [Y_W:0] y_wide;
  wire signed [Y_W:0] tot_level;
  wire [Y_W-1:0] s0_y;
  wire [Y_W-1:0] s0_feature_y;
  wire s0_judged;
  wire [SAMPLE_W-1:0] s0_x;
  wire s0_gap;
  wire s0_ovr;
  wire [NUM_WINDOWS-1:0] s0_after_start;
  wire [NUM_WINDOWS-1:0] s0_before_end;
  wire [NUM_WINDOWS-1:0] s0_at_end;
  wire [NUM_WINDOWS-1:0] s0_in_window;
  wire [NUM_WINDOWS-1:0] s0_window_last;
  wire [NUM_WINDOWS-1:0] s0_past;
  wire s0_fit_after_start;
  wire s0_fit_before_end;
  wire s0_fit_past;
  wire s0_close_past;
  wire s0_all_past;
  wire s0_last;
  wire s0_gate_end;
  wire s0_first;
  wire s0_in_span;
  wire s0_span_valid;
  wire s0_lead_in;
  wire s0_lead_last;
  wire s0_search;
  wire s0_search_first;
  wire s0_tot_hit;

  assign rel = $signed(rel_reg);
  assign search_start = $signed(event_search_start_reg);
  assign s0_y = line_written_reg ? line_rd_data[Y_W-1:0] : {Y_W{1'b0}};
  assign s0_feature_y = sub_valid ? sub_y : s0_y;
  assign y_wide = $signed({s0_feature_y[Y_W-1], s0_feature_y});
  assign tot_level = $signed({2'b00, event_tot_thr_reg, {FRAC_W{1'b0}}});
  assign s0_gap = line_rd_data[Y_W] || !line_written_reg;
  assign s0_ovr = line_rd_data[Y_W+1] && line_written_reg;
  assign s0_x = line_rd_data[Y_W+2+:SAMPLE_W];

  generate
    for (gate = 0; gate < NUM_WINDOWS; gate = gate + 1) begin : g_s0_window
      wire signed [REL_W-1:0] start_ext;
      wire signed [REL_W-1:0] end_ext;

      assign start_ext = $signed({event_start_reg[gate][OFFSET_W-1], event_start_reg[gate]});
      assign end_ext = $signed({event_end_reg[gate][OFFSET_W-1], event_end_reg[gate]});
      assign s0_after_start[gate] = event_enable_reg[gate] && (rel >= start_ext);
      assign s0_before_end[gate] = event_enable_reg[gate] && (rel <= end_ext);
      assign s0_at_end[gate] = rel == end_ext;
      assign s0_in_window[gate] = event_open_reg && s0_after_start[gate] && s0_before_end[gate];
      assign s0_window_last[gate] = event_open_reg && event_enable_reg[gate] && s0_at_end[gate];
      assign s0_past[gate] = !s0_before_end[gate] || s0_at_end[gate];
    end
  endgenerate

  // Fit window
  wire signed [REL_W-1:0] fit_start_ext = $signed(
      {event_fit_start_reg[OFFSET_W-1], event_fit_start_reg}
  );
  wire signed [REL_W-1:0] fit_end_ext = $signed({event_fit_end_reg[OFFSET_W-1], event_fit_end_reg});
  wire signed [REL_W-1:0] fit_close_ext = $signed(
      {event_fit_close_reg[OFFSET_W-1], event_fit_close_reg}
  );

  assign s0_fit_after_start = event_fit_on_reg && (rel >= fit_start_ext);
  assign s0_fit_before_end = event_fit_on_reg && (rel <= fit_end_ext);
  assign s0_fit_past = !s0_fit_before_end || (rel == fit_end_ext);
  assign s0_close_past = !event_fit_on_reg || (rel >= fit_close_ext);

  // The gate end is the first sample past every window, t + Elast, and the
  // close the first one past the fit's close offset too, t + Eclose. Without
  // the fit they are the same sample.
  reg gate_end_seen_reg;

  assign s0_all_past = event_open_reg && (&s0_past) && s0_fit_past;
  assign s0_gate_end = s0_all_past && !gate_end_seen_reg;
  assign s0_last = s0_all_past && s0_close_past;
  assign s0_first = event_open_reg && (rel_reg == REL_FIRST);
  assign s0_in_span = event_open_reg && ((|s0_after_start[NUM_GATES-1:0]) || s0_fit_after_start) &&
      ((|s0_before_end[NUM_GATES-1:0]) || s0_fit_before_end);
  // From the cut of a recovered event on, GAP, OVERRANGE and the range and
  // step rules judge nothing, while the hold windows still see the span
  assign s0_judged = s0_in_span && !sub_valid;
  assign s0_span_valid = s0_judged && !s0_gap;
  // Before the event's pulse, up to t - 5
  assign s0_lead_in = rel <= $signed(REL_LEAD_LAST);
  assign s0_lead_last = rel == $signed(REL_LEAD_LAST);
  assign s0_search = s0_in_window[PEAK_WINDOW] && (rel >= search_start);
  assign s0_search_first = s0_in_window[PEAK_WINDOW] && (rel == search_start);
  assign s0_tot_hit = s0_in_window[0] && (y_wide >= tot_level);

  always @(posedge clk) begin
    if (!rst_n) begin
      event_open_reg <= 1'b0;
    end else if (take_any) begin
      event_open_reg <= 1'b1;
    end else if (s0_last) begin
      event_open_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || take_any) begin
      gate_end_seen_reg <= 1'b0;
    end else if (s0_gate_end) begin
      gate_end_seen_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (take_any) begin
      rel_reg <= REL_FIRST;
    end else if (event_open_reg) begin
      rel_reg <= rel_reg + REL_ONE;
    end
  end

  // Stage 1 registers
  reg s1_valid_reg;
  reg s1_first_reg;
  reg s1_last_reg;
  reg s1_gate_end_reg;
  reg s1_slot_reg;
  reg [Y_W-1:0] s1_y_reg;
  reg [NUM_GATES-1:0] s1_in_gate_reg;
  reg [NUM_WINDOWS-1:0] s1_window_last_reg;
  reg s1_search_reg;
  reg s1_search_first_reg;
  reg s1_tot_hit_reg;
  reg s1_gap_reg;
  reg s1_ovr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg        <= 1'b0;
      s1_first_reg        <= 1'b0;
      s1_last_reg         <= 1'b0;
      s1_gate_end_reg     <= 1'b0;
      s1_in_gate_reg      <= {NUM_GATES{1'b0}};
      s1_window_last_reg  <= {NUM_WINDOWS{1'b0}};
      s1_search_reg       <= 1'b0;
      s1_search_first_reg <= 1'b0;
      s1_tot_hit_reg      <= 1'b0;
      s1_gap_reg          <= 1'b0;
      s1_ovr_reg          <= 1'b0;
    end else begin
      s1_valid_reg        <= event_open_reg;
      s1_first_reg        <= s0_first;
      s1_last_reg         <= s0_last;
      s1_gate_end_reg     <= s0_gate_end;
      s1_in_gate_reg      <= s0_in_window[NUM_GATES-1:0];
      s1_window_last_reg  <= s0_window_last;
      s1_search_reg       <= s0_search;
      s1_search_first_reg <= s0_search_first;
      s1_tot_hit_reg      <= s0_tot_hit;
      s1_gap_reg          <= s0_judged && s0_gap;
      s1_ovr_reg          <= s0_judged && s0_ovr;
    end
  end

  always @(posedge clk) begin
    if (event_open_reg) begin
      s1_slot_reg <= event_slot_reg;
      s1_y_reg    <= s0_feature_y;
    end
  end

  // Stage 1: integrators and time over threshold
  reg  [FEAT_W-1:0] sum_reg  [0:NUM_GATES-1];
  wire [FEAT_W-1:0] sum_next [0:NUM_GATES-1];
  reg  [ TOT_W-1:0] tot_reg;
  wire [ TOT_W-1:0] tot_base;
  wire [ TOT_W-1:0] tot_next;
  wire [FEAT_W-1:0] y_ext;

  assign y_ext = {{(FEAT_W - Y_W) {s1_y_reg[Y_W-1]}}, s1_y_reg};

  generate
    for (gate = 0; gate < NUM_GATES; gate = gate + 1) begin : g_sum
      wire [FEAT_W-1:0] base;
      wire [FEAT_W-1:0] addend;

      assign base = s1_first_reg ? {FEAT_W{1'b0}} : sum_reg[gate];
      assign addend = s1_in_gate_reg[gate] ? y_ext : {FEAT_W{1'b0}};
      assign sum_next[gate] = base + addend;

      always @(posedge clk) begin
        if (s1_valid_reg) begin
          sum_reg[gate] <= sum_next[gate];
        end
      end
    end
  endgenerate

  assign tot_base = s1_first_reg ? {TOT_W{1'b0}} : tot_reg;
  assign tot_next = tot_base + {{(TOT_W - 1) {1'b0}}, s1_tot_hit_reg};

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      tot_reg <= tot_next;
    end
  end

  // Stuck bits over the span
  wire stuck_valid;
  wire stuck_slot;
  wire stuck_found;

  kp_gate_stuck #(
      .DELAY(DELAY)
  ) u_stuck (
      .clk          (clk),
      .rst_n        (rst_n),
      .lane_x       (cond_x),
      .lane_gap     (cond_gap),
      .lane_ovr     (cond_ovr),
      .noise_bits   (event_noise_bits_reg),
      .pu_thr       (event_pu_thr_reg),
      .s0_valid     (event_open_reg),
      .s0_x         (s0_x),
      .s0_y         (s0_y),
      .s0_ovr       (s0_ovr),
      .s0_in_span   (s0_in_span),
      .s0_span_valid(s0_span_valid),
      .s0_lead_in   (s0_lead_in),
      .s0_lead_last (s0_lead_last),
      .s1_valid     (s1_valid_reg),
      .s1_first     (s1_first_reg),
      .s1_last      (s1_last_reg),
      .s1_slot      (s1_slot_reg),
      .verdict_valid(stuck_valid),
      .verdict_slot (stuck_slot),
      .verdict_stuck(stuck_found)
  );

  // Peak and rise time
  wire peak_write;
  wire [FEAT_W-1:0] peak_value;
  wire rise_write;
  wire rise_slot;
  wire [FEAT_W-1:0] rise_value;

  kp_gate_peak u_peak (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_y       (s1_y_reg),
      .s_slot    (s1_slot_reg),
      .s_search  (s1_search_reg),
      .s_first   (s1_search_first_reg),
      .s_last    (s1_window_last_reg[PEAK_WINDOW]),
      .peak_write(peak_write),
      .peak_value(peak_value),
      .rise_write(rise_write),
      .rise_slot (rise_slot),
      .rise_value(rise_value)
  );

  // Feature writes, one source per feature
  wire [NUM_FEAT-1:0] feat_write;
  wire [NUM_FEAT-1:0] feat_write_slot;
  wire [NUM_FEAT*FEAT_W-1:0] feat_write_value;

  generate
    for (gate = 0; gate < NUM_GATES; gate = gate + 1) begin : g_sum_write
      assign feat_write[gate] = s1_window_last_reg[gate];
      assign feat_write_slot[gate] = s1_slot_reg;
      assign feat_write_value[gate*FEAT_W+:FEAT_W] = sum_next[gate];
    end
  endgenerate

  assign feat_write[`KP_FEAT_PEAK] = peak_write;
  assign feat_write_slot[`KP_FEAT_PEAK] = s1_slot_reg;
  assign feat_write_value[`KP_FEAT_PEAK*FEAT_W+:FEAT_W] = peak_value;
  assign feat_write[`KP_FEAT_RISE] = rise_write;
  assign feat_write_slot[`KP_FEAT_RISE] = rise_slot;
  assign feat_write_value[`KP_FEAT_RISE*FEAT_W+:FEAT_W] = rise_value;
  assign feat_write[`KP_FEAT_TOT] = s1_window_last_reg[0];
  assign feat_write_slot[`KP_FEAT_TOT] = s1_slot_reg;
  assign feat_write_value[`KP_FEAT_TOT*FEAT_W+:FEAT_W] = {{(FEAT_W - TOT_W) {1'b0}}, tot_next};

  // Feature buffers and final bits
  reg [NUM_SLOTS*SLOT_FEAT_W-1:0] feat_reg;
  reg [NUM_SLOTS*NUM_FEAT-1:0] final_reg;

  generate
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin : g_slot_feat
      for (feature = 0; feature < NUM_FEAT; feature = feature + 1) begin : g_feature
        wire write;

        assign write = feat_write[feature] && (feat_write_slot[feature] == slot);

        always @(posedge clk) begin
          if (take[slot]) begin
            feat_reg[slot*SLOT_FEAT_W+feature*FEAT_W+:FEAT_W] <= {FEAT_W{1'b0}};
          end else if (write) begin
            feat_reg[slot*SLOT_FEAT_W+feature*FEAT_W+:FEAT_W] <=
                feat_write_value[feature*FEAT_W+:FEAT_W];
          end
        end

        always @(posedge clk) begin
          if (!rst_n || slot_release[slot]) begin
            final_reg[slot*NUM_FEAT+feature] <= 1'b0;
          end else if (take[slot]) begin
            final_reg[slot*NUM_FEAT+feature] <= !cfg_feature_enable[feature];
          end else if (write) begin
            final_reg[slot*NUM_FEAT+feature] <= 1'b1;
          end
        end
      end
    end
  endgenerate

  assign slot_feat  = feat_reg;
  assign slot_final = final_reg;

  // Total sign, judged from the stored total in the cycle after its write
  reg total_check_reg;
  reg total_check_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      total_check_reg <= 1'b0;
    end else begin
      total_check_reg <= s1_window_last_reg[0];
    end
  end

  always @(posedge clk) begin
    if (s1_window_last_reg[0]) begin
      total_check_slot_reg <= s1_slot_reg;
    end
  end

  // Slots whose event reads the substitute
  reg [NUM_SLOTS-1:0] recovered_reg;

  generate
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin : g_recovered
      always @(posedge clk) begin
        if (!rst_n || take[slot] || slot_release[slot]) begin
          recovered_reg[slot] <= 1'b0;
        end else if (event_open_reg && sub_valid && (event_slot_reg == slot)) begin
          recovered_reg[slot] <= 1'b1;
        end
      end
    end
  endgenerate

  // Slot metadata and reasons
  reg [`KP_TIME_W-1:0] time_reg[0:NUM_SLOTS-1];
  reg [`KP_FINE_W-1:0] fine_reg[0:NUM_SLOTS-1];
  reg [TAIL_SEL_W-1:0] tail_sel_reg[0:NUM_SLOTS-1];
  reg [NUM_SLOTS-1:0] fit_record_reg;
  reg [NUM_SLOTS-1:0] led_reg;
  reg [REASON_W-1:0] reason_reg[0:NUM_SLOTS-1];

  generate
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin : g_slot_meta
      wire stage1_here;
      wire total_here;
      wire stuck_here;
      wire [FEAT_W-1:0] total;
      wire total_nonpos;
      wire negative_tail;
      reg [REASON_W-1:0] reason_set;

      assign stage1_here = s1_valid_reg && (s1_slot_reg == slot);
      assign total_here = total_check_reg && (total_check_slot_reg == slot);
      assign stuck_here = stuck_valid && (stuck_slot == slot);
      assign total = feat_reg[slot*SLOT_FEAT_W+`KP_FEAT_TOTAL*FEAT_W+:FEAT_W];
      assign total_nonpos = total[FEAT_W-1] || (total == {FEAT_W{1'b0}});
      assign negative_tail = |(s1_window_last_reg[`KP_FEAT_TAIL3:`KP_FEAT_TAIL1] & {
        sum_next[`KP_FEAT_TAIL3][FEAT_W-1],
        sum_next[`KP_FEAT_TAIL2][FEAT_W-1],
        sum_next[`KP_FEAT_TAIL1][FEAT_W-1]
      });

      always @(*) begin
        reason_set = {REASON_W{1'b0}};
        reason_set[`KP_REASON_GAP] = stage1_here && s1_gap_reg;
        reason_set[`KP_REASON_OVERRANGE] = stage1_here && s1_ovr_reg;
        reason_set[`KP_REASON_NEG_TAIL] = stage1_here && negative_tail;
        reason_set[`KP_REASON_NONPOS] = total_here && total_nonpos;
        reason_set[`KP_REASON_STUCK] = stuck_here && stuck_found;
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          reason_reg[slot] <= {REASON_W{1'b0}};
        end else if (take[slot]) begin
          reason_reg[slot] <= cfg_reasons;
        end else begin
          reason_reg[slot] <= reason_reg[slot] | reason_set | pu_reason[slot*REASON_W+:REASON_W];
        end
      end

      always @(posedge clk) begin
        if (take[slot]) begin
          time_reg[slot]       <= trig_time;
          fine_reg[slot]       <= trig_fine;
          tail_sel_reg[slot]   <= cfg[`KP_CFG_TAIL_SEL_LSB+:TAIL_SEL_W];
          fit_record_reg[slot] <= cfg[`KP_CFG_FIT_RECORD];
          led_reg[slot]        <= trig_led;
        end
      end

      assign slot_meta[slot*`KP_META_W+`KP_META_TIME_LSB+:`KP_TIME_W] = time_reg[slot];
      assign slot_meta[slot*`KP_META_W+`KP_META_FINE_LSB+:`KP_FINE_W] = fine_reg[slot];
      assign slot_meta[slot*`KP_META_W+`KP_META_REASON_LSB+:REASON_W] = reason_reg[slot];
      assign slot_meta[slot*`KP_META_W+`KP_META_TAIL_SEL_LSB+:TAIL_SEL_W] = tail_sel_reg[slot];
      assign slot_meta[slot*`KP_META_W+`KP_META_RECOVERED] = recovered_reg[slot];
      assign slot_meta[slot*`KP_META_W+`KP_META_FIT_RECORD] = fit_record_reg[slot];
      assign slot_meta[slot*`KP_META_W+`KP_META_LED] = led_reg[slot];
    end
  endgenerate

  // Gate end and close
  reg [CLOSE_LAG-1:0] close_valid_reg;
  reg [CLOSE_LAG-1:0] close_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      close_valid_reg <= {CLOSE_LAG{1'b0}};
    end else begin
      close_valid_reg <= {close_valid_reg[CLOSE_LAG-2:0], s1_last_reg};
    end
  end

  always @(posedge clk) begin
    close_slot_reg <= {close_slot_reg[CLOSE_LAG-2:0], s1_slot_reg};
  end

  assign line_y = s0_y;
  assign line_last = s0_last;
  assign slot_recovered = recovered_reg;
  assign line_valid = !s0_gap;
  assign gate_enable = cfg_enable[NUM_GATES-1:0];
  assign fit_y = s1_y_reg;
  assign fit_start = s1_first_reg;
  assign fit_slot = s1_slot_reg;

  assign slot_gate_end = {s1_gate_end_reg && s1_slot_reg, s1_gate_end_reg && !s1_slot_reg};
  assign slot_close = {
    close_valid_reg[CLOSE_LAG-1] && close_slot_reg[CLOSE_LAG-1],
    close_valid_reg[CLOSE_LAG-1] && !close_slot_reg[CLOSE_LAG-1]
  };

endmodule
