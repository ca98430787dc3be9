// One host ring of the DMA master: registers, staging, bursts and responses
//
// Items arrive as 32-byte slots, are checked against the free space at their
// first slot and are staged in order. The staged slots up to the next 256-byte
// boundary form the next burst, offered to the arbiter once it reaches that
// boundary or its flush timer runs out. Write responses retire bursts in issue
// order and move the head to the end of the last whole item in the burst, or
// stop the ring. Offsets count 32-byte slots.
`include "kp_defs.vh"

module kp_dma_ring #(
    parameter STAGE_SLOTS = 16
) (
    input wire clk,
    input wire rst_n,

    // Item slots
    input  wire                 s_valid,
    output wire                 s_ready,
    input  wire [`KP_REC_W-1:0] s_data,
    input  wire                 s_start,
    input  wire                 s_end,
    input  wire [          8:0] s_slots,

    // Register access
    input  wire        reg_freeze,
    input  wire        reg_commit,
    input  wire [ 3:0] reg_index,
    input  wire [31:0] reg_wdata,
    output reg  [31:0] reg_rdata,
    output wire        reg_refuse,

    // Next burst
    output wire                      take_request,
    input  wire                      take_grant,
    output wire [`KP_AXI_ADDR_W-1:0] take_addr,
    output wire [              18:0] take_offset,
    output wire [               3:0] take_slots,
    output wire [               3:0] take_items,

    // Address handshake of this ring's burst
    input wire        aw_done,
    input wire [18:0] aw_offset,
    input wire [ 3:0] aw_items,

    // Staging reads for write data
    input  wire                 w_read,
    input  wire                 w_high,
    output wire [`KP_REC_W-1:0] w_slot,

    // Write responses
    input  wire       b_hit,
    input  wire [1:0] b_resp,
    output wire       b_outstanding,

    // Status and interrupts
    output wire [3:0] inflight,
    output wire       irq_threshold,
    output wire       irq_error,
    output wire       irq_drop,
    output wire [7:0] drop_items
);

  localparam OFFSET_W = 19;
  localparam SEGMENT_W = 16;
  localparam SIZE_W = 17;
  localparam FREE_W = 20;
  localparam TIMER_W = 16;
  localparam LEN_W = 4;
  localparam STAGE_IDX_W = $clog2(STAGE_SLOTS);
  localparam PTR_W = STAGE_IDX_W + 1;
  localparam BURST_SLOTS = 8;
  localparam ENTRY_W = OFFSET_W + 2 * LEN_W;

  localparam [PTR_W-1:0] STAGE_FULL = STAGE_SLOTS;
  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [TIMER_W-1:0] TIMER_MAX = {TIMER_W{1'b1}};
  localparam [23:0] SIZE_LIMIT = 24'h01_0000;

  // Item outcomes
  localparam [1:0] MODE_ACCEPT = 2'd0;
  localparam [1:0] MODE_FULL = 2'd1;
  localparam [1:0] MODE_DISABLED = 2'd2;
  localparam [1:0] MODE_ERROR = 2'd3;

  // Register words
  localparam [3:0] REG_BASE_LO = 4'd0;
  localparam [3:0] REG_BASE_HI = 4'd1;
  localparam [3:0] REG_SIZE = 4'd2;
  localparam [3:0] REG_HEAD = 4'd3;
  localparam [3:0] REG_TAIL = 4'd4;
  localparam [3:0] REG_CTRL = 4'd5;
  localparam [3:0] REG_STATUS = 4'd6;
  localparam [3:0] REG_FLUSH = 4'd7;
  localparam [3:0] REG_THRESHOLD = 4'd8;
  localparam [3:0] REG_ERR_LO = 4'd9;
  localparam [3:0] REG_ERR_HI = 4'd10;
  localparam [3:0] REG_WRITTEN = 4'd11;
  localparam [3:0] REG_DROP_FULL = 4'd12;
  localparam [3:0] REG_DROP_ERROR = 4'd13;
  localparam [3:0] REG_DROP_DISABLED = 4'd14;

  localparam [15:0] FLUSH_RESET = 16'd256;

  // Configuration
  reg     [              31:0] base_reg;
  reg     [        SIZE_W-1:0] segments_reg;
  reg     [     SEGMENT_W-1:0] last_segment_reg;
  reg     [              15:0] flush_reg;
  reg     [              15:0] flush_last_reg;
  reg     [              23:0] threshold_reg;
  reg                          enable_reg;
  reg                          stopped_reg;
  reg                          full_flag_reg;

  // Ring offsets
  reg     [      OFFSET_W-1:0] head_reg;
  reg     [      OFFSET_W-1:0] tail_reg;
  reg     [      OFFSET_W-1:0] write_reg;
  reg     [      OFFSET_W-1:0] issue_reg;
  reg     [`KP_AXI_ADDR_W-1:0] issue_addr_reg;
  reg     [              31:0] next_segment_reg;
  reg     [        FREE_W-1:0] free_reg;

  // Staging
  reg     [         PTR_W-1:0] stage_write_reg;
  reg     [         PTR_W-1:0] stage_issue_reg;
  reg     [         PTR_W-1:0] stage_read_reg;
  reg     [   STAGE_SLOTS-1:0] stage_end_reg;
  reg     [         PTR_W-1:0] unissued_items_reg;
  reg     [       TIMER_W-1:0] timer_reg;
  reg                          timer_expired_reg;
  reg     [               1:0] item_mode_reg;
  reg     [               3:0] inflight_reg;

  // Error capture
  reg     [      OFFSET_W-1:0] err_offset_reg;
  reg     [               1:0] err_resp_reg;
  reg                          err_pending_reg;
  reg     [`KP_AXI_ADDR_W-1:0] err_addr_reg;
  reg                          irq_error_reg;

  // Free space and address recompute
  reg     [               1:0] recompute_reg;
  reg     [        FREE_W-1:0] diff_reg;
  reg     [              31:0] segment_addr_reg;

  // Threshold level
  reg     [        FREE_W-1:0] level_diff_reg;
  reg     [      OFFSET_W-1:0] level_used_reg;
  reg                          threshold_hit_reg;

  // Counts
  wire    [              31:0] written_count;
  wire    [              31:0] drop_full_count;
  wire    [              31:0] drop_error_count;
  wire    [              31:0] drop_disabled_count;

  reg     [               1:0] mode;
  reg     [         LEN_W-1:0] staged_items;
  reg     [         LEN_W-1:0] segment_items_reg;
  reg     [         LEN_W-1:0] take_end;
  reg     [         LEN_W-1:0] take_end_reg;
  reg     [   STAGE_IDX_W-1:0] scan_index;

  wire                         freeze;
  wire                         fire;
  wire                         stage_fire;
  wire                         end_fire;
  wire    [         PTR_W-1:0] stage_count;
  wire    [         PTR_W-1:0] unissued;
  wire    [         LEN_W-1:0] to_boundary;
  wire                         segment_complete;
  wire    [         LEN_W-1:0] take_len;
  wire    [       TIMER_W-1:0] timer_step;
  wire                         timer_restart;
  wire                         take;
  wire                         issue_wrap;
  wire    [     SEGMENT_W-1:0] issue_segment_next;
  wire    [      OFFSET_W-1:0] issue_next;
  wire    [         PTR_W-1:0] stage_issue_next;
  wire    [      OFFSET_W-1:0] take_item_end;
  reg     [      OFFSET_W-1:0] taken_end_reg;
  wire                         write_wrap;
  wire    [      OFFSET_W-1:0] write_step;
  wire    [         PTR_W-1:0] unissued_after_take;
  wire                         starts_burst;
  wire                         end_in_segment;
  wire    [         PTR_W-1:0] unissued_items_kept;
  wire    [         PTR_W-1:0] unissued_items_next;
  wire    [              31:0] next_segment_base;
  wire                         idle;
  wire                         open_start;
  wire                         take_reaches_open;
  wire                         cut_issued;
  reg                          open_reg;
  reg                          open_issued_reg;
  reg     [         PTR_W-1:0] open_ahead_reg;
  reg     [      OFFSET_W-1:0] open_offset_reg;
  reg     [         PTR_W-1:0] open_stage_reg;
  wire                         cut_full;

  wire                         entry_valid;
  wire    [       ENTRY_W-1:0] entry;
  wire    [      OFFSET_W-1:0] entry_offset;
  wire    [         LEN_W-1:0] entry_items;
  wire    [         LEN_W-1:0] entry_end;
  wire                         resp_error;
  wire                         error_now;
  wire                         head_wrap;
  wire                         ctrl_write;
  wire                         enable_now;
  wire                         disable_now;
  wire                         zero_now;
  wire                         rollback;
  wire    [        FREE_W-1:0] ring_last;
  wire    [               3:0] inflight_next;

  wire                         size_bad;
  wire                         tail_bad;
  wire                         layout_write;

  wire    [      OFFSET_W-1:0] level_wrapped;

  wire                         inflight_ready_unused;
  wire    [               3:0] inflight_count_unused;
  wire                         inflight_full_unused;
  wire                         inflight_empty_unused;

  integer                      slot;

  // A register write or a cut item holds the ring, with no staging and no
  // burst, until the free space is recomputed two cycles after it. The
  // subtraction of tail from write offset would not fit beside the full check
  // in one cycle.
  assign freeze = reg_freeze || (|recompute_reg);

  // Item outcome, decided at the first slot
  always @* begin
    if (s_start) begin
      if (stopped_reg) begin
        mode = MODE_ERROR;
      end else if (!enable_reg) begin
        mode = MODE_DISABLED;
      end else if (free_reg < {{(FREE_W - 9) {1'b0}}, s_slots}) begin
        mode = MODE_FULL;
      end else begin
        mode = MODE_ACCEPT;
      end
    end else begin
      mode = item_mode_reg;
      if (item_mode_reg == MODE_ACCEPT) begin
        if (stopped_reg) begin
          mode = MODE_ERROR;
        end else if (!enable_reg) begin
          mode = MODE_DISABLED;
        end else if (free_reg == {FREE_W{1'b0}}) begin
          mode = MODE_FULL;
        end
      end
    end
  end

  assign stage_count = stage_write_reg - stage_read_reg;
  assign s_ready = !freeze && (stage_count != STAGE_FULL);
  assign fire = s_valid && s_ready;
  assign stage_fire = fire && (mode == MODE_ACCEPT);
  assign end_fire = fire && s_end;

  // Next burst
  assign unissued = stage_write_reg - stage_issue_reg;
  assign to_boundary = 4'd8 - {1'b0, issue_reg[2:0]};
  assign segment_complete = unissued >= {{(PTR_W - LEN_W) {1'b0}}, to_boundary};
  assign take_len = segment_complete ? to_boundary : unissued[LEN_W-1:0];
  assign take_request = enable_reg && !freeze && (unissued != {PTR_W{1'b0}}) &&
      (segment_complete || timer_expired_reg);
  assign take = take_request && take_grant;
  assign issue_wrap = segment_complete && (issue_reg[OFFSET_W-1:3] == last_segment_reg);
  // A full segment moves the issue offset to the next boundary, and a burst
  // short of it stays inside the segment, so only the slot bits see take_len.
  assign issue_segment_next = issue_reg[OFFSET_W-1:3] + 1'b1;
  assign issue_next = !take ? issue_reg : issue_wrap ? {OFFSET_W{1'b0}} :
      segment_complete ? {issue_segment_next, 3'd0} :
      {issue_reg[OFFSET_W-1:3], issue_reg[2:0] + take_len[2:0]};
  assign stage_issue_next = take ? stage_issue_reg + {{(PTR_W - LEN_W) {1'b0}}, take_len} :
      stage_issue_reg;

  // End of the last item in a burst. When the burst's last slot ends no
  // item, that end lies short of the segment boundary, so only the slot bits
  // see take_end.
  assign take_item_end = (take_end == take_len) ? issue_next :
      {issue_reg[OFFSET_W-1:3], issue_reg[2:0] + take_end[2:0]};

  // Items that end inside the burst, and the slots up to the last such end
  always @* begin
    staged_items = {LEN_W{1'b0}};
    take_end = {LEN_W{1'b0}};
    for (slot = 0; slot < BURST_SLOTS; slot = slot + 1) begin
      scan_index = stage_issue_reg[STAGE_IDX_W-1:0] + slot[STAGE_IDX_W-1:0];
      if (slot < take_len) begin
        staged_items = staged_items + {{(LEN_W - 1) {1'b0}}, stage_end_reg[scan_index]};
        if (stage_end_reg[scan_index]) begin
          take_end = slot[LEN_W-1:0] + 1'b1;
        end
      end
    end
  end

  // The item count of a full segment is kept one cycle ahead, off the path to
  // the drop counts. Takes are at least two cycles apart, and the cycle after
  // any other pointer move is held or disabled, so the only change to catch up
  // is an item end staged at the last edge inside the segment. A burst short
  // of the boundary takes every staged slot, so its items are the unissued
  // items.
  assign end_in_segment = stage_fire && s_end &&
      (unissued < {{(PTR_W - LEN_W) {1'b0}}, to_boundary});

  always @(posedge clk) begin
    if (!rst_n) begin
      segment_items_reg <= {LEN_W{1'b0}};
    end else begin
      segment_items_reg <= staged_items + {{(LEN_W - 1) {1'b0}}, end_in_segment};
    end
  end

  // Only one burst of either ring waits for its address at a time, so the
  // end of the burst taken last belongs to the next address handshake.
  always @(posedge clk) begin
    if (!rst_n) begin
      take_end_reg <= {LEN_W{1'b0}};
    end else if (take) begin
      take_end_reg <= take_end;
    end
  end

  // Flush timer. The expiry is registered from the next count, so a take does
  // not wait for the 16-bit compare. FLUSH_TIMEOUT changes only under a
  // register write, and the hold that follows covers the cycle it lags.
  assign timer_restart = stage_fire && starts_burst;
  assign timer_step = (timer_reg == TIMER_MAX) ? timer_reg : timer_reg + 1'b1;

  // Segment after the issue address, one cycle ahead. Takes are at least two
  // cycles apart, because the master holds each burst in its address
  // register for a cycle, so the sum is ready for the next take without a
  // 32-bit add on the take path. A recompute loads both at once.
  assign next_segment_base = recompute_reg[1] ? segment_addr_reg :
      issue_addr_reg[`KP_AXI_ADDR_W-1:8];

  assign take_addr = issue_addr_reg;
  assign take_offset = issue_reg;
  assign take_slots = take_len;
  assign take_items = segment_complete ? segment_items_reg : unissued_items_reg[LEN_W-1:0];

  // Staging order
  assign write_wrap = (write_reg[2:0] == 3'd7) && (write_reg[OFFSET_W-1:3] == last_segment_reg);
  assign write_step = write_wrap ? {OFFSET_W{1'b0}} : write_reg + 1'b1;
  assign unissued_after_take = take ? unissued - {{(PTR_W - LEN_W) {1'b0}}, take_len} : unissued;
  assign starts_burst = (unissued_after_take == {PTR_W{1'b0}}) || (write_reg[2:0] == 3'd0);
  assign unissued_items_kept = !take ? unissued_items_reg :
      !segment_complete ? {PTR_W{1'b0}} :
      unissued_items_reg - {{(PTR_W - LEN_W) {1'b0}}, segment_items_reg};
  assign unissued_items_next = unissued_items_kept + {{(PTR_W - 1) {1'b0}}, stage_fire && s_end};

  // Item open across slots. We keep where it started and whether a burst has
  // taken any of its slots yet, counting the staged slots ahead of it.
  assign open_start = stage_fire && s_start && !s_end;
  assign take_reaches_open = take && ({{(PTR_W - LEN_W) {1'b0}}, take_len} > open_ahead_reg);
  assign cut_issued = open_reg && (open_issued_reg || take_reaches_open);
  assign cut_full = fire && !s_start && (item_mode_reg == MODE_ACCEPT) && (mode == MODE_FULL) &&
      !rollback;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg        <= 1'b0;
      open_issued_reg <= 1'b0;
      open_ahead_reg  <= {PTR_W{1'b0}};
      open_offset_reg <= {OFFSET_W{1'b0}};
      open_stage_reg  <= {PTR_W{1'b0}};
    end else if (open_start) begin
      open_reg        <= 1'b1;
      open_issued_reg <= 1'b0;
      open_ahead_reg  <= unissued_after_take;
      open_offset_reg <= write_reg;
      open_stage_reg  <= stage_write_reg;
    end else begin
      if (take_reaches_open) begin
        open_issued_reg <= 1'b1;
        open_ahead_reg  <= {PTR_W{1'b0}};
      end else if (take) begin
        open_ahead_reg <= open_ahead_reg - {{(PTR_W - LEN_W) {1'b0}}, take_len};
      end
      if (end_fire || rollback || zero_now || cut_full) begin
        open_reg <= 1'b0;
      end
    end
  end

  // Bursts in flight, in issue order
  kp_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(`KP_MAX_OUTSTANDING)
  ) u_inflight (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(aw_done),
      .s_ready(inflight_ready_unused),
      .s_data ({aw_offset, aw_items, take_end_reg}),
      .m_valid(entry_valid),
      .m_ready(b_hit),
      .m_data (entry),
      .count  (inflight_count_unused),
      .full   (inflight_full_unused),
      .empty  (inflight_empty_unused)
  );

  assign entry_offset = entry[ENTRY_W-1:2*LEN_W];
  assign entry_items = entry[2*LEN_W-1:LEN_W];
  assign entry_end = entry[LEN_W-1:0];
  assign b_outstanding = entry_valid;
  assign resp_error = b_resp[1];
  assign error_now = b_hit && resp_error && !stopped_reg;
  assign head_wrap = (entry_offset[OFFSET_W-1:3] == last_segment_reg) &&
      ({1'b0, entry_offset[2:0]} + entry_end == 4'd8);

  // Register writes that move pointers
  assign ctrl_write = reg_commit && (reg_index == REG_CTRL);
  assign enable_now = ctrl_write && reg_wdata[0] && !enable_reg;
  assign disable_now = ctrl_write && !reg_wdata[0] && enable_reg;
  assign zero_now = reg_commit &&
      ((reg_index == REG_BASE_LO) || (reg_index == REG_BASE_HI) || (reg_index == REG_SIZE));
  assign rollback = error_now || disable_now;
  assign ring_last = {1'b0, last_segment_reg, 3'b111};
  assign inflight_next = inflight_reg + {3'd0, take} - {3'd0, b_hit};
  assign idle = (stage_count == {PTR_W{1'b0}}) && (inflight_reg == 4'd0);

  // Staging memory
  kp_ram_1r1w #(
      .DEPTH(STAGE_SLOTS),
      .WIDTH(`KP_REC_W)
  ) u_stage (
      .clk    (clk),
      .rd_en  (w_read),
      .rd_addr(stage_read_reg[STAGE_IDX_W-1:0]),
      .rd_data(w_slot),
      .wr_en  (stage_fire),
      .wr_addr(stage_write_reg[STAGE_IDX_W-1:0]),
      .wr_data(s_data)
  );

  // Staging and issue pointers
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_write_reg    <= {PTR_W{1'b0}};
      stage_issue_reg    <= {PTR_W{1'b0}};
      stage_read_reg     <= {PTR_W{1'b0}};
      stage_end_reg      <= {STAGE_SLOTS{1'b0}};
      unissued_items_reg <= {PTR_W{1'b0}};
      write_reg          <= {OFFSET_W{1'b0}};
      issue_reg          <= {OFFSET_W{1'b0}};
      taken_end_reg      <= {OFFSET_W{1'b0}};
      issue_addr_reg     <= {`KP_AXI_ADDR_W{1'b0}};
      next_segment_reg   <= 32'd1;
      timer_reg          <= {TIMER_W{1'b0}};
      timer_expired_reg  <= 1'b0;
      item_mode_reg      <= MODE_ACCEPT;
      inflight_reg       <= 4'd0;
    end else begin
      if (fire) begin
        item_mode_reg <= mode;
      end

      // An item cut by a disable or an error stays dropped to its last slot,
      // even when ENABLE is set again before that slot arrives
      if (rollback && ((fire ? mode : item_mode_reg) == MODE_ACCEPT)) begin
        item_mode_reg <= disable_now ? MODE_DISABLED : MODE_ERROR;
      end

      if (stage_fire) begin
        stage_write_reg <= stage_write_reg + PTR_ONE;
        write_reg <= write_step;
        stage_end_reg[stage_write_reg[STAGE_IDX_W-1:0]] <= s_end;
      end

      timer_reg <= timer_restart ? {TIMER_W{1'b0}} : timer_step;
      timer_expired_reg <= timer_restart ? (flush_last_reg == {TIMER_W{1'b0}}) :
          (timer_step >= flush_last_reg);

      next_segment_reg <= next_segment_base + 1'b1;

      if (take) begin
        stage_issue_reg <= stage_issue_next;
        issue_reg <= issue_next;
        if (issue_wrap) begin
          issue_addr_reg <= {base_reg, 8'h00};
        end else if (segment_complete) begin
          issue_addr_reg <= {next_segment_reg, 8'h00};
        end else begin
          issue_addr_reg[7:0] <= issue_addr_reg[7:0] + {take_len[2:0], 5'd0};
        end
        if (take_end != {LEN_W{1'b0}}) begin
          taken_end_reg <= take_item_end;
        end
      end

      if (w_read && w_high) begin
        stage_read_reg <= stage_read_reg + PTR_ONE;
      end

      unissued_items_reg <= unissued_items_next;
      inflight_reg <= inflight_next;

      // Staged slots that are not in a burst are dropped. A disable also
      // takes writing back to the end of the last item in a burst, so the
      // slots of an item that a burst split are written over. A disable is a
      // register write and meets no take, so taken_end_reg is current. After
      // an error writing restarts at the head anyway.
      if (rollback) begin
        stage_write_reg <= stage_issue_next;
        write_reg <= disable_now ? taken_end_reg : issue_next;
        unissued_items_reg <= {PTR_W{1'b0}};
        if (disable_now) begin
          issue_reg <= taken_end_reg;
        end
      end

      // An item that outgrows the space it was given at its first slot is cut
      // the same way, leaving the items staged before it
      if (cut_full) begin
        stage_write_reg <= cut_issued ? stage_issue_next : open_stage_reg;
        write_reg <= open_offset_reg;
        if (cut_issued) begin
          issue_reg <= open_offset_reg;
        end
      end

      // Writing restarts at the head after an error
      if (enable_now && stopped_reg) begin
        write_reg <= head_reg;
        issue_reg <= head_reg;
        taken_end_reg <= head_reg;
      end

      if (zero_now) begin
        write_reg <= {OFFSET_W{1'b0}};
        issue_reg <= {OFFSET_W{1'b0}};
        taken_end_reg <= {OFFSET_W{1'b0}};
      end

      if (recompute_reg[1]) begin
        issue_addr_reg <= {segment_addr_reg, issue_reg[2:0], 5'd0};
      end
    end
  end

  // Free space, recomputed after every register write
  always @(posedge clk) begin
    if (!rst_n) begin
      recompute_reg    <= 2'b00;
      diff_reg         <= {FREE_W{1'b0}};
      segment_addr_reg <= 32'd0;
      free_reg         <= {FREE_W{1'b0}};
    end else begin
      recompute_reg    <= {recompute_reg[0], reg_commit || cut_full};
      diff_reg         <= {1'b0, write_reg} - {1'b0, tail_reg};
      segment_addr_reg <= base_reg + {{(32 - SEGMENT_W) {1'b0}}, issue_reg[OFFSET_W-1:3]};

      if (stage_fire) begin
        free_reg <= free_reg - 1'b1;
      end

      if (recompute_reg[1]) begin
        if (segments_reg == {SIZE_W{1'b0}}) begin
          free_reg <= {FREE_W{1'b0}};
        end else if (diff_reg[FREE_W-1]) begin
          free_reg <= ~diff_reg;
        end else begin
          free_reg <= ring_last - diff_reg;
        end
      end
    end
  end

  // Head, control and error capture
  always @(posedge clk) begin
    if (!rst_n) begin
      base_reg         <= 32'd0;
      segments_reg     <= {SIZE_W{1'b0}};
      last_segment_reg <= {SEGMENT_W{1'b1}};
      flush_reg        <= FLUSH_RESET;
      flush_last_reg   <= FLUSH_RESET - 1'b1;
      threshold_reg    <= 24'd0;
      enable_reg       <= 1'b0;
      stopped_reg      <= 1'b0;
      full_flag_reg    <= 1'b0;
      head_reg         <= {OFFSET_W{1'b0}};
      tail_reg         <= {OFFSET_W{1'b0}};
      err_offset_reg   <= {OFFSET_W{1'b0}};
      err_resp_reg     <= 2'b00;
      err_pending_reg  <= 1'b0;
      err_addr_reg     <= {`KP_AXI_ADDR_W{1'b0}};
      irq_error_reg    <= 1'b0;
    end else begin
      if (end_fire) begin
        full_flag_reg <= (mode == MODE_FULL);
      end

      if (b_hit && !stopped_reg && !resp_error && (entry_end != {LEN_W{1'b0}})) begin
        head_reg <= head_wrap ? {OFFSET_W{1'b0}} :
            entry_offset + {{(OFFSET_W - LEN_W) {1'b0}}, entry_end};
      end

      if (reg_commit) begin
        case (reg_index)
          REG_BASE_LO:   base_reg[23:0] <= reg_wdata[31:8];
          REG_BASE_HI:   base_reg[31:24] <= reg_wdata[7:0];
          REG_SIZE: begin
            segments_reg     <= reg_wdata[24:8];
            last_segment_reg <= reg_wdata[23:8] - 1'b1;
          end
          REG_TAIL:      tail_reg <= reg_wdata[23:5];
          REG_FLUSH: begin
            flush_reg      <= reg_wdata[15:0];
            flush_last_reg <= (reg_wdata[15:0] == 16'd0) ? 16'd0 : reg_wdata[15:0] - 1'b1;
          end
          REG_THRESHOLD: threshold_reg <= reg_wdata[23:0];
          default:       ;
        endcase
      end

      if (enable_now) begin
        enable_reg  <= 1'b1;
        stopped_reg <= 1'b0;
      end
      if (disable_now) begin
        enable_reg <= 1'b0;
      end

      if (zero_now) begin
        head_reg <= {OFFSET_W{1'b0}};
        tail_reg <= {OFFSET_W{1'b0}};
      end

      // A register write takes effect before an error response in the same
      // cycle, so the error leaves the ring stopped and disabled.
      irq_error_reg <= error_now;
      if (error_now) begin
        enable_reg     <= 1'b0;
        stopped_reg    <= 1'b1;
        err_offset_reg <= entry_offset;
        err_resp_reg   <= b_resp;
      end

      // Base cannot change in the cycle after an error, because a base write
      // needs an idle ring and the failed burst was still in flight.
      err_pending_reg <= error_now;
      if (err_pending_reg) begin
        err_addr_reg <= {
          base_reg + {{(32 - SEGMENT_W) {1'b0}}, err_offset_reg[OFFSET_W-1:3]},
          err_offset_reg[2:0],
          5'd0
        };
      end
    end
  end

  // Threshold level. The sum is exact in 19 bits because it is below the size.
  assign level_wrapped = level_diff_reg[FREE_W-1] ?
      level_diff_reg[OFFSET_W-1:0] + {segments_reg[SEGMENT_W-1:0], 3'd0} :
      level_diff_reg[OFFSET_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      level_diff_reg    <= {FREE_W{1'b0}};
      level_used_reg    <= {OFFSET_W{1'b0}};
      threshold_hit_reg <= 1'b0;
    end else begin
      level_diff_reg <= {1'b0, head_reg} - {1'b0, tail_reg};
      level_used_reg <= level_wrapped;
      threshold_hit_reg <= (threshold_reg != 24'd0) && ({level_used_reg, 5'd0} >= threshold_reg);
    end
  end

  // Record counts and drops
  kp_dma_accounting #(
      .PTR_W(PTR_W)
  ) u_accounting (
      .clk                (clk),
      .rst_n              (rst_n),
      .end_full           (end_fire && (mode == MODE_FULL)),
      .end_disabled       (end_fire && (mode == MODE_DISABLED)),
      .end_error          (end_fire && (mode == MODE_ERROR)),
      .b_hit              (b_hit),
      .b_error            (resp_error),
      .b_items            (entry_items),
      .stopped            (stopped_reg),
      .disable_now        (disable_now),
      .error_now          (error_now),
      .unissued_items     (unissued_items_reg),
      .unissued_items_next(unissued_items_next),
      .written_count      (written_count),
      .drop_full_count    (drop_full_count),
      .drop_error_count   (drop_error_count),
      .drop_disabled_count(drop_disabled_count),
      .drop_items         (drop_items),
      .drop_any           (irq_drop)
  );

  // Register reads
  always @* begin
    case (reg_index)
      REG_BASE_LO: reg_rdata = {base_reg[23:0], 8'h00};
      REG_BASE_HI: reg_rdata = {24'd0, base_reg[31:24]};
      REG_SIZE: reg_rdata = {7'd0, segments_reg, 8'h00};
      REG_HEAD: reg_rdata = {8'd0, head_reg, 5'd0};
      REG_TAIL: reg_rdata = {8'd0, tail_reg, 5'd0};
      REG_CTRL: reg_rdata = {31'd0, enable_reg};
      REG_STATUS: reg_rdata = {24'd0, inflight_reg, 1'b0, full_flag_reg, stopped_reg, idle};
      REG_FLUSH: reg_rdata = {16'd0, flush_reg};
      REG_THRESHOLD: reg_rdata = {8'd0, threshold_reg};
      REG_ERR_LO: reg_rdata = err_addr_reg[31:0];
      REG_ERR_HI: reg_rdata = {14'd0, err_resp_reg, 8'd0, err_addr_reg[`KP_AXI_ADDR_W-1:32]};
      REG_WRITTEN: reg_rdata = written_count;
      REG_DROP_FULL: reg_rdata = drop_full_count;
      REG_DROP_ERROR: reg_rdata = drop_error_count;
      REG_DROP_DISABLED: reg_rdata = drop_disabled_count;
      default: reg_rdata = 32'd0;
    endcase
  end

  // Refused writes
  assign layout_write = (reg_index == REG_BASE_LO) || (reg_index == REG_BASE_HI) ||
      (reg_index == REG_SIZE);
  assign size_bad = (reg_wdata[31:8] == 24'd0) || (reg_wdata[31:8] > SIZE_LIMIT);
  assign tail_bad = (reg_wdata[4:0] != 5'd0) || (reg_wdata >= {7'd0, segments_reg, 8'h00});
  assign reg_refuse = (layout_write && (enable_reg || !idle)) ||
      ((reg_index == REG_SIZE) && size_bad) ||
      ((reg_index == REG_TAIL) && tail_bad) ||
      ((reg_index == REG_CTRL) && reg_wdata[0] && !enable_reg && stopped_reg &&
       (inflight_reg != 4'd0));

  assign inflight = inflight_reg;
  assign irq_threshold = threshold_hit_reg;
  assign irq_error = irq_error_reg;

endmodule
