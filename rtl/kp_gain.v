// Gain scaling of the amplitude features of one channel's two slots
//
// Each slot latches its gain at the trigger, and its amplitude features queue
// for one shared multiplier as they become final, the older slot's first and
// TOTAL first within a slot. The product is shifted, saturated and written
// back beside the raw value with its own final bit. The close is delayed by
// LAG cycles, which covers the longest wait in that queue. The scaler runs
// whether scaling is on or not, so that the bound checker sees every event
// meet that deadline, and SCALE only picks which values and which close
// leave the channel.
`include "kp_defs.vh"

module kp_gain #(
    parameter ENABLE_FIT = 1,
    parameter LAG        = `KP_SCALE_LAG
) (
    input wire clk,
    input wire rst_n,
    input wire scale,

    // Gain of a trigger, latched by the slot it takes
    input wire [           1:0] slot_trigger,
    input wire [`KP_GAIN_W-1:0] trigger_gain,
    input wire [           1:0] slot_release,

    // Raw features and close of the integrators and the fit
    input wire [                  1:0] raw_close,
    input wire [   2*`KP_NUM_FEAT-1:0] raw_final,
    input wire [2*`KP_SLOT_FEAT_W-1:0] raw_feat,

    // Features and close as the slots show them
    output wire [                  1:0] slot_close,
    output wire [   2*`KP_NUM_FEAT-1:0] slot_final,
    output wire [2*`KP_SLOT_FEAT_W-1:0] slot_feat
);

  // Sizes
  localparam NUM_SLOTS = 2;
  localparam NUM_FEAT = `KP_NUM_FEAT;
  localparam FEAT_W = `KP_FEAT_W;
  localparam SLOT_FEAT_W = `KP_SLOT_FEAT_W;
  localparam GAIN_W = `KP_GAIN_W;
  localparam FEAT_IDX_W = `KP_FEAT_IDX_W;
  localparam TAG_W = FEAT_IDX_W + 1;
  localparam PRODUCT_W = 48;
  localparam SHIFTED_W = PRODUCT_W - `KP_GAIN_FRAC;
  localparam PEAK_W = `KP_PEAK_SAT_W;

  // TOTAL, SHORT, TAIL1 to TAIL3, PEAK, and FIT_A and FIT_B with the fit. Without
  // the fit its features are constant 0 and final from reset, so they pass.
  localparam [NUM_FEAT-1:0] SCALED_FIT = 12'b0011_0000_0000;
  localparam [NUM_FEAT-1:0] SCALED = 12'b0000_0011_1111 | (ENABLE_FIT != 0 ? SCALED_FIT : 12'd0);
  localparam [FEAT_IDX_W-1:0] PEAK_INDEX = {1'b0, `KP_FEAT_PEAK};

  localparam [FEAT_W-1:0] FEAT_MAX = {1'b0, {(FEAT_W - 1) {1'b1}}};
  localparam [FEAT_W-1:0] FEAT_MIN = {1'b1, {(FEAT_W - 1) {1'b0}}};
  localparam [FEAT_W-1:0] PEAK_MAX = {{(FEAT_W - PEAK_W + 1) {1'b0}}, {(PEAK_W - 1) {1'b1}}};
  localparam [FEAT_W-1:0] PEAK_MIN = {{(FEAT_W - PEAK_W + 1) {1'b1}}, {(PEAK_W - 1) {1'b0}}};

  genvar slot;
  genvar feature;
  integer index;

  // Slot gains and age. Taking one slot makes the other the older one.
  reg [GAIN_W-1:0] gain_reg[0:NUM_SLOTS-1];
  reg older_reg;

  generate
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin : g_gain
      always @(posedge clk) begin
        if (slot_trigger[slot]) begin
          gain_reg[slot] <= trigger_gain;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      older_reg <= 1'b0;
    end else if (|slot_trigger) begin
      older_reg <= slot_trigger[0];
    end
  end

  // Queue: final amplitude features not yet sent to the multiplier
  reg  [NUM_SLOTS*NUM_FEAT-1:0] issued_reg;
  wire [          NUM_FEAT-1:0] request       [0:NUM_SLOTS-1];
  wire                          pick_slot;
  wire [          NUM_FEAT-1:0] picked;
  wire [          NUM_FEAT-1:0] grant;
  reg  [        FEAT_IDX_W-1:0] grant_index;
  reg  [            FEAT_W-1:0] grant_operand;
  wire [       SLOT_FEAT_W-1:0] pick_feat;

  generate
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin : g_request
      assign request[slot] = raw_final[slot*NUM_FEAT+:NUM_FEAT] &
          ~issued_reg[slot*NUM_FEAT+:NUM_FEAT] & SCALED;
    end
  endgenerate

  assign pick_slot = (|request[older_reg]) ? older_reg : !older_reg;
  assign picked = request[pick_slot];
  assign grant = picked & ~(picked -{{(NUM_FEAT - 1) {1'b0}}, 1'b1});
  assign pick_feat = raw_feat[pick_slot*SLOT_FEAT_W+:SLOT_FEAT_W];

  always @(*) begin
    grant_index   = {FEAT_IDX_W{1'b0}};
    grant_operand = {FEAT_W{1'b0}};
    for (index = 0; index < NUM_FEAT; index = index + 1) begin
      if (grant[index]) begin
        grant_index = grant_index | index[FEAT_IDX_W-1:0];
      end
      grant_operand = grant_operand | (pick_feat[index*FEAT_W+:FEAT_W] & {FEAT_W{grant[index]}});
    end
  end

  generate
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin : g_issued
      wire [NUM_FEAT-1:0] taken = (pick_slot == slot) ? grant : {NUM_FEAT{1'b0}};

      always @(posedge clk) begin
        if (!rst_n || slot_trigger[slot] || slot_release[slot]) begin
          issued_reg[slot*NUM_FEAT+:NUM_FEAT] <= {NUM_FEAT{1'b0}};
        end else begin
          issued_reg[slot*NUM_FEAT+:NUM_FEAT] <= issued_reg[slot*NUM_FEAT+:NUM_FEAT] | taken;
        end
      end
    end
  endgenerate

  // Issue stage
  reg              issue_valid_reg;
  reg [FEAT_W-1:0] issue_operand_reg;
  reg [GAIN_W-1:0] issue_gain_reg;
  reg [ TAG_W-1:0] issue_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_valid_reg <= 1'b0;
    end else begin
      issue_valid_reg <= |picked;
    end
  end

  always @(posedge clk) begin
    if (|picked) begin
      issue_operand_reg <= grant_operand;
      issue_gain_reg    <= gain_reg[pick_slot];
      issue_tag_reg     <= {pick_slot, grant_index};
    end
  end

  // Features in flight from the issue register to the write, per slot. A
  // release or trigger drops them, because with scaling off a slot can be
  // freed before its scaled values are written.
  localparam FLIGHT = 4;

  reg [FLIGHT-1:0] in_flight_reg[0:NUM_SLOTS-1];

  generate
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin : g_flight
      always @(posedge clk) begin
        if (!rst_n || slot_trigger[slot] || slot_release[slot]) begin
          in_flight_reg[slot] <= {FLIGHT{1'b0}};
        end else begin
          in_flight_reg[slot] <= {
            in_flight_reg[slot][FLIGHT-2:0], (|picked) && (pick_slot == slot)
          };
        end
      end
    end
  endgenerate

  // Product, three stages. Its fraction bits are dropped.
  wire                        product_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PRODUCT_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [    TAG_W-1:0] product_tag;

  kp_mul32x16 #(
      .TAG_W(TAG_W)
  ) u_mul (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (issue_valid_reg),
      .in_a       ($signed(issue_operand_reg)),
      .in_b       (issue_gain_reg),
      .in_tag     (issue_tag_reg),
      .out_valid  (product_valid),
      .out_product(product),
      .out_tag    (product_tag)
  );

  // Shift and saturation stage. Dropping the fraction bits of the signed
  // product rounds toward minus infinity.
  wire [SHIFTED_W-1:0] shifted = product[PRODUCT_W-1:`KP_GAIN_FRAC];
  wire shifted_negative = shifted[SHIFTED_W-1];
  wire wide_fits = shifted[SHIFTED_W-1:FEAT_W-1] == {(SHIFTED_W - FEAT_W + 1) {shifted_negative}};
  wire peak_fits = shifted[SHIFTED_W-1:PEAK_W-1] == {(SHIFTED_W - PEAK_W + 1) {shifted_negative}};
  wire [FEAT_W-1:0] wide_value = wide_fits ? shifted[FEAT_W-1:0] :
      shifted_negative ? FEAT_MIN : FEAT_MAX;
  wire [FEAT_W-1:0] peak_value = peak_fits ? {{(FEAT_W - PEAK_W) {shifted_negative}},
      shifted[PEAK_W-1:0]} : shifted_negative ? PEAK_MIN : PEAK_MAX;
  wire [FEAT_W-1:0] scaled_value = (product_tag[FEAT_IDX_W-1:0] == PEAK_INDEX) ? peak_value :
      wide_value;

  // Scaled features and their final bits, beside the raw ones. The final
  // bits are gathered for the bound checker alone.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_SLOTS*NUM_FEAT-1:0] scaled_final;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin : g_slot
      for (feature = 0; feature < NUM_FEAT; feature = feature + 1) begin : g_feature
        localparam LSB = slot * SLOT_FEAT_W + feature * FEAT_W;
        localparam BIT = slot * NUM_FEAT + feature;

        if (SCALED[feature]) begin : g_scaled
          localparam [TAG_W-1:0] TAG = slot * 16 + feature;

          reg [FEAT_W-1:0] value_reg;
          reg final_reg;
          wire write = product_valid && (product_tag == TAG) && in_flight_reg[slot][FLIGHT-1];

          always @(posedge clk) begin
            if (write) begin
              value_reg <= scaled_value;
            end
          end

          always @(posedge clk) begin
            if (!rst_n || slot_trigger[slot] || slot_release[slot]) begin
              final_reg <= 1'b0;
            end else if (write) begin
              final_reg <= 1'b1;
            end
          end

          assign scaled_final[BIT] = final_reg;
          assign slot_feat[LSB+:FEAT_W] = scale ? value_reg : raw_feat[LSB+:FEAT_W];
          assign slot_final[BIT] = scale ? final_reg : raw_final[BIT];
        end else begin : g_raw
          assign scaled_final[BIT] = 1'b0;
          assign slot_feat[LSB+:FEAT_W] = raw_feat[LSB+:FEAT_W];
          assign slot_final[BIT] = raw_final[BIT];
        end
      end
    end
  endgenerate

  // Close delay. Closes enter it only while scaling is on, because a close
  // from before SCALE was set would otherwise leave it for a slot that has
  // since been released.
  reg [NUM_SLOTS*LAG-1:0] close_delay_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      close_delay_reg <= {NUM_SLOTS * LAG{1'b0}};
    end else begin
      close_delay_reg <= {close_delay_reg[NUM_SLOTS*(LAG-1)-1:0], raw_close & {NUM_SLOTS{scale}}};
    end
  end

  assign slot_close = scale ? close_delay_reg[NUM_SLOTS*(LAG-1)+:NUM_SLOTS] : raw_close;

endmodule
