// Proof harness for kp_dma: the record ring's head, its bursts and its drop total
`include "kp_defs.vh"

module kp_dma_proof (
    input wire clk,

    // Free inputs
    input wire                    rst_n,
    input wire                    s_rec_valid,
    input wire                    s_reg_valid,
    input wire                    s_reg_write,
    input wire [             5:0] s_reg_word,
    input wire [            31:0] s_reg_wdata,
    input wire                    m_axi_awready,
    input wire                    m_axi_wready,
    input wire [`KP_AXI_ID_W-1:0] m_axi_bid,
    input wire [             1:0] m_axi_bresp,
    input wire                    m_axi_bvalid
);

  localparam OFFSET_W = 19;
  localparam QUEUE_DEPTH = `KP_MAX_OUTSTANDING;
  localparam QUEUE_IDX_W = 3;
  localparam COUNT_W = 34;
  localparam [31:0] COUNT_MAX = 32'hFFFF_FFFF;

  // Record ring words, offsets from its base
  localparam [5:0] WORD_SIZE = 6'h08;
  localparam [5:0] WORD_TAIL = 6'h10;
  localparam [5:0] WORD_CTRL = 6'h14;
  localparam [5:0] WORD_FLUSH = 6'h1C;

  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  // Unit under proof. Only the record ring carries traffic; the trace ring is
  // never written, so it stays disabled and empty. Outputs that no property
  // reads are left open, so that the write data drop out of the model.
  wire                      s_rec_ready;
  wire [`KP_REG_ADDR_W-1:0] s_reg_addr = {8'h02, 6'h00, s_reg_word};
  wire                      s_reg_ready;
  wire                      s_reg_error;
  wire [               7:0] rec_drop_items;
  wire [  `KP_AXI_ID_W-1:0] m_axi_awid;
  wire [`KP_AXI_ADDR_W-1:0] m_axi_awaddr;
  wire [               7:0] m_axi_awlen;
  wire                      m_axi_awvalid;
  wire                      m_axi_wlast;
  wire                      m_axi_wvalid;

  kp_dma dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_rec_valid   (s_rec_valid),
      .s_rec_ready   (s_rec_ready),
      .s_rec_data    ({`KP_REC_W{1'b0}}),
      .s_trc_valid   (1'b0),
      .s_trc_ready   (),
      .s_trc_data    ({`KP_AXI_DATA_W{1'b0}}),
      .s_trc_last    (1'b0),
      .s_reg_valid   (s_reg_valid),
      .s_reg_write   (s_reg_write),
      .s_reg_addr    (s_reg_addr),
      .s_reg_wdata   (s_reg_wdata),
      .s_reg_ready   (s_reg_ready),
      .s_reg_rdata   (),
      .s_reg_error   (s_reg_error),
      .irq_event     (),
      .rec_drop_items(rec_drop_items),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (),
      .m_axi_awburst (),
      .m_axi_awlock  (),
      .m_axi_awcache (),
      .m_axi_awprot  (),
      .m_axi_awqos   (),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (),
      .m_axi_wstrb   (),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  ()
  );

  // Ring registers as the host sees them, in 32-byte slots
  wire [        16:0] segments = dut.g_ring[0].u_ring.segments_reg;
  wire [OFFSET_W-1:0] head = dut.g_ring[0].u_ring.head_reg;
  wire [OFFSET_W-1:0] tail = dut.g_ring[0].u_ring.tail_reg;
  wire [        31:0] base = dut.g_ring[0].u_ring.base_reg;
  wire                stopped = dut.g_ring[0].u_ring.stopped_reg;
  wire                idle = dut.g_ring[0].u_ring.idle;
  wire [        31:0] written_count = dut.g_ring[0].u_ring.written_count;
  wire [        31:0] drop_full_count = dut.g_ring[0].u_ring.drop_full_count;
  wire [        31:0] drop_error_count = dut.g_ring[0].u_ring.drop_error_count;
  wire [        31:0] drop_disabled_count = dut.g_ring[0].u_ring.drop_disabled_count;
  wire [  OFFSET_W:0] ring_slots = {segments, 3'd0};

  // Slot distance from a to b going round the ring
  function automatic [OFFSET_W:0] ahead(input [OFFSET_W-1:0] from, input [OFFSET_W-1:0] to);
    ahead = (to >= from) ? {1'b0, to} - {1'b0, from} : {1'b0, to} + ring_slots - {1'b0, from};
  endfunction

  // Environment. Reset in the first cycle only, because the AXI side of the
  // harness is not reset with the unit.
  wire reg_done = s_reg_valid && s_reg_ready;
  wire reg_write_done = reg_done && s_reg_write && !s_reg_error;
  reg request_open_reg;
  reg [38:0] request_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      request_open_reg <= 1'b0;
    end else begin
      request_open_reg <= s_reg_valid && !s_reg_ready;
    end
    request_reg <= {s_reg_write, s_reg_word, s_reg_wdata};
  end

  // Record-ring bursts whose address is out, whose data is out, and whose
  // response has come, counted from reset
  reg [3:0] issued_reg;
  reg [3:0] data_done_reg;
  reg [3:0] answered_reg;
  wire aw_record = m_axi_awvalid && m_axi_awready && (m_axi_awid == `KP_AXI_ID_RECORD);
  wire w_last = m_axi_wvalid && m_axi_wready && m_axi_wlast;
  wire b_record = m_axi_bvalid && (m_axi_bid == `KP_AXI_ID_RECORD) && (issued_reg != answered_reg);

  always @(*) begin
    assume (rst_n == started);

    // A write holds until it is answered. Only SIZE, TAIL, RING_CTRL and
    // FLUSH_TIMEOUT are written, so the base stays 0, and reads are left out
    // because they move no record.
    if (request_open_reg) begin
      assume (s_reg_valid);
      assume ({s_reg_write, s_reg_word, s_reg_wdata} == request_reg);
    end
    assume (s_reg_write);
    assume ((s_reg_word == WORD_SIZE) || (s_reg_word == WORD_TAIL) || (s_reg_word == WORD_CTRL) ||
            (s_reg_word == WORD_FLUSH));

    // Small rings, short flush time-outs, and a host that moves the tail
    // only forward over what was written
    if (s_reg_valid && s_reg_write && (s_reg_word == WORD_SIZE)) begin
      assume (s_reg_wdata[31:8] <= 24'd2);
    end
    if (s_reg_valid && s_reg_write && (s_reg_word == WORD_FLUSH)) begin
      assume (s_reg_wdata[15:0] <= 16'd3);
    end
    if (s_reg_valid && s_reg_write && (s_reg_word == WORD_TAIL)) begin
      assume (s_reg_wdata[4:0] == 5'd0);
      assume (ahead(tail, s_reg_wdata[23:5]) <= ahead(tail, head));
    end

`ifdef KP_DMA_COVER
    // The cover task runs with the bus always ready to keep its search short
    assume (m_axi_awready && m_axi_wready);
`endif

    // A slave answers a burst only after its last beat. A response with no
    // burst out is allowed and must be ignored.
    if (m_axi_bvalid && (m_axi_bid == `KP_AXI_ID_RECORD) && (issued_reg != answered_reg)) begin
      assume (answered_reg != data_done_reg);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      issued_reg    <= 4'd0;
      data_done_reg <= 4'd0;
      answered_reg  <= 4'd0;
    end else begin
      issued_reg    <= issued_reg + {3'd0, aw_record};
      data_done_reg <= data_done_reg + {3'd0, w_last};
      answered_reg  <= answered_reg + {3'd0, b_record};
    end
  end

  wire [3:0] out_count = issued_reg - answered_reg;

  // Record-ring bursts in flight, in issue order, each kept as the slot after
  // its last record
  reg [OFFSET_W-1:0] queue_reg[0:QUEUE_DEPTH-1];
  wire [QUEUE_IDX_W-1:0] queue_head = answered_reg[QUEUE_IDX_W-1:0];

  wire [`KP_AXI_ADDR_W-1:0] aw_offset_bytes = m_axi_awaddr - {base, 8'h00};
  wire [OFFSET_W-1:0] aw_start = aw_offset_bytes[OFFSET_W+4:5];
  wire [3:0] aw_slots = m_axi_awlen[4:1] + 4'd1;
  wire [OFFSET_W:0] aw_reach = {1'b0, aw_start} + {{(OFFSET_W - 3) {1'b0}}, aw_slots};
  wire [OFFSET_W:0] aw_wrapped = (aw_reach >= ring_slots) ? aw_reach - ring_slots : aw_reach;
  wire [OFFSET_W-1:0] aw_end = aw_wrapped[OFFSET_W-1:0];

  always @(posedge clk) begin
    if (aw_record) begin
      queue_reg[issued_reg[QUEUE_IDX_W-1:0]] <= aw_end;
    end
  end

  // Where the next burst must start: after the last one, at 0 after a new
  // layout, and at the head when writing restarts after an error
  reg [OFFSET_W-1:0] next_start_reg;
  wire layout_write = reg_write_done && (s_reg_word == WORD_SIZE);
  wire restart = reg_write_done && (s_reg_word == WORD_CTRL) && s_reg_wdata[0] && stopped;

  always @(posedge clk) begin
    if (!rst_n || layout_write) begin
      next_start_reg <= {OFFSET_W{1'b0}};
    end else if (restart) begin
      next_start_reg <= head;
    end else if (aw_record) begin
      next_start_reg <= aw_end;
    end
  end

  // Counts, response and head a cycle back
  reg [COUNT_W-1:0] drop_sum_last_reg;
  reg [7:0] drop_items_last_reg;
  reg response_last_reg;
  reg response_okay_last_reg;
  reg [OFFSET_W-1:0] response_end_last_reg;
  reg layout_last_reg;
  reg [OFFSET_W-1:0] head_last_reg;
  reg checked_reg;
  wire [COUNT_W-1:0] drop_sum = {2'b00, drop_full_count} + {2'b00, drop_error_count} +
      {2'b00, drop_disabled_count};
  wire saturated = (written_count == COUNT_MAX) || (drop_full_count == COUNT_MAX) ||
      (drop_error_count == COUNT_MAX) || (drop_disabled_count == COUNT_MAX);

  always @(posedge clk) begin
    if (!rst_n) begin
      checked_reg <= 1'b0;
    end else begin
      checked_reg <= 1'b1;
    end
    drop_sum_last_reg      <= drop_sum;
    drop_items_last_reg    <= rec_drop_items;
    response_last_reg      <= b_record;
    response_okay_last_reg <= b_record && (m_axi_bresp[1] == 1'b0) && !stopped;
    response_end_last_reg  <= queue_reg[queue_head];
    layout_last_reg        <= layout_write;
    head_last_reg          <= head;
  end

  // Properties
  always @(*) begin
    if (started && checked_reg) begin
`ifdef KP_DMA_DROP_TOTAL
      // The drop total of a cycle is what the three drop counters take
      if (!saturated) assert (drop_sum == drop_sum_last_reg + {26'd0, drop_items_last_reg});
`endif
`ifdef KP_DMA_ORDER

      // The head moves only on an OKAY response, to the end of the oldest
      // burst in flight
      if (layout_last_reg) begin
        assert (head == {OFFSET_W{1'b0}});
      end else if (response_okay_last_reg) begin
        assert (head == response_end_last_reg);
      end else begin
        assert (head == head_last_reg);
      end
`endif
    end
  end

`ifdef KP_DMA_ORDER
  // Each burst starts where the last one ended, lies after the head and
  // stops one slot short of the tail, so no record is written twice, none is
  // skipped and no slot the host still owns is written
  always @(*) begin
    if (started && rst_n && aw_record) begin
      assert (aw_start == next_start_reg);
      assert (ahead(tail, aw_start) >= ahead(tail, head));
      assert (ahead(tail, aw_start) + {{(OFFSET_W - 3) {1'b0}}, aw_slots} < ring_slots);
      assert (aw_offset_bytes[`KP_AXI_ADDR_W-1:OFFSET_W+5] == 0);
      assert (aw_offset_bytes[4:0] == 5'd0);
      assert ({1'b0, aw_start} < ring_slots);
    end
  end
`endif

`ifdef KP_DMA_ORDER
  // Helper invariants, proved with the properties, so that k-induction
  // closes. They tie the harness's queue to the unit's bursts in flight and
  // keep the offsets in ring order from the tail: head, bursts, issue offset,
  // write offset.
  localparam ENTRY_W = OFFSET_W + 8;
  localparam RECORD_STAGE_SLOTS = 16;

  wire aw_pending = dut.aw_valid_reg && !dut.aw_ring_reg;
  wire [OFFSET_W-1:0] issue = dut.g_ring[0].u_ring.issue_reg;
  wire [OFFSET_W-1:0] write = dut.g_ring[0].u_ring.write_reg;
  wire [OFFSET_W-1:0] aw_offset = dut.aw_offset_reg;
  wire [3:0] aw_length = dut.aw_slots_reg;
  wire [ENTRY_W-1:0] entry[0:QUEUE_DEPTH-1];
  wire [QUEUE_IDX_W-1:0] newest = issued_reg[QUEUE_IDX_W-1:0] - 1'b1;
  wire frozen = dut.g_ring[0].u_ring.freeze;

  genvar index;
  generate
    for (index = 0; index < QUEUE_DEPTH; index = index + 1) begin : g_entry
      assign entry[index] = dut.g_ring[0].u_ring.u_inflight.mem_reg[index];
    end
  endgenerate

  // End of a burst from its offset and length, round the ring
  function automatic [OFFSET_W-1:0] burst_end(input [OFFSET_W-1:0] offset, input [3:0] length);
    reg [OFFSET_W:0] reach;
    begin
      reach = {1'b0, offset} + {{(OFFSET_W - 3) {1'b0}}, length};
      burst_end = (reach >= ring_slots) ? reach[OFFSET_W-1:0] - ring_slots[OFFSET_W-1:0] :
          reach[OFFSET_W-1:0];
    end
  endfunction

  integer slot;
  reg [QUEUE_IDX_W-1:0] age;
  reg [3:0] staged_age;

  always @(*) begin
    if (started && rst_n) begin
      assert (base == 32'd0);
      assert (segments <= 17'd2);
      assert (dut.g_ring[0].u_ring.last_segment_reg == segments[15:0] - 1'b1);
      assert (!dut.g_ring[1].u_ring.enable_reg);
      assert (!dut.aw_valid_reg || !dut.aw_ring_reg);
      assert (!dut.g_ring[0].u_ring.open_reg);
      assert (!stopped || !dut.g_ring[0].u_ring.enable_reg);
      if (!dut.g_ring[0].u_ring.enable_reg) assert (dut.g_ring[0].u_ring.unissued == 0);

      // Bursts in flight, in the unit's queue and in ours
      assert (out_count + {3'd0, aw_pending} <= 4'd8);
      assert (dut.g_ring[1].u_ring.inflight_reg == 4'd0);
      assert (dut.g_ring[1].u_ring.u_inflight.empty_reg);
      assert (dut.g_ring[0].u_ring.u_inflight.count_reg == out_count);
      assert (dut.g_ring[0].u_ring.u_inflight.read_index_reg == answered_reg[QUEUE_IDX_W-1:0]);
      assert (dut.g_ring[0].u_ring.u_inflight.write_index_reg == issued_reg[QUEUE_IDX_W-1:0]);
      assert (dut.g_ring[0].u_ring.u_inflight.empty_reg == (out_count == 4'd0));
      assert (dut.g_ring[0].u_ring.u_inflight.full_reg == (out_count == 4'd8));
      if (checked_reg) assert (dut.g_ring[0].u_ring.u_inflight.ready_reg == (out_count != 4'd8));
      assert (dut.g_ring[0].u_ring.inflight_reg == out_count + {3'd0, aw_pending});

      for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin
        age = slot[QUEUE_IDX_W-1:0] - answered_reg[QUEUE_IDX_W-1:0];
        if ({1'b0, age} < out_count) begin
          assert (entry[slot][7:4] == entry[slot][3:0]);
          assert (entry[slot][3:0] != 4'd0);
          assert ({2'b00, entry[slot][10:8]} + {1'b0, entry[slot][3:0]} <= 5'd8);
          assert ({1'b0, entry[slot][ENTRY_W-1:8]} < ring_slots);
          assert (queue_reg[slot] == burst_end(entry[slot][ENTRY_W-1:8], entry[slot][3:0]));
          assert (ahead(tail, head) <= ahead(tail, entry[slot][ENTRY_W-1:8]));
          assert (ahead(
              tail, entry[slot][ENTRY_W-1:8]
          ) + {{(OFFSET_W - 3) {1'b0}}, entry[slot][3:0]} <= ahead(
              tail, write
          ));
          if ({1'b0, age} + 4'd1 < out_count) begin
            assert (entry[(slot+1)%QUEUE_DEPTH][ENTRY_W-1:8] == queue_reg[slot]);
          end
          if (age == 0 && !stopped) begin
            assert (entry[slot][ENTRY_W-1:8] == head);
          end
        end
      end

      // Every staged record ends its item
      assert (dut.g_ring[0].u_ring.unissued_items_reg == dut.g_ring[0].u_ring.unissued);
      for (slot = 0; slot < RECORD_STAGE_SLOTS; slot = slot + 1) begin
        staged_age = slot[3:0] - dut.g_ring[0].u_ring.stage_issue_reg[3:0];
        if ({1'b0, staged_age} < dut.g_ring[0].u_ring.unissued) begin
          assert (dut.g_ring[0].u_ring.stage_end_reg[slot]);
        end
      end

      // Every record ends its item, so the end of the last item taken is
      // the issue offset
      assert (dut.g_ring[0].u_ring.taken_end_reg == issue);

      // The burst waiting for its address, then the issue offset
      if (aw_pending) begin
        assert (aw_offset == next_start_reg);
        assert (dut.aw_items_reg == aw_length);
        assert (dut.g_ring[0].u_ring.take_end_reg == aw_length);
        assert (aw_length != 4'd0);
        assert ({2'b00, aw_offset[2:0]} + {1'b0, aw_length} <= 5'd8);
        assert ({1'b0, aw_offset} < ring_slots);
        assert (dut.aw_addr_reg == {16'd0, aw_offset, 5'd0});
        assert (issue == burst_end(aw_offset, aw_length));
        assert (ahead(tail, head) <= ahead(tail, aw_offset));
        assert (ahead(
            tail, aw_offset
        ) + {{(OFFSET_W - 3) {1'b0}}, aw_length} <= ahead(
            tail, write
        ));
        if (out_count != 4'd0)
          assert (aw_offset == queue_reg[newest]);
          else if (!stopped) assert (aw_offset == head);
      end else begin
        assert (issue == next_start_reg);
        if (out_count != 4'd0)
          assert (issue == queue_reg[newest]);
          else if (!stopped) assert (issue == head);
      end

      // Offsets in ring order from the tail, with one slot always free
      if (segments == 17'd0) begin
        assert (head == 0 && tail == 0 && write == 0 && issue == 0);
        assert (out_count == 4'd0 && !aw_pending);
        assert (dut.g_ring[0].u_ring.free_reg == 0);
        assert (dut.g_ring[0].u_ring.unissued == 0);
      end else begin
        assert ({1'b0, head} < ring_slots && {1'b0, tail} < ring_slots);
        assert ({1'b0, write} < ring_slots && {1'b0, issue} < ring_slots);
        assert (ahead(tail, head) <= ahead(tail, issue));
        assert (ahead(tail, issue) <= ahead(tail, write));
        assert (ahead(tail, write) < ring_slots);
        assert (ahead(issue, write) == {{(OFFSET_W - 4) {1'b0}}, dut.g_ring[0].u_ring.unissued});
        if (!frozen && dut.g_ring[0].u_ring.enable_reg && !stopped) begin
          assert (dut.g_ring[0].u_ring.free_reg == ring_slots - 1'b1 - ahead(tail, write));
        end
      end
      if (!frozen) assert (dut.g_ring[0].u_ring.issue_addr_reg == {16'd0, issue, 5'd0});
    end
  end
`endif

  // Reachability
  always @(*) begin
    if (started && checked_reg) begin
      cover (response_okay_last_reg && (head != head_last_reg) && (out_count != 4'd0));
      cover (response_last_reg && stopped);
      cover (restart);
      cover ((drop_full_count != 32'd0) && (written_count != 32'd0));
      cover (idle && (drop_disabled_count != 32'd0) && (written_count != 32'd0));
    end
  end

endmodule
