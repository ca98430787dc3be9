// Ratio bin search over the PSD boundaries
//
// Seven steps each compare tail * 2^16 with boundary * total on a multiplier of
// their own, so a record enters every cycle if need be and leaves 28 cycles
// later. While a step's product is formed we pick both boundaries the next step
// may need, and the comparison only chooses between them. The boundaries of
// both banks sit in flops; the caller keeps writes away from a bank in use.
`include "kp_defs.vh"

module kp_hist_search #(
    parameter KEY_W = 9
) (
    input wire clk,
    input wire rst_n,

    // Records to search
    input wire             in_valid,
    input wire             in_bank,
    input wire [     31:0] in_total,
    input wire [     31:0] in_tail,
    input wire [KEY_W-1:0] in_key,

    // Ratio bin
    output wire                       out_valid,
    output wire [`KP_PSD_RATIO_W-1:0] out_ratio,
    output wire [          KEY_W-1:0] out_key,

    // Boundary registers
    input  wire                          write_en,
    input  wire                          write_bank,
    input  wire [   `KP_PSD_RATIO_W-1:0] write_index,
    input  wire [`KP_PSD_BOUNDARY_W-1:0] write_data,
    input  wire                          read_bank,
    input  wire [   `KP_PSD_RATIO_W-1:0] read_index,
    output wire [`KP_PSD_BOUNDARY_W-1:0] read_data
);

  localparam STEPS = `KP_PSD_STEPS;
  localparam RATIO_W = `KP_PSD_RATIO_W;
  localparam BOUND_W = `KP_PSD_BOUNDARY_W;
  localparam NUM_ENTRIES = 2 << RATIO_W;
  localparam FEAT_W = 32;
  localparam PRODUCT_W = 48;
  localparam TAG_W = 2 * FEAT_W + 1 + RATIO_W + 2 * BOUND_W + KEY_W;
  localparam [RATIO_W-1:0] LAST_INDEX = {RATIO_W{1'b1}};
  localparam [RATIO_W-1:0] FIRST_PROBE = {1'b0, {(RATIO_W - 1) {1'b1}}};

  integer i;
  genvar step;

  // Boundaries of both banks; entry 127 of a bank is never written and reads 0
  reg [BOUND_W-1:0] boundary_reg[0:NUM_ENTRIES-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_ENTRIES; i = i + 1) begin
        boundary_reg[i] <= {BOUND_W{1'b0}};
      end
    end else if (write_en && (write_index != LAST_INDEX)) begin
      boundary_reg[{write_bank, write_index}] <= write_data;
    end
  end

  assign read_data = boundary_reg[{read_bank, read_index}];

  // Step inputs: stage 0 is the caller's record, stage s + 1 the result of step s
  wire [(STEPS+1)-1:0] stage_valid;
  wire [(STEPS+1)*FEAT_W-1:0] stage_total;
  wire [(STEPS+1)*FEAT_W-1:0] stage_tail;
  wire [(STEPS+1)-1:0] stage_bank;
  wire [(STEPS+1)*RATIO_W-1:0] stage_ratio;
  wire [(STEPS+1)*BOUND_W-1:0] stage_boundary;
  wire [(STEPS+1)*KEY_W-1:0] stage_key;

  assign stage_valid[0] = in_valid;
  assign stage_total[0+:FEAT_W] = in_total;
  assign stage_tail[0+:FEAT_W] = in_tail;
  assign stage_bank[0] = in_bank;
  assign stage_ratio[0+:RATIO_W] = {RATIO_W{1'b0}};
  assign stage_boundary[0+:BOUND_W] = boundary_reg[{in_bank, FIRST_PROBE}];
  assign stage_key[0+:KEY_W] = in_key;

  generate
    for (step = 0; step < STEPS; step = step + 1) begin : g_step
      localparam [RATIO_W-1:0] WEIGHT = 1 << (STEPS - 1 - step);
      localparam [RATIO_W-1:0] HALF = WEIGHT >> 1;

      wire                        valid;
      wire        [   FEAT_W-1:0] total;
      wire        [   FEAT_W-1:0] tail;
      wire                        bank;
      wire        [  RATIO_W-1:0] ratio;
      wire        [  BOUND_W-1:0] boundary;
      wire        [    KEY_W-1:0] key;
      wire        [  BOUND_W-1:0] below;
      wire        [  BOUND_W-1:0] above;
      wire        [    TAG_W-1:0] tag;
      wire                        product_valid;
      wire signed [PRODUCT_W-1:0] product;
      wire        [    TAG_W-1:0] product_tag;
      wire        [   FEAT_W-1:0] out_total;
      wire        [   FEAT_W-1:0] out_tail;
      wire                        out_bank;
      wire        [  RATIO_W-1:0] out_ratio_part;
      wire        [  BOUND_W-1:0] out_below;
      wire        [  BOUND_W-1:0] out_above;
      wire        [    KEY_W-1:0] out_key_part;
      wire        [PRODUCT_W-1:0] scaled_tail;
      wire                        at_or_above;

      reg                         valid_reg;
      reg         [   FEAT_W-1:0] total_reg;
      reg         [   FEAT_W-1:0] tail_reg;
      reg                         bank_reg;
      reg         [  RATIO_W-1:0] ratio_reg;
      reg         [  BOUND_W-1:0] probe_reg;
      reg         [    KEY_W-1:0] key_reg;

      assign valid = stage_valid[step];
      assign total = stage_total[step*FEAT_W+:FEAT_W];
      assign tail = stage_tail[step*FEAT_W+:FEAT_W];
      assign bank = stage_bank[step];
      assign ratio = stage_ratio[step*RATIO_W+:RATIO_W];
      assign boundary = stage_boundary[step*BOUND_W+:BOUND_W];
      assign key = stage_key[step*KEY_W+:KEY_W];

      // Both probes of the next step; the last step has none
      if (step < STEPS - 1) begin : g_probe
        assign below = boundary_reg[{bank, ratio+HALF-1'b1}];
        assign above = boundary_reg[{bank, ratio+WEIGHT+HALF-1'b1}];
      end else begin : g_no_probe
        assign below = {BOUND_W{1'b0}};
        assign above = {BOUND_W{1'b0}};
      end

      assign tag = {total, tail, bank, ratio, below, above, key};

      kp_mul32x16 #(
          .TAG_W(TAG_W)
      ) u_mul (
          .clk        (clk),
          .rst_n      (rst_n),
          .in_valid   (valid),
          .in_a       ($signed(total)),
          .in_b       (boundary),
          .in_tag     (tag),
          .out_valid  (product_valid),
          .out_product(product),
          .out_tag    (product_tag)
      );

      // Compare and choose the next probe
      assign {out_total, out_tail, out_bank, out_ratio_part, out_below, out_above, out_key_part} =
          product_tag;
      assign scaled_tail = {out_tail, {BOUND_W{1'b0}}};
      assign at_or_above = $signed(scaled_tail) >= product;

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg <= 1'b0;
        end else begin
          valid_reg <= product_valid;
        end
      end

      always @(posedge clk) begin
        if (product_valid) begin
          total_reg <= out_total;
          tail_reg  <= out_tail;
          bank_reg  <= out_bank;
          ratio_reg <= at_or_above ? (out_ratio_part | WEIGHT) : out_ratio_part;
          probe_reg <= at_or_above ? out_above : out_below;
          key_reg   <= out_key_part;
        end
      end

      assign stage_valid[step+1] = valid_reg;
      assign stage_total[(step+1)*FEAT_W+:FEAT_W] = total_reg;
      assign stage_tail[(step+1)*FEAT_W+:FEAT_W] = tail_reg;
      assign stage_bank[step+1] = bank_reg;
      assign stage_ratio[(step+1)*RATIO_W+:RATIO_W] = ratio_reg;
      assign stage_boundary[(step+1)*BOUND_W+:BOUND_W] = probe_reg;
      assign stage_key[(step+1)*KEY_W+:KEY_W] = key_reg;
    end
  endgenerate

  // The last step's operands have no further use
  wire unused_last;

  assign unused_last = ^{stage_total[STEPS*FEAT_W+:FEAT_W], stage_tail[STEPS*FEAT_W+:FEAT_W],
      stage_bank[STEPS], stage_boundary[STEPS*BOUND_W+:BOUND_W]};

  assign out_valid = stage_valid[STEPS];
  assign out_ratio = stage_ratio[STEPS*RATIO_W+:RATIO_W];
  assign out_key = stage_key[STEPS*KEY_W+:KEY_W];

endmodule
