// Waveform capture: prescaled raw traces of selected channels
//
// Every lane is written each cycle into a 128-deep history of all sixteen
// lanes, which comes back out 128 cycles later, long after the trigger of a
// sample has been decided. A trigger of a selected channel that passes its
// prescale takes a free engine, which copies its lane from the delayed row and
// then sends the trace to the trace ring, one whole trace at a time.
`include "kp_defs.vh"

module kp_wave (
    input wire clk,
    input wire rst_n,

    // Converter lanes, as at the port
    input wire [`KP_NUM_CH*`KP_SAMPLE_W-1:0] s_adc_data,
    input wire [             `KP_NUM_CH-1:0] s_adc_valid,
    input wire [             `KP_NUM_CH-1:0] s_adc_overrange,

    // CH_CTRL.CAPTURE of the shadows, taken with the rest of the set
    input wire [`KP_NUM_CH-1:0] cfg_take,
    input wire [`KP_NUM_CH-1:0] cfg_capture,

    // Slots
    input wire [           `KP_NUM_SLOTS-1:0] slot_trigger,
    input wire [`KP_NUM_SLOTS*`KP_TIME_W-1:0] slot_time,
    input wire [           `KP_NUM_SLOTS-1:0] slot_release,

    // Late field CAPTURED, per slot
    output wire [`KP_NUM_SLOTS-1:0] capture_valid,
    output wire [`KP_NUM_SLOTS-1:0] captured,

    // Trace stream
    output wire                      m_trc_valid,
    input  wire                      m_trc_ready,
    output wire [`KP_AXI_DATA_W-1:0] m_trc_data,
    output wire                      m_trc_last,

    // Register port
    input  wire                      s_reg_valid,
    input  wire                      s_reg_write,
    input  wire [`KP_REG_ADDR_W-1:0] s_reg_addr,
    // No register field lies above bit 22
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [              31:0] s_reg_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                      s_reg_ready,
    output wire [              31:0] s_reg_rdata,
    output wire                      s_reg_error
);

  localparam NUM_CH = `KP_NUM_CH;
  localparam NUM_SLOTS = `KP_NUM_SLOTS;
  localparam CH_IDX_W = `KP_CH_IDX_W;
  localparam SAMPLE_W = `KP_WAVE_SAMPLE_W;
  localparam ROW_W = NUM_CH * SAMPLE_W;
  localparam LEN_W = `KP_WAVE_LEN_W;
  localparam PRE_W = `KP_WAVE_PRE_W;
  localparam PRESCALE_W = `KP_WAVE_PRESCALE_W;
  localparam NUM_ENGINES = `KP_WAVE_ENGINES;
  localparam HISTORY_DEPTH = `KP_WAVE_HISTORY_DEPTH;
  localparam HISTORY_ADDR_W = $clog2(HISTORY_DEPTH);
  localparam TIME_W = `KP_TIME_W;
  localparam BEAT_W = `KP_AXI_DATA_W;

  localparam [HISTORY_ADDR_W-1:0] HISTORY_LAST = {HISTORY_ADDR_W{1'b1}};
  localparam [LEN_W-1:0] LENGTH_MAX = `KP_WAVE_MAX_LEN;
  localparam [PRE_W-1:0] PRE_MAX = `KP_WAVE_MAX_PRE;
  localparam [LEN_W-1:0] LENGTH_RESET = 11'd256;
  localparam [PRE_W-1:0] PRE_RESET = 7'd16;
  localparam [`KP_REG_ADDR_W-1:0] WAVE_BASE = `KP_ADDR_WAVE;
  localparam WDATA_W = 23;

  // Register offsets
  localparam [7:0] REG_SHAPE = 8'h00;
  localparam [7:0] REG_STATUS = 8'h04;
  localparam [7:0] REG_SEQUENCE = 8'h08;
  localparam [7:0] REG_TAKEN = 8'h0C;
  localparam [7:0] REG_SKIPPED = 8'h10;
  localparam [1:0] PRESCALE_PAGE = 2'b01;

  genvar ch;
  genvar engine;
  genvar slot;
  integer index;

  // Raw lanes
  reg [ROW_W-1:0] row_reg;

  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_row
      always @(posedge clk) begin
        if (!rst_n) begin
          row_reg[ch*SAMPLE_W+:SAMPLE_W] <= {SAMPLE_W{1'b0}};
        end else begin
          row_reg[ch*SAMPLE_W+:SAMPLE_W] <= {
            s_adc_valid[ch], s_adc_overrange[ch], s_adc_data[ch*`KP_SAMPLE_W+:`KP_SAMPLE_W]
          };
        end
      end
    end
  endgenerate

  // History. Reading and writing the same address returns the row written
  // HISTORY_DEPTH cycles earlier. Rows from before reset read as zero.
  reg  [HISTORY_ADDR_W-1:0] history_addr_reg;
  reg                       history_primed_reg;
  reg                       read_primed_reg;
  reg  [         ROW_W-1:0] history_row_reg;
  wire [         ROW_W-1:0] history_rdata;

  kp_ram_1r1w #(
      .DEPTH(HISTORY_DEPTH),
      .WIDTH(ROW_W)
  ) u_history (
      .clk    (clk),
      .rd_en  (rst_n),
      .rd_addr(history_addr_reg),
      .rd_data(history_rdata),
      .wr_en  (rst_n),
      .wr_addr(history_addr_reg),
      .wr_data(row_reg)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      history_addr_reg   <= {HISTORY_ADDR_W{1'b0}};
      history_primed_reg <= 1'b0;
      read_primed_reg    <= 1'b0;
    end else begin
      history_addr_reg <= history_addr_reg + 1'b1;
      if (history_addr_reg == HISTORY_LAST) begin
        history_primed_reg <= 1'b1;
      end
      read_primed_reg <= history_primed_reg;
    end
  end

  always @(posedge clk) begin
    history_row_reg <= read_primed_reg ? history_rdata : {ROW_W{1'b0}};
  end

  // Register access
  reg                       access_reg;
  reg                       access_write_reg;
  reg  [`KP_REG_ADDR_W-1:0] access_addr_reg;
  reg  [       WDATA_W-1:0] access_wdata_reg;
  reg  [              31:0] access_rdata;
  wire                      access_page;
  wire [               7:0] access_offset;
  wire                      access_shape;
  wire                      access_prescale;
  wire [      CH_IDX_W-1:0] access_channel;
  wire [         LEN_W-1:0] write_length;
  wire [         PRE_W-1:0] write_pre;
  wire                      shape_bad;
  wire                      access_refuse;
  wire                      shape_commit;
  wire [        NUM_CH-1:0] prescale_commit;

  always @(posedge clk) begin
    if (!rst_n) begin
      access_reg       <= 1'b0;
      access_write_reg <= 1'b0;
      access_addr_reg  <= {`KP_REG_ADDR_W{1'b0}};
      access_wdata_reg <= {WDATA_W{1'b0}};
    end else if (access_reg) begin
      access_reg <= 1'b0;
    end else if (s_reg_valid) begin
      access_reg       <= 1'b1;
      access_write_reg <= s_reg_write;
      access_addr_reg  <= s_reg_addr;
      access_wdata_reg <= s_reg_wdata[WDATA_W-1:0];
    end
  end

  assign access_page = access_addr_reg[`KP_REG_ADDR_W-1:8] == WAVE_BASE[`KP_REG_ADDR_W-1:8];
  assign access_offset = access_addr_reg[7:0];
  assign access_shape = access_page && (access_offset == REG_SHAPE);
  assign access_prescale = access_page && (access_offset[7:6] == PRESCALE_PAGE);
  assign access_channel = access_offset[5:2];
  assign write_length = access_wdata_reg[LEN_W-1:0];
  assign write_pre = access_wdata_reg[16+:PRE_W];
  assign shape_bad = (write_length == {LEN_W{1'b0}}) || (write_length > LENGTH_MAX) ||
      (write_pre > PRE_MAX) || ({{(LEN_W - PRE_W) {1'b0}}, write_pre} >= write_length);
  assign access_refuse = !access_page || (access_write_reg && access_shape && shape_bad);
  assign shape_commit = access_reg && access_write_reg && access_shape && !shape_bad;

  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_prescale_commit
      assign prescale_commit[ch] = access_reg && access_write_reg && access_prescale &&
          (access_channel == ch);
    end
  endgenerate

  assign s_reg_ready = rst_n && access_reg;
  assign s_reg_rdata = (access_reg && !access_write_reg) ? access_rdata : 32'd0;
  assign s_reg_error = rst_n && access_reg && access_refuse;

  // Shape and prescales
  reg [LEN_W-1:0] length_reg;
  reg [PRE_W-1:0] pre_reg;
  reg [PRESCALE_W-1:0] prescale_reg[0:NUM_CH-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      length_reg <= LENGTH_RESET;
      pre_reg    <= PRE_RESET;
    end else if (shape_commit) begin
      length_reg <= write_length;
      pre_reg    <= write_pre;
    end
  end

  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_prescale
      always @(posedge clk) begin
        if (!rst_n) begin
          prescale_reg[ch] <= {PRESCALE_W{1'b0}};
        end else if (prescale_commit[ch]) begin
          prescale_reg[ch] <= access_wdata_reg[PRESCALE_W-1:0];
        end
      end
    end
  endgenerate

  // Selection, mirrored from the channel's active set
  reg [NUM_CH-1:0] select_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      select_reg <= {NUM_CH{1'b0}};
    end else begin
      select_reg <= (select_reg & ~cfg_take) | (cfg_capture & cfg_take);
    end
  end

  // Prescale counts and candidates
  reg  [PRESCALE_W-1:0] count_reg          [0:NUM_CH-1];
  reg  [    NUM_CH-1:0] candidate_reg;
  reg  [    NUM_CH-1:0] candidate_slot_reg;
  reg  [ NUM_SLOTS-1:0] trigger_reg;
  wire [    NUM_CH-1:0] channel_trigger;

  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_count
      wire [PRESCALE_W:0] count_step = {1'b0, count_reg[ch]} + 1'b1;

      assign channel_trigger[ch] = |slot_trigger[ch*`KP_SLOTS_PER_CH+:`KP_SLOTS_PER_CH];

      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg[ch] <= {PRESCALE_W{1'b0}};
          candidate_reg[ch] <= 1'b0;
          candidate_slot_reg[ch] <= 1'b0;
        end else begin
          candidate_reg[ch] <= channel_trigger[ch] && select_reg[ch] &&
              (count_reg[ch] == {PRESCALE_W{1'b0}});
          candidate_slot_reg[ch] <= slot_trigger[ch*`KP_SLOTS_PER_CH+1];
          if (prescale_commit[ch]) begin
            count_reg[ch] <= {PRESCALE_W{1'b0}};
          end else if (channel_trigger[ch] && select_reg[ch]) begin
            count_reg[ch] <= (count_step >= {1'b0, prescale_reg[ch]}) ? {PRESCALE_W{1'b0}} :
                count_step[PRESCALE_W-1:0];
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      trigger_reg <= {NUM_SLOTS{1'b0}};
    end else begin
      trigger_reg <= slot_trigger;
    end
  end

  // Decision: the two lowest candidates take the free engines in order
  reg  [      CH_IDX_W-1:0] first_index;
  reg  [      CH_IDX_W-1:0] second_index;
  reg  [               4:0] candidate_count;
  wire [        NUM_CH-1:0] first_mask;
  wire [        NUM_CH-1:0] rest_mask;
  wire [        NUM_CH-1:0] second_mask;
  wire [        NUM_CH-1:0] granted_mask;
  wire [   NUM_ENGINES-1:0] engine_busy;
  wire [   NUM_ENGINES-1:0] engine_start;
  wire [      CH_IDX_W-1:0] engine_channel  [0:NUM_ENGINES-1];
  wire [              15:0] engine_sequence [0:NUM_ENGINES-1];
  wire [               1:0] taken_inc;
  wire [               4:0] skipped_inc;
  reg  [              15:0] sequence_reg;
  reg                       older_reg;
  reg  [`KP_SLOT_IDX_W-1:0] engine_slot_reg [0:NUM_ENGINES-1];

  assign first_mask  = candidate_reg & (~candidate_reg + 1'b1);
  assign rest_mask   = candidate_reg & ~first_mask;
  assign second_mask = rest_mask & (~rest_mask + 1'b1);

  always @(*) begin
    first_index = {CH_IDX_W{1'b0}};
    second_index = {CH_IDX_W{1'b0}};
    candidate_count = 5'd0;
    for (index = 0; index < NUM_CH; index = index + 1) begin
      first_index = first_index | ({CH_IDX_W{first_mask[index]}} & index[CH_IDX_W-1:0]);
      second_index = second_index | ({CH_IDX_W{second_mask[index]}} & index[CH_IDX_W-1:0]);
      candidate_count = candidate_count + {4'd0, candidate_reg[index]};
    end
  end

  assign engine_start[0] = !engine_busy[0] && (|first_mask);
  assign engine_start[1] = !engine_busy[1] && (engine_busy[0] ? |first_mask : |second_mask);
  assign engine_channel[0] = first_index;
  assign engine_channel[1] = engine_busy[0] ? first_index : second_index;
  assign engine_sequence[0] = sequence_reg;
  assign engine_sequence[1] = sequence_reg + {15'd0, engine_start[0]};
  assign granted_mask = ({NUM_CH{engine_start[0]}} & first_mask) |
      ({NUM_CH{engine_start[1]}} & (engine_busy[0] ? first_mask : second_mask));
  assign taken_inc = {1'b0, engine_start[0]} + {1'b0, engine_start[1]};
  assign skipped_inc = candidate_count - {3'd0, taken_inc};

  always @(posedge clk) begin
    if (!rst_n) begin
      sequence_reg <= 16'd0;
      older_reg <= 1'b0;
    end else begin
      sequence_reg <= sequence_reg + {14'd0, taken_inc};
      if (engine_start[0]) begin
        older_reg <= engine_start[1] ? 1'b0 : 1'b1;
      end else if (engine_start[1]) begin
        older_reg <= 1'b0;
      end
    end
  end

  // Captured bits, known the cycle after the slot trigger
  reg [NUM_SLOTS-1:0] capture_valid_reg;
  reg [NUM_SLOTS-1:0] captured_reg;

  generate
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin : g_captured
      always @(posedge clk) begin
        if (!rst_n) begin
          capture_valid_reg[slot] <= 1'b0;
          captured_reg[slot] <= 1'b0;
        end else if (trigger_reg[slot]) begin
          capture_valid_reg[slot] <= 1'b1;
          captured_reg[slot] <= granted_mask[slot/`KP_SLOTS_PER_CH];
        end else if (slot_release[slot]) begin
          capture_valid_reg[slot] <= 1'b0;
          captured_reg[slot] <= 1'b0;
        end
      end
    end
  endgenerate

  assign capture_valid = capture_valid_reg;
  assign captured = captured_reg;

  // Engines
  wire [NUM_ENGINES-1:0] engine_valid;
  wire [NUM_ENGINES-1:0] engine_ready;
  wire [NUM_ENGINES-1:0] engine_last;
  wire [NUM_ENGINES-1:0] engine_capturing_unused;
  wire [     BEAT_W-1:0] engine_data             [0:NUM_ENGINES-1];

  generate
    for (engine = 0; engine < NUM_ENGINES; engine = engine + 1) begin : g_engine
      always @(posedge clk) begin
        if (!rst_n) begin
          engine_slot_reg[engine] <= {`KP_SLOT_IDX_W{1'b0}};
        end else if (engine_start[engine]) begin
          engine_slot_reg[engine] <= {
            engine_channel[engine], candidate_slot_reg[engine_channel[engine]]
          };
        end
      end

      kp_wave_engine u_engine (
          .clk           (clk),
          .rst_n         (rst_n),
          .start         (engine_start[engine]),
          .start_channel (engine_channel[engine]),
          .start_pre     (pre_reg),
          .start_length  (length_reg),
          .start_sequence(engine_sequence[engine]),
          .start_time    (slot_time[engine_slot_reg[engine]*TIME_W+:TIME_W]),
          .history_row   (history_row_reg),
          .busy          (engine_busy[engine]),
          .capturing     (engine_capturing_unused[engine]),
          .m_valid       (engine_valid[engine]),
          .m_ready       (engine_ready[engine]),
          .m_data        (engine_data[engine]),
          .m_last        (engine_last[engine])
      );
    end
  endgenerate

  // Trace stream. The first engine to offer a beat owns the stream until its
  // last beat, and engines that offer their first beats together go oldest first.
  reg  locked_reg;
  reg  owner_reg;
  wire pick;
  wire owner;
  wire stream_fire;

  assign pick = (&engine_valid) ? older_reg : engine_valid[1];
  assign owner = locked_reg ? owner_reg : pick;
  assign m_trc_valid = rst_n && engine_valid[owner];
  assign m_trc_data = engine_data[owner];
  assign m_trc_last = engine_last[owner];
  assign engine_ready[0] = m_trc_ready && !owner;
  assign engine_ready[1] = m_trc_ready && owner;
  assign stream_fire = m_trc_valid && m_trc_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      locked_reg <= 1'b0;
      owner_reg  <= 1'b0;
    end else begin
      if (!locked_reg && (|engine_valid)) begin
        locked_reg <= 1'b1;
        owner_reg  <= pick;
      end
      if (stream_fire && m_trc_last) begin
        locked_reg <= 1'b0;
      end
    end
  end

  // Counters
  wire [31:0] taken_count;
  wire [31:0] skipped_count;

  kp_dma_counter #(
      .INC_W(2)
  ) u_taken (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  (taken_inc),
      .count(taken_count)
  );

  kp_dma_counter #(
      .INC_W(5)
  ) u_skipped (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  (skipped_inc),
      .count(skipped_count)
  );

  // Register reads
  always @(*) begin
    access_rdata = 32'd0;
    if (access_prescale) begin
      access_rdata = {{(32 - PRESCALE_W) {1'b0}}, prescale_reg[access_channel]};
    end else if (access_page) begin
      case (access_offset)
        REG_SHAPE: access_rdata = {9'd0, pre_reg, 5'd0, length_reg};
        REG_STATUS: access_rdata = {30'd0, engine_busy};
        REG_SEQUENCE: access_rdata = {16'd0, sequence_reg};
        REG_TAKEN: access_rdata = taken_count;
        REG_SKIPPED: access_rdata = skipped_count;
        default: access_rdata = 32'd0;
      endcase
    end
  end

endmodule
