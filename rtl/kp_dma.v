// AXI4 write master for the record and trace rings
//
// Each ring stages its items and offers bursts, and a round-robin arbiter loads
// one burst at a time into the address register, with at most eight bursts in
// flight. After its address handshake a burst queues for the write data
// sequencer, which reads the ring's staging one beat per cycle, so write data
// follow address order. A write response is matched by its ID to the oldest
// burst of that ring in the cycle it arrives.
`include "kp_defs.vh"

module kp_dma (
    input wire clk,
    input wire rst_n,

    // Record stream
    input  wire                 s_rec_valid,
    output wire                 s_rec_ready,
    input  wire [`KP_REC_W-1:0] s_rec_data,

    // Trace stream
    input  wire                      s_trc_valid,
    output wire                      s_trc_ready,
    input  wire [`KP_AXI_DATA_W-1:0] s_trc_data,
    input  wire                      s_trc_last,

    // Register port
    input  wire                      s_reg_valid,
    input  wire                      s_reg_write,
    input  wire [`KP_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [              31:0] s_reg_wdata,
    output wire                      s_reg_ready,
    output wire [              31:0] s_reg_rdata,
    output wire                      s_reg_error,

    // Interrupt events: record threshold, record error, trace threshold,
    // trace error, ring drop
    output wire [4:0] irq_event,

    // Records dropped at the record ring in the previous cycle
    output wire [7:0] rec_drop_items,

    // AXI4 write master
    output wire [  `KP_AXI_ID_W-1:0] m_axi_awid,
    output wire [`KP_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [               7:0] m_axi_awlen,
    output wire [               2:0] m_axi_awsize,
    output wire [               1:0] m_axi_awburst,
    output wire                      m_axi_awlock,
    output wire [               3:0] m_axi_awcache,
    output wire [               2:0] m_axi_awprot,
    output wire [               3:0] m_axi_awqos,
    output wire                      m_axi_awvalid,
    input  wire                      m_axi_awready,
    output wire [`KP_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`KP_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                      m_axi_wlast,
    output wire                      m_axi_wvalid,
    input  wire                      m_axi_wready,
    input  wire [  `KP_AXI_ID_W-1:0] m_axi_bid,
    input  wire [               1:0] m_axi_bresp,
    input  wire                      m_axi_bvalid,
    output wire                      m_axi_bready
);

  localparam NUM_RINGS = 2;
  localparam RING_RECORD = 0;
  localparam RING_TRACE = 1;
  localparam RECORD_STAGE_SLOTS = 16;
  localparam TRACE_STAGE_SLOTS = 8;
  localparam OFFSET_W = 19;
  localparam LEN_W = 4;
  localparam BEAT_W = `KP_AXI_DATA_W;
  localparam SLOT_W = `KP_REC_W;
  localparam WORDER_W = 1 + LEN_W;
  localparam WOUT_W = 1 + BEAT_W;
  localparam WOUT_DEPTH = 4;
  localparam WOUT_COUNT_W = 3;

  localparam [2:0] AXI_SIZE_16 = 3'd4;
  localparam [1:0] AXI_BURST_INCR = 2'b01;
  localparam [3:0] AXI_CACHE_BUFFERABLE = 4'b0011;
  localparam [3:0] MAX_INFLIGHT = `KP_MAX_OUTSTANDING;
  localparam [11:0] DMA_PAGE = 12'h020;
  localparam [7:0] PROTOCOL_ERRORS_OFFSET = 8'h80;

  // Register access states
  localparam [1:0] ACCESS_IDLE = 2'd0;
  localparam [1:0] ACCESS_READ = 2'd1;
  localparam [1:0] ACCESS_DONE = 2'd2;

  genvar ring;

  // Register access
  reg  [               1:0] access_state_reg;
  reg                       access_write_reg;
  reg  [`KP_REG_ADDR_W-1:0] access_addr_reg;
  reg  [              31:0] access_wdata_reg;
  reg  [              31:0] access_rdata_reg;
  wire                      access_page;
  wire                      access_ring_word;
  wire                      access_ring;
  wire [               3:0] access_index;
  wire                      access_done;
  wire                      access_refuse;
  wire [              31:0] protocol_count;

  // Ring interfaces
  wire [     NUM_RINGS-1:0] ring_valid;
  wire [     NUM_RINGS-1:0] ring_ready;
  wire [        SLOT_W-1:0] ring_data           [0:NUM_RINGS-1];
  wire [     NUM_RINGS-1:0] ring_start;
  wire [     NUM_RINGS-1:0] ring_end;
  wire [               8:0] ring_slots          [0:NUM_RINGS-1];
  wire [     NUM_RINGS-1:0] ring_freeze;
  wire [     NUM_RINGS-1:0] ring_commit;
  wire [              31:0] ring_rdata          [0:NUM_RINGS-1];
  wire [     NUM_RINGS-1:0] ring_refuse;
  wire [     NUM_RINGS-1:0] take_request;
  wire [     NUM_RINGS-1:0] take_grant;
  wire [`KP_AXI_ADDR_W-1:0] take_addr           [0:NUM_RINGS-1];
  wire [      OFFSET_W-1:0] take_offset         [0:NUM_RINGS-1];
  wire [         LEN_W-1:0] take_slots          [0:NUM_RINGS-1];
  wire [         LEN_W-1:0] take_items          [0:NUM_RINGS-1];
  wire [     NUM_RINGS-1:0] aw_done;
  wire [     NUM_RINGS-1:0] w_read;
  wire [        SLOT_W-1:0] w_slot              [0:NUM_RINGS-1];
  wire [     NUM_RINGS-1:0] b_hit;
  wire [     NUM_RINGS-1:0] b_outstanding;
  wire [               3:0] ring_inflight       [0:NUM_RINGS-1];
  wire [     NUM_RINGS-1:0] ring_threshold;
  wire [     NUM_RINGS-1:0] ring_error;
  wire [     NUM_RINGS-1:0] ring_drop;
  wire [               7:0] ring_drop_items     [0:NUM_RINGS-1];

  // Trace beats paired into slots
  reg                       trace_low_valid_reg;
  reg  [        BEAT_W-1:0] trace_low_reg;
  reg                       trace_low_last_reg;
  reg                       trace_busy_reg;
  wire [              11:0] trace_samples;

  // Address channel
  reg                       aw_valid_reg;
  reg                       aw_ring_reg;
  reg  [`KP_AXI_ADDR_W-1:0] aw_addr_reg;
  reg  [      OFFSET_W-1:0] aw_offset_reg;
  reg  [         LEN_W-1:0] aw_slots_reg;
  reg  [         LEN_W-1:0] aw_items_reg;
  reg                       last_grant_reg;
  wire                      aw_fire;
  wire                      take_allowed;
  wire [               4:0] inflight_total;

  // Write data
  wire                      worder_valid;
  wire                      worder_ready_unused;
  wire [               3:0] worder_count_unused;
  wire                      worder_full_unused;
  wire                      worder_empty_unused;
  wire                      wout_ready_unused;
  wire                      wout_full_unused;
  wire                      wout_empty_unused;
  wire                      worder_pop;
  wire [      WORDER_W-1:0] worder_data;
  reg                       seq_active_reg;
  reg                       seq_ring_reg;
  reg  [         LEN_W-1:0] seq_beats_reg;
  reg                       seq_high_reg;
  reg                       read_pending_reg;
  reg                       read_ring_reg;
  reg                       read_high_reg;
  reg                       read_last_reg;
  wire                      seq_read;
  wire                      seq_last;
  wire [        SLOT_W-1:0] read_slot;
  wire [        BEAT_W-1:0] read_beat;
  wire [  WOUT_COUNT_W-1:0] wout_count;
  wire                      wout_valid;
  wire [        WOUT_W-1:0] wout_data;

  // Write responses
  wire                      b_stray;

  // Register access: capture, read, then complete
  always @(posedge clk) begin
    if (!rst_n) begin
      access_state_reg <= ACCESS_IDLE;
      access_write_reg <= 1'b0;
      access_addr_reg  <= {`KP_REG_ADDR_W{1'b0}};
      access_wdata_reg <= 32'd0;
      access_rdata_reg <= 32'd0;
    end else begin
      case (access_state_reg)
        ACCESS_IDLE: begin
          if (s_reg_valid) begin
            access_state_reg <= ACCESS_READ;
            access_write_reg <= s_reg_write;
            access_addr_reg  <= s_reg_addr;
            access_wdata_reg <= s_reg_wdata;
          end
        end
        ACCESS_READ: begin
          access_state_reg <= ACCESS_DONE;
          if (!access_page) begin
            access_rdata_reg <= 32'd0;
          end else if (access_ring_word) begin
            access_rdata_reg <= ring_rdata[access_ring];
          end else if (access_addr_reg[7:0] == PROTOCOL_ERRORS_OFFSET) begin
            access_rdata_reg <= protocol_count;
          end else begin
            access_rdata_reg <= 32'd0;
          end
        end
        default: access_state_reg <= ACCESS_IDLE;
      endcase
    end
  end

  assign access_page = access_addr_reg[`KP_REG_ADDR_W-1:8] == DMA_PAGE;
  assign access_ring_word = access_page && !access_addr_reg[7];
  assign access_ring = access_addr_reg[6];
  assign access_index = access_addr_reg[5:2];
  assign access_done = access_state_reg == ACCESS_DONE;
  assign access_refuse = access_write_reg && access_ring_word && ring_refuse[access_ring];

  assign s_reg_ready = rst_n && access_done;
  assign s_reg_rdata = access_write_reg ? 32'd0 : access_rdata_reg;
  assign s_reg_error = rst_n && access_done && access_refuse;

  // Trace pairing. The slot count comes from the sample count in the header,
  // so a trace that does not fit is refused whole at its first slot.
  assign trace_samples = trace_low_reg[75:64];
  assign ring_valid[RING_TRACE] = trace_low_valid_reg && (trace_low_last_reg || s_trc_valid);
  assign ring_data[RING_TRACE] = {trace_low_last_reg ? {BEAT_W{1'b0}} : s_trc_data, trace_low_reg};
  assign ring_start[RING_TRACE] = !trace_busy_reg;
  assign ring_end[RING_TRACE] = trace_low_last_reg || s_trc_last;
  assign ring_slots[RING_TRACE] = 9'd1 + {1'b0, trace_samples[11:4]} +
      {8'd0, trace_samples[3:0] != 4'd0};
  assign s_trc_ready = rst_n &&
      (!trace_low_valid_reg || (!trace_low_last_reg && ring_ready[RING_TRACE]));

  always @(posedge clk) begin
    if (!rst_n) begin
      trace_low_valid_reg <= 1'b0;
      trace_low_reg       <= {BEAT_W{1'b0}};
      trace_low_last_reg  <= 1'b0;
      trace_busy_reg      <= 1'b0;
    end else begin
      if (ring_valid[RING_TRACE] && ring_ready[RING_TRACE]) begin
        trace_low_valid_reg <= 1'b0;
        trace_busy_reg <= !ring_end[RING_TRACE];
      end else if (s_trc_valid && s_trc_ready && !trace_low_valid_reg) begin
        trace_low_valid_reg <= 1'b1;
        trace_low_reg <= s_trc_data;
        trace_low_last_reg <= s_trc_last;
      end
    end
  end

  // Records
  assign ring_valid[RING_RECORD] = s_rec_valid;
  assign ring_data[RING_RECORD] = s_rec_data;
  assign ring_start[RING_RECORD] = 1'b1;
  assign ring_end[RING_RECORD] = 1'b1;
  assign ring_slots[RING_RECORD] = 9'd1;
  assign s_rec_ready = rst_n && ring_ready[RING_RECORD];

  // Arbiter
  assign inflight_total = {1'b0, ring_inflight[RING_RECORD]} + {1'b0, ring_inflight[RING_TRACE]};
  assign take_allowed = !aw_valid_reg && (inflight_total < {1'b0, MAX_INFLIGHT});
  assign take_grant[RING_RECORD] = take_allowed && take_request[RING_RECORD] &&
      (!take_request[RING_TRACE] || last_grant_reg);
  assign take_grant[RING_TRACE] = take_allowed && take_request[RING_TRACE] &&
      (!take_request[RING_RECORD] || !last_grant_reg);
  assign aw_fire = aw_valid_reg && m_axi_awready;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_reg   <= 1'b0;
      aw_ring_reg    <= 1'b0;
      aw_addr_reg    <= {`KP_AXI_ADDR_W{1'b0}};
      aw_offset_reg  <= {OFFSET_W{1'b0}};
      aw_slots_reg   <= {LEN_W{1'b0}};
      aw_items_reg   <= {LEN_W{1'b0}};
      last_grant_reg <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_valid_reg <= 1'b0;
      end
      if (|take_grant) begin
        aw_valid_reg   <= 1'b1;
        aw_ring_reg    <= take_grant[RING_TRACE];
        aw_addr_reg    <= take_addr[take_grant[RING_TRACE]];
        aw_offset_reg  <= take_offset[take_grant[RING_TRACE]];
        aw_slots_reg   <= take_slots[take_grant[RING_TRACE]];
        aw_items_reg   <= take_items[take_grant[RING_TRACE]];
        last_grant_reg <= take_grant[RING_TRACE];
      end
    end
  end

  assign m_axi_awid    = {{(`KP_AXI_ID_W - 1) {1'b0}}, aw_ring_reg};
  assign m_axi_awaddr  = aw_addr_reg;
  assign m_axi_awlen   = {3'd0, aw_slots_reg, 1'b1} - 8'd2;
  assign m_axi_awsize  = AXI_SIZE_16;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = AXI_CACHE_BUFFERABLE;
  assign m_axi_awprot  = 3'd0;
  assign m_axi_awqos   = 4'd0;
  assign m_axi_awvalid = rst_n && aw_valid_reg;

  // Bursts waiting for write data, in address order
  kp_fifo #(
      .WIDTH(WORDER_W),
      .DEPTH(`KP_MAX_OUTSTANDING)
  ) u_worder (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(aw_fire),
      .s_ready(worder_ready_unused),
      .s_data ({aw_ring_reg, aw_slots_reg}),
      .m_valid(worder_valid),
      .m_ready(worder_pop),
      .m_data (worder_data),
      .count  (worder_count_unused),
      .full   (worder_full_unused),
      .empty  (worder_empty_unused)
  );

  // Write data sequencer. A read is issued only while the output queue has
  // room for it and for the read still in the memory, so no beat is lost. The
  // next burst is taken with the last read of the current one.
  assign worder_pop = worder_valid && (!seq_active_reg || (seq_read && seq_last));
  assign seq_read   = seq_active_reg && ({1'b0, wout_count} + {3'd0, read_pending_reg} <= 4'd2);
  assign seq_last   = seq_high_reg && (seq_beats_reg == 4'd1);

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_active_reg   <= 1'b0;
      seq_ring_reg     <= 1'b0;
      seq_beats_reg    <= {LEN_W{1'b0}};
      seq_high_reg     <= 1'b0;
      read_pending_reg <= 1'b0;
      read_ring_reg    <= 1'b0;
      read_high_reg    <= 1'b0;
      read_last_reg    <= 1'b0;
    end else begin
      if (worder_pop) begin
        seq_active_reg <= 1'b1;
        seq_ring_reg   <= worder_data[WORDER_W-1];
        seq_beats_reg  <= worder_data[LEN_W-1:0];
        seq_high_reg   <= 1'b0;
      end else if (seq_read) begin
        seq_high_reg <= !seq_high_reg;
        if (seq_high_reg) begin
          seq_beats_reg <= seq_beats_reg - 1'b1;
        end
        if (seq_last) begin
          seq_active_reg <= 1'b0;
        end
      end

      read_pending_reg <= seq_read;
      read_ring_reg    <= seq_ring_reg;
      read_high_reg    <= seq_high_reg;
      read_last_reg    <= seq_last;
    end
  end

  assign w_read[RING_RECORD] = seq_read && !seq_ring_reg;
  assign w_read[RING_TRACE]  = seq_read && seq_ring_reg;
  assign read_slot           = w_slot[read_ring_reg];
  assign read_beat           = read_high_reg ? read_slot[SLOT_W-1:BEAT_W] : read_slot[BEAT_W-1:0];

  kp_fifo #(
      .WIDTH(WOUT_W),
      .DEPTH(WOUT_DEPTH)
  ) u_wout (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(read_pending_reg),
      .s_ready(wout_ready_unused),
      .s_data ({read_last_reg, read_beat}),
      .m_valid(wout_valid),
      .m_ready(m_axi_wready),
      .m_data (wout_data),
      .count  (wout_count),
      .full   (wout_full_unused),
      .empty  (wout_empty_unused)
  );

  assign m_axi_wdata = wout_data[BEAT_W-1:0];
  assign m_axi_wlast = wout_data[WOUT_W-1];
  assign m_axi_wstrb = {`KP_AXI_STRB_W{1'b1}};
  assign m_axi_wvalid = rst_n && wout_valid;

  // Write responses are always taken
  assign m_axi_bready = rst_n;
  assign b_hit[RING_RECORD] = m_axi_bvalid && (m_axi_bid == `KP_AXI_ID_RECORD) &&
      b_outstanding[RING_RECORD];
  assign b_hit[RING_TRACE] = m_axi_bvalid && (m_axi_bid == `KP_AXI_ID_TRACE) &&
      b_outstanding[RING_TRACE];
  assign b_stray = rst_n && m_axi_bvalid && !(|b_hit);

  kp_dma_counter #(
      .INC_W(1)
  ) u_protocol_errors (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  (b_stray),
      .count(protocol_count)
  );

  // Rings
  generate
    for (ring = 0; ring < NUM_RINGS; ring = ring + 1) begin : g_ring
      assign ring_freeze[ring] = access_write_reg && access_ring_word && (access_ring == ring) &&
          (access_state_reg != ACCESS_IDLE);
      assign ring_commit[ring] = ring_freeze[ring] && access_done && !ring_refuse[ring];
      assign aw_done[ring] = aw_fire && (aw_ring_reg == ring);

      kp_dma_ring #(
          .STAGE_SLOTS((ring == RING_RECORD) ? RECORD_STAGE_SLOTS : TRACE_STAGE_SLOTS)
      ) u_ring (
          .clk          (clk),
          .rst_n        (rst_n),
          .s_valid      (ring_valid[ring]),
          .s_ready      (ring_ready[ring]),
          .s_data       (ring_data[ring]),
          .s_start      (ring_start[ring]),
          .s_end        (ring_end[ring]),
          .s_slots      (ring_slots[ring]),
          .reg_freeze   (ring_freeze[ring]),
          .reg_commit   (ring_commit[ring]),
          .reg_index    (access_index),
          .reg_wdata    (access_wdata_reg),
          .reg_rdata    (ring_rdata[ring]),
          .reg_refuse   (ring_refuse[ring]),
          .take_request (take_request[ring]),
          .take_grant   (take_grant[ring]),
          .take_addr    (take_addr[ring]),
          .take_offset  (take_offset[ring]),
          .take_slots   (take_slots[ring]),
          .take_items   (take_items[ring]),
          .aw_done      (aw_done[ring]),
          .aw_offset    (aw_offset_reg),
          .aw_items     (aw_items_reg),
          .w_read       (w_read[ring]),
          .w_high       (seq_high_reg),
          .w_slot       (w_slot[ring]),
          .b_hit        (b_hit[ring]),
          .b_resp       (m_axi_bresp),
          .b_outstanding(b_outstanding[ring]),
          .inflight     (ring_inflight[ring]),
          .irq_threshold(ring_threshold[ring]),
          .irq_error    (ring_error[ring]),
          .irq_drop     (ring_drop[ring]),
          .drop_items   (ring_drop_items[ring])
      );
    end
  endgenerate

  assign rec_drop_items = ring_drop_items[RING_RECORD];

  assign irq_event = {
    |ring_drop,
    ring_error[RING_TRACE],
    ring_threshold[RING_TRACE],
    ring_error[RING_RECORD],
    ring_threshold[RING_RECORD]
  };

endmodule
