// Reorder buffer admission: close order and payload copy
//
// Every cycle with a close pushes its mask of closing slots into a queue. We
// serve the head mask one slot a cycle, lowest slot first, so admission runs
// in gate-close order and, within one close, in channel order. The cycle after
// a slot is picked its final features and metadata are copied out of the slot
// and laid out as a record with the class, late fields and sequence still 0.
// An event latched with FIT_RECORD carries FIT_A and FIT_B in place of SHORT
// and TAIL, which are final by close like every other feature.
`include "kp_defs.vh"

module kp_rob_admit #(
    parameter NUM_SLOTS  = `KP_NUM_SLOTS,
    parameter SLOT_IDX_W = $clog2(NUM_SLOTS)
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire [                NUM_SLOTS-1:0] slot_close,
    input  wire [NUM_SLOTS*`KP_SLOT_FEAT_W-1:0] slot_feat,
    input  wire [     NUM_SLOTS*`KP_META_W-1:0] slot_meta,
    input  wire [                NUM_SLOTS-1:0] tree_bank,
    output wire                                 pick_valid,
    output wire [                NUM_SLOTS-1:0] pick_onehot,
    output wire [                `KP_REC_W-1:0] payload
);

  localparam CH_IDX_W = SLOT_IDX_W - 1;
  localparam FEAT_W = `KP_FEAT_W;
  localparam TAIL_SEL_W = 2;
  localparam [TAIL_SEL_W-1:0] TAIL_SEL_TAIL1 = 2'd0;
  localparam [TAIL_SEL_W-1:0] TAIL_SEL_TAIL2 = 2'd1;

  integer                       slot;

  reg     [      NUM_SLOTS-1:0] close_reg;
  reg                           close_any_reg;
  wire                          queue_ready;
  wire    [       SLOT_IDX_W:0] queue_count;
  wire                          queue_full;
  wire                          queue_empty;
  wire                          unused_queue;
  wire                          queue_valid;
  wire    [      NUM_SLOTS-1:0] queue_head;
  wire                          queue_pop;

  reg     [      NUM_SLOTS-1:0] mask_reg;
  reg     [      NUM_SLOTS-1:0] mask_next;
  wire    [      NUM_SLOTS-1:0] mask_first;
  wire    [      NUM_SLOTS-1:0] unused_mask_below;
  // The low bit of the slot index names one of the channel's two slots and
  // is not needed once the payload is chosen by the one-hot pick
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [     SLOT_IDX_W-1:0] mask_first_index;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                          mask_any;
  wire    [      NUM_SLOTS-1:0] mask_rest;
  wire                          mask_last;

  reg                           pick_valid_reg;
  reg     [      NUM_SLOTS-1:0] pick_onehot_reg;
  reg     [       CH_IDX_W-1:0] pick_channel_reg;

  reg     [`KP_SLOT_FEAT_W-1:0] feat_sel;
  reg     [     `KP_META_W-1:0] meta_sel;
  reg                           bank_sel;
  wire                          fit_record;
  wire    [         FEAT_W-1:0] short_sel;
  reg     [         FEAT_W-1:0] tail_sel;
  reg     [      `KP_REC_W-1:0] payload_next;
  reg     [      `KP_REC_W-1:0] payload_reg;

  generate
    if (SLOT_IDX_W != $clog2(NUM_SLOTS)) begin : g_bad_slot_idx_w
      // SLOT_IDX_W is derived and must not be overridden
      kp_rob_admit_slot_width_mismatch u_error ();
    end
  endgenerate

  // Close capture
  always @(posedge clk) begin
    if (!rst_n) begin
      close_reg     <= {NUM_SLOTS{1'b0}};
      close_any_reg <= 1'b0;
    end else begin
      close_reg     <= slot_close;
      close_any_reg <= |slot_close;
    end
  end

  // Close-order queue. Every pending event holds its own slot, so the queue
  // never holds more than NUM_SLOTS masks and cannot refuse a push.
  kp_fifo #(
      .WIDTH(NUM_SLOTS),
      .DEPTH(NUM_SLOTS)
  ) u_close_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(close_any_reg),
      .s_ready(queue_ready),
      .s_data (close_reg),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data (queue_head),
      .count  (queue_count),
      .full   (queue_full),
      .empty  (queue_empty)
  );

  // Only the checker watches s_ready, and the queue's flags are not needed
  assign unused_queue = queue_ready ^ queue_full ^ queue_empty ^ (^queue_count);

  // Serve the current mask, lowest slot first
  kp_rob_lowest #(
      .WIDTH(NUM_SLOTS)
  ) u_lowest (
      .request(mask_reg),
      .grant  (mask_first),
      .below  (unused_mask_below),
      .index  (mask_first_index),
      .any    (mask_any)
  );

  assign mask_rest = mask_reg & ~mask_first;
  assign mask_last = ~|mask_rest;
  assign queue_pop = mask_last;

  always @(*) begin
    mask_next = mask_rest;
    if (mask_last) begin
      mask_next = queue_valid ? queue_head : {NUM_SLOTS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg         <= {NUM_SLOTS{1'b0}};
      pick_valid_reg   <= 1'b0;
      pick_onehot_reg  <= {NUM_SLOTS{1'b0}};
      pick_channel_reg <= {CH_IDX_W{1'b0}};
    end else begin
      mask_reg         <= mask_next;
      pick_valid_reg   <= mask_any;
      pick_onehot_reg  <= mask_first;
      pick_channel_reg <= mask_first_index[SLOT_IDX_W-1:1];
    end
  end

  // Payload copy from the picked slot
  always @(*) begin
    feat_sel = {`KP_SLOT_FEAT_W{1'b0}};
    meta_sel = {`KP_META_W{1'b0}};
    bank_sel = 1'b0;
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
      feat_sel = feat_sel | (slot_feat[slot*`KP_SLOT_FEAT_W+:`KP_SLOT_FEAT_W] &
          {`KP_SLOT_FEAT_W{pick_onehot_reg[slot]}});
      meta_sel = meta_sel | (slot_meta[slot*`KP_META_W+:`KP_META_W] &
          {`KP_META_W{pick_onehot_reg[slot]}});
      bank_sel = bank_sel | (tree_bank[slot] & pick_onehot_reg[slot]);
    end
  end

  // SHORT and TAIL fields
  assign fit_record = meta_sel[`KP_META_FIT_RECORD];
  assign short_sel = fit_record ? feat_sel[`KP_FEAT_FIT_A*FEAT_W+:FEAT_W] :
      feat_sel[`KP_FEAT_SHORT*FEAT_W+:FEAT_W];

  always @(*) begin
    if (fit_record) begin
      tail_sel = feat_sel[`KP_FEAT_FIT_B*FEAT_W+:FEAT_W];
    end else begin
      case (meta_sel[`KP_META_TAIL_SEL_LSB+:TAIL_SEL_W])
        TAIL_SEL_TAIL1: tail_sel = feat_sel[`KP_FEAT_TAIL1*FEAT_W+:FEAT_W];
        TAIL_SEL_TAIL2: tail_sel = feat_sel[`KP_FEAT_TAIL2*FEAT_W+:FEAT_W];
        default:        tail_sel = feat_sel[`KP_FEAT_TAIL3*FEAT_W+:FEAT_W];
      endcase
    end
  end

  // Record layout
  always @(*) begin
    payload_next = {`KP_REC_W{1'b0}};
    payload_next[`KP_REC_TIME_LSB+:`KP_TIME_W] = meta_sel[`KP_META_TIME_LSB+:`KP_TIME_W];
    payload_next[`KP_REC_FINE_LSB+:`KP_FINE_W] = meta_sel[`KP_META_FINE_LSB+:`KP_FINE_W];
    payload_next[`KP_REC_CH_LSB+:CH_IDX_W] = pick_channel_reg;
    payload_next[`KP_REC_BANK] = bank_sel;
    payload_next[`KP_REC_TOTAL_LSB+:FEAT_W] = feat_sel[`KP_FEAT_TOTAL*FEAT_W+:FEAT_W];
    payload_next[`KP_REC_SHORT_LSB+:FEAT_W] = short_sel;
    payload_next[`KP_REC_TAIL_LSB+:FEAT_W] = tail_sel;
    payload_next[`KP_REC_PEAK_LSB+:`KP_REC_PEAK_W] = feat_sel[`KP_FEAT_PEAK*FEAT_W+:`KP_REC_PEAK_W];
    payload_next[`KP_REC_RISE_LSB+:`KP_REC_RISE_W] = feat_sel[`KP_FEAT_RISE*FEAT_W+:`KP_REC_RISE_W];
    payload_next[`KP_REC_TOT_LSB+:`KP_REC_TOT_W] = feat_sel[`KP_FEAT_TOT*FEAT_W+:`KP_REC_TOT_W];
    payload_next[`KP_REC_REASON_LSB+:`KP_REASON_W] = meta_sel[`KP_META_REASON_LSB+:`KP_REASON_W];
    payload_next[`KP_REC_RECOVERED] = meta_sel[`KP_META_RECOVERED];
    payload_next[`KP_REC_FIT_RECORD] = fit_record;
    payload_next[`KP_REC_LED] = meta_sel[`KP_META_LED];
  end

  always @(posedge clk) begin
    if (pick_valid_reg) begin
      payload_reg <= payload_next;
    end
  end

  assign pick_valid  = pick_valid_reg;
  assign pick_onehot = pick_onehot_reg;
  assign payload     = payload_reg;

endmodule
