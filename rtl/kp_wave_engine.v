// One capture engine: waits for the trace's first sample to leave the history,
// packs its lane four samples to a word into a 256x64 buffer, then sends the
// header and the packed words as 128-bit beats through a small output queue.
// The engine stays busy until the last beat has left the queue.
`include "kp_defs.vh"

module kp_wave_engine (
    input wire clk,
    input wire rst_n,

    // Start from the decision stage, with the timestamp a cycle later
    input wire                      start,
    input wire [  `KP_CH_IDX_W-1:0] start_channel,
    input wire [`KP_WAVE_PRE_W-1:0] start_pre,
    input wire [`KP_WAVE_LEN_W-1:0] start_length,
    input wire [              15:0] start_sequence,
    input wire [    `KP_TIME_W-1:0] start_time,

    // Delayed lanes of every channel
    input wire [`KP_NUM_CH*`KP_WAVE_SAMPLE_W-1:0] history_row,

    output wire busy,
    output wire capturing,

    // Trace beats
    output wire                      m_valid,
    input  wire                      m_ready,
    output wire [`KP_AXI_DATA_W-1:0] m_data,
    output wire                      m_last
);

  localparam SAMPLE_W = `KP_WAVE_SAMPLE_W;
  localparam LEN_W = `KP_WAVE_LEN_W;
  localparam PRE_W = `KP_WAVE_PRE_W;
  localparam BEAT_W = `KP_AXI_DATA_W;
  localparam WORD_W = 64;
  localparam WORDS = 256;
  localparam WORD_ADDR_W = 8;
  localparam HALF_W = 9;
  localparam OUT_DEPTH = 4;
  localparam OUT_COUNT_W = 3;
  localparam HEADER_HALVES = 4;

  // The first sample must reach the lane register HISTORY_LAG edges after its
  // port edge, and the start comes TRIGGER_LAG + 1 edges after the trigger
  // sample, so the wait is WAIT_BASE - PRE edges.
  localparam HISTORY_LAG = `KP_WAVE_HISTORY_LAG;
  localparam [7:0] WAIT_BASE = HISTORY_LAG - `KP_WAVE_TRIGGER_LAG - 3;

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_WAIT = 3'd1;
  localparam [2:0] STATE_CAPTURE = 3'd2;
  localparam [2:0] STATE_FINISH = 3'd3;
  localparam [2:0] STATE_DRAIN = 3'd4;
  localparam [2:0] STATE_EMPTY = 3'd5;

  reg [2:0] state_reg;

  // Trace description
  reg [`KP_CH_IDX_W-1:0] channel_reg;
  reg [PRE_W-1:0] pre_reg;
  reg [LEN_W-1:0] length_reg;
  reg [15:0] sequence_reg;
  reg [`KP_TIME_W-1:0] time_reg;
  reg time_load_reg;
  reg [7:0] wait_reg;
  reg [LEN_W-1:0] index_reg;
  reg [HALF_W-1:0] halves_reg;
  reg [WORD_ADDR_W:0] words_reg;

  // Lane pipeline and packing
  reg [SAMPLE_W-1:0] lane_reg;
  reg lane_valid_reg;
  reg lane_last_reg;
  reg [LEN_W-2:0] lane_index_reg;
  reg [WORD_W-1:0] pack_reg;
  reg [WORD_W-1:0] pack_next;
  wire pack_write;

  // Drain
  reg [HALF_W-1:0] issue_reg;
  reg [2:0] inflight_reg;
  reg read_valid_reg;
  reg read_high_reg;
  reg read_last_reg;
  reg read_zero_reg;
  reg read_header_reg;
  reg [1:0] read_half_reg;
  reg [WORD_W-1:0] low_reg;
  reg [WORD_W-1:0] half_data;
  wire issue;
  wire issue_high;
  wire issue_last;
  wire [HALF_W-1:0] issue_word;
  wire beat_push;
  wire [OUT_COUNT_W-1:0] out_count;
  wire out_ready_unused;
  wire out_full_unused;
  wire out_empty_unused;
  wire [BEAT_W:0] out_data;

  // Buffer port
  wire ram_en;
  wire ram_we;
  wire [WORD_ADDR_W-1:0] ram_addr;
  wire [WORD_W-1:0] ram_rdata;

  wire [WORD_W-1:0] header_low;
  wire [WORD_W-1:0] header_high;
  wire [LEN_W-5:0] beat_pairs;

  // Control
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      channel_reg <= {`KP_CH_IDX_W{1'b0}};
      pre_reg <= {PRE_W{1'b0}};
      length_reg <= {LEN_W{1'b0}};
      sequence_reg <= 16'd0;
      wait_reg <= 8'd0;
      index_reg <= {LEN_W{1'b0}};
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (start) begin
            state_reg <= STATE_WAIT;
            channel_reg <= start_channel;
            pre_reg <= start_pre;
            length_reg <= start_length;
            sequence_reg <= start_sequence;
            wait_reg <= WAIT_BASE - {1'b0, start_pre};
            index_reg <= {LEN_W{1'b0}};
          end
        end
        STATE_WAIT: begin
          if (wait_reg == 8'd0) begin
            state_reg <= STATE_CAPTURE;
          end else begin
            wait_reg <= wait_reg - 1'b1;
          end
        end
        STATE_CAPTURE: begin
          index_reg <= index_reg + 1'b1;
          if (index_reg == length_reg - 1'b1) begin
            state_reg <= STATE_FINISH;
          end
        end
        STATE_FINISH: begin
          if (lane_last_reg) begin
            state_reg <= STATE_DRAIN;
          end
        end
        STATE_DRAIN: begin
          if (issue && issue_last) begin
            state_reg <= STATE_EMPTY;
          end
        end
        STATE_EMPTY: begin
          if (m_valid && m_ready && m_last) begin
            state_reg <= STATE_IDLE;
          end
        end
        default: state_reg <= STATE_IDLE;
      endcase
    end
  end

  // The timestamp comes from the slot a cycle after the start
  always @(posedge clk) begin
    if (!rst_n) begin
      time_load_reg <= 1'b0;
    end else begin
      time_load_reg <= start && (state_reg == STATE_IDLE);
    end
  end

  always @(posedge clk) begin
    if (time_load_reg) begin
      time_reg <= start_time;
    end
  end

  assign busy = state_reg != STATE_IDLE;
  assign capturing = (state_reg == STATE_CAPTURE) || (state_reg == STATE_FINISH);

  // Lane select
  always @(posedge clk) begin
    if (!rst_n) begin
      lane_valid_reg <= 1'b0;
      lane_last_reg  <= 1'b0;
    end else begin
      lane_valid_reg <= state_reg == STATE_CAPTURE;
      lane_last_reg  <= (state_reg == STATE_CAPTURE) && (index_reg == length_reg - 1'b1);
    end
  end

  always @(posedge clk) begin
    lane_reg <= history_row[channel_reg*SAMPLE_W+:SAMPLE_W];
    lane_index_reg <= index_reg[LEN_W-2:0];
  end

  // Packing, four samples to a word, unused lanes zero
  always @(*) begin
    pack_next = (lane_index_reg[1:0] == 2'd0) ? {WORD_W{1'b0}} : pack_reg;
    pack_next[lane_index_reg[1:0]*SAMPLE_W+:SAMPLE_W] = lane_reg;
  end

  assign pack_write = lane_valid_reg && ((lane_index_reg[1:0] == 2'd3) || lane_last_reg);

  always @(posedge clk) begin
    if (lane_valid_reg) begin
      pack_reg <= pack_next;
    end
  end

  // Drain sizes: ceil(L/4) words hold samples, and the beats after the header
  // come in pairs, so 4*ceil(L/16) words are sent
  assign beat_pairs = length_reg[LEN_W-1:4] + {{(LEN_W - 5) {1'b0}}, |length_reg[3:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      halves_reg <= {HALF_W{1'b0}};
      words_reg  <= {(WORD_ADDR_W + 1) {1'b0}};
    end else if (state_reg == STATE_FINISH) begin
      halves_reg <= HEADER_HALVES + {beat_pairs, 2'b00} - 1'b1;
      words_reg  <= length_reg[LEN_W-1:2] + {{(LEN_W - 3) {1'b0}}, |length_reg[1:0]};
    end
  end

  // Reads are issued in pairs that make one beat. A pair starts only while
  // the queue has room for it and for the pair still in the pipe.
  assign issue_high = issue_reg[0];
  assign issue_last = issue_reg == halves_reg;
  assign issue_word = issue_reg - HEADER_HALVES;
  assign issue = (state_reg == STATE_DRAIN) &&
      (issue_high || ({1'b0, out_count} + {1'b0, inflight_reg} < OUT_DEPTH));

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_reg <= {HALF_W{1'b0}};
      inflight_reg <= 3'd0;
      read_valid_reg <= 1'b0;
      read_high_reg <= 1'b0;
      read_last_reg <= 1'b0;
      read_zero_reg <= 1'b0;
      read_header_reg <= 1'b0;
      read_half_reg <= 2'd0;
    end else begin
      if (state_reg != STATE_DRAIN) begin
        issue_reg <= {HALF_W{1'b0}};
      end else if (issue) begin
        issue_reg <= issue_reg + 1'b1;
      end
      inflight_reg <= inflight_reg + {2'd0, issue && !issue_high} - {2'd0, beat_push};
      read_valid_reg <= issue;
      read_high_reg <= issue_high;
      read_last_reg <= issue_last;
      read_header_reg <= issue_reg < HEADER_HALVES;
      read_half_reg <= issue_reg[1:0];
      read_zero_reg <= (issue_reg >= HEADER_HALVES) && (issue_word >= words_reg);
    end
  end

  assign header_low  = {12'd0, channel_reg, time_reg};
  assign header_high = {16'd0, sequence_reg, 9'd0, pre_reg, 5'd0, length_reg};

  always @(*) begin
    if (read_header_reg) begin
      case (read_half_reg)
        2'd0: half_data = header_low;
        2'd1: half_data = header_high;
        default: half_data = {WORD_W{1'b0}};
      endcase
    end else if (read_zero_reg) begin
      half_data = {WORD_W{1'b0}};
    end else begin
      half_data = ram_rdata;
    end
  end

  always @(posedge clk) begin
    if (read_valid_reg && !read_high_reg) begin
      low_reg <= half_data;
    end
  end

  assign beat_push = read_valid_reg && read_high_reg;

  // Buffer
  assign ram_we = pack_write;
  assign ram_en = pack_write || (issue && (issue_reg >= HEADER_HALVES));
  assign ram_addr = pack_write ? lane_index_reg[LEN_W-2:2] : issue_word[WORD_ADDR_W-1:0];

  kp_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_buffer (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(pack_next),
      .rdata(ram_rdata)
  );

  // Output queue
  kp_fifo #(
      .WIDTH(BEAT_W + 1),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(beat_push),
      .s_ready(out_ready_unused),
      .s_data ({read_last_reg, half_data, low_reg}),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (out_data),
      .count  (out_count),
      .full   (out_full_unused),
      .empty  (out_empty_unused)
  );

  assign m_data = out_data[BEAT_W-1:0];
  assign m_last = out_data[BEAT_W];

endmodule
