// Record accounting of one ring
//
// Every item the ring takes ends up written or dropped, and we count it here
// by cause: written when its burst is answered OKAY, dropped as full, disabled
// or error at its last slot, and dropped from staging or from answered bursts
// when the ring is disabled or stopped. The drop total of each cycle also goes
// to the rate unit, and any drop raises the drop interrupt.
module kp_dma_accounting #(
    parameter PTR_W = 5
) (
    input wire clk,
    input wire rst_n,

    // Items dropped at their last slot, by cause
    input wire end_full,
    input wire end_disabled,
    input wire end_error,

    // Write response of this ring's oldest burst
    input wire       b_hit,
    input wire       b_error,
    input wire [3:0] b_items,

    // Ring state and the register writes that drop staged items
    input wire             stopped,
    input wire             disable_now,
    input wire             error_now,
    input wire [PTR_W-1:0] unissued_items,
    input wire [PTR_W-1:0] unissued_items_next,

    // Counts and drops
    output wire [31:0] written_count,
    output wire [31:0] drop_full_count,
    output wire [31:0] drop_error_count,
    output wire [31:0] drop_disabled_count,
    output wire [ 7:0] drop_items,
    output wire        drop_any
);

  localparam LEN_W = 4;
  localparam COUNT_INC_W = 6;
  localparam NUM_COUNTS = 4;

  reg  [           COUNT_INC_W-1:0] written_inc;
  reg  [           COUNT_INC_W-1:0] drop_full_inc;
  reg  [           COUNT_INC_W-1:0] drop_error_inc;
  reg  [           COUNT_INC_W-1:0] drop_disabled_inc;
  reg  [                       7:0] drop_items_reg;
  reg                               drop_any_reg;

  wire [                 PTR_W-1:0] staged_drop_items;
  wire                              item_dropped;
  wire [                 LEN_W-1:0] burst_dropped_items;
  wire [NUM_COUNTS*COUNT_INC_W-1:0] count_inc;
  wire [         NUM_COUNTS*32-1:0] counts;

  genvar counter;

  // Counter increments
  always @* begin
    written_inc = {COUNT_INC_W{1'b0}};
    drop_full_inc = {COUNT_INC_W{1'b0}};
    drop_error_inc = {COUNT_INC_W{1'b0}};
    drop_disabled_inc = {COUNT_INC_W{1'b0}};

    if (b_hit && !stopped && !b_error) begin
      written_inc = {{(COUNT_INC_W - LEN_W) {1'b0}}, b_items};
    end

    if (end_full) begin
      drop_full_inc = {{(COUNT_INC_W - 1) {1'b0}}, 1'b1};
    end

    if (end_disabled) begin
      drop_disabled_inc = {{(COUNT_INC_W - 1) {1'b0}}, 1'b1};
    end
    if (disable_now) begin
      drop_disabled_inc = drop_disabled_inc + {{(COUNT_INC_W - PTR_W) {1'b0}}, staged_drop_items};
    end

    if (end_error) begin
      drop_error_inc = {{(COUNT_INC_W - 1) {1'b0}}, 1'b1};
    end
    drop_error_inc = drop_error_inc + {{(COUNT_INC_W - LEN_W) {1'b0}}, burst_dropped_items};
    if (error_now && !disable_now) begin
      drop_error_inc = drop_error_inc + {{(COUNT_INC_W - PTR_W) {1'b0}}, staged_drop_items};
    end
  end

  // Staged items dropped by a disable or an error. A register write commits
  // only while the ring is held, so a disable meets no take and no staged
  // slot, and its count is the register itself.
  assign staged_drop_items = disable_now ? unissued_items :
      error_now ? unissued_items_next : {PTR_W{1'b0}};
  assign item_dropped = end_full || end_disabled || end_error;
  assign burst_dropped_items = (b_hit && (stopped || b_error)) ? b_items : {LEN_W{1'b0}};

  // Records dropped this cycle, for the rate unit
  always @(posedge clk) begin
    if (!rst_n) begin
      drop_items_reg <= 8'd0;
    end else begin
      drop_items_reg <= {{(8 - LEN_W) {1'b0}}, burst_dropped_items} +
          {7'd0, item_dropped} + {{(8 - PTR_W) {1'b0}}, staged_drop_items};
    end
  end

  assign drop_items = drop_items_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      drop_any_reg <= 1'b0;
    end else begin
      drop_any_reg <= item_dropped || (burst_dropped_items != {LEN_W{1'b0}}) ||
          (staged_drop_items != {PTR_W{1'b0}});
    end
  end

  assign drop_any  = drop_any_reg;

  // Counters, in the order of their registers
  assign count_inc = {drop_disabled_inc, drop_error_inc, drop_full_inc, written_inc};

  generate
    for (counter = 0; counter < NUM_COUNTS; counter = counter + 1) begin : g_count
      kp_dma_counter #(
          .INC_W(COUNT_INC_W)
      ) u_counter (
          .clk  (clk),
          .rst_n(rst_n),
          .inc  (count_inc[counter*COUNT_INC_W+:COUNT_INC_W]),
          .count(counts[counter*32+:32])
      );
    end
  endgenerate

  assign written_count = counts[31:0];
  assign drop_full_count = counts[63:32];
  assign drop_error_count = counts[95:64];
  assign drop_disabled_count = counts[127:96];

endmodule
