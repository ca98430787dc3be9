// Peak and 10-90% rise time over the last 32 samples of the peak window
//
// While the window is searched we keep its running maximum and a mask of the
// searched samples, and the samples themselves shift through a short history.
// When the window ends, the 10% and 90% levels are formed from the peak by
// shift-adds over two stages, the history is compared with both levels in a
// third, and the oldest hits give the rise time in a fourth. The stages are a true pipeline, so the next event's window may
// start right behind this one.
`include "kp_defs.vh"

module kp_gate_peak (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [   `KP_Y_W-1:0] s_y,
    input  wire                  s_slot,
    input  wire                  s_search,
    input  wire                  s_first,
    input  wire                  s_last,
    output wire                  peak_write,
    output wire [`KP_FEAT_W-1:0] peak_value,
    output wire                  rise_write,
    output wire                  rise_slot,
    output wire [`KP_FEAT_W-1:0] rise_value
);

  localparam Y_W = `KP_Y_W;
  localparam FEAT_W = `KP_FEAT_W;
  localparam SPAN = `KP_PEAK_WINDOW_MAX;
  localparam INDEX_W = $clog2(SPAN);
  localparam MAG_W = Y_W - 1;

  // The last window sample has shifted this far by the compare stage
  localparam HISTORY_LAG = 2;
  localparam HISTORY = SPAN + HISTORY_LAG;
  localparam RISE_STAGES = 4;

  // 26P and 230P are split as 24P + 2P and 224P + 6P
  localparam LOW_SUM_W = MAG_W + 5;
  localparam HIGH_SUM_W = MAG_W + 8;
  localparam LEVEL_SHIFT = 8;
  localparam LO_W = LOW_SUM_W - LEVEL_SHIFT;
  localparam HI_W = HIGH_SUM_W - LEVEL_SHIFT;

  genvar index;

  function automatic [INDEX_W-1:0] oldest;
    input [SPAN-1:0] hits;
    integer k;
    begin
      oldest = {INDEX_W{1'b0}};
      for (k = 0; k < SPAN; k = k + 1) begin
        if (hits[k]) begin
          oldest = k[INDEX_W-1:0];
        end
      end
    end
  endfunction

  // Running maximum, newest sample at bit 0 of the mask. The first sample at
  // or above either level never lies after the peak, which is above both, so
  // the mask covers the whole search and no peak index is kept.
  reg [Y_W-1:0] peak_reg;
  reg [SPAN-2:0] window_reg;
  wire new_peak;
  wire [Y_W-1:0] peak_next;
  wire [SPAN-1:0] window_next;
  wire peak_positive;

  assign new_peak = s_first || ($signed(s_y) > $signed(peak_reg));
  assign peak_next = new_peak ? s_y : peak_reg;
  assign window_next = s_first ? {{(SPAN - 1) {1'b0}}, 1'b1} : {window_reg, 1'b1};
  assign peak_positive = !peak_next[Y_W-1] && (|peak_next);

  always @(posedge clk) begin
    if (s_search) begin
      peak_reg   <= peak_next;
      window_reg <= window_next[SPAN-2:0];
    end
  end

  assign peak_write = s_last;
  assign peak_value = peak_positive ? {{(FEAT_W - Y_W) {1'b0}}, peak_next} : {FEAT_W{1'b0}};

  // Rise stages in flight
  reg [RISE_STAGES-1:0] rise_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rise_valid_reg <= {RISE_STAGES{1'b0}};
    end else begin
      rise_valid_reg <= {rise_valid_reg[RISE_STAGES-2:0], s_last};
    end
  end

  // Sample history
  reg [Y_W-1:0] history_reg[0:HISTORY-1];
  wire history_shift;

  assign history_shift = s_search || rise_valid_reg[0] || rise_valid_reg[1];

  always @(posedge clk) begin
    if (history_shift) begin
      history_reg[0] <= s_y;
    end
  end

  generate
    for (index = 1; index < HISTORY; index = index + 1) begin : g_history
      always @(posedge clk) begin
        if (history_shift) begin
          history_reg[index] <= history_reg[index-1];
        end
      end
    end
  endgenerate

  // Rise stage 1: partial products of the peak. A peak of 0 or below needs no
  // check here: every sample is then below a level of 0 or more, or both levels
  // are 0 and hit the same samples, so the rise comes out 0 either way.
  reg rise1_slot_reg;
  reg [MAG_W-1:0] rise1_peak_reg;
  reg [SPAN-1:0] rise1_window_reg;
  wire [LOW_SUM_W-1:0] peak_x24;
  wire [HIGH_SUM_W-1:0] peak_x224;
  wire [HIGH_SUM_W-1:0] peak_x6;

  always @(posedge clk) begin
    if (s_last) begin
      rise1_slot_reg   <= s_slot;
      rise1_peak_reg   <= peak_next[MAG_W-1:0];
      rise1_window_reg <= window_next;
    end
  end

  assign peak_x24  = {rise1_peak_reg, 4'b0} + {1'b0, rise1_peak_reg, 3'b0};
  assign peak_x224 = {rise1_peak_reg, 8'b0} - {3'b0, rise1_peak_reg, 5'b0};
  assign peak_x6   = {5'b0, rise1_peak_reg, 3'b0} - {7'b0, rise1_peak_reg, 1'b0};

  // Rise stage 2: the 10% and 90% levels
  reg rise2_slot_reg;
  reg [MAG_W-1:0] rise2_peak_reg;
  reg [LOW_SUM_W-1:0] rise2_x24_reg;
  reg [HIGH_SUM_W-1:0] rise2_x224_reg;
  reg [HIGH_SUM_W-1:0] rise2_x6_reg;
  reg [SPAN-1:0] rise2_window_reg;
  wire [LOW_SUM_W-1:0] peak_x26;
  wire [HIGH_SUM_W-1:0] peak_x230;
  wire unused_level_fraction;

  always @(posedge clk) begin
    if (rise_valid_reg[0]) begin
      rise2_slot_reg   <= rise1_slot_reg;
      rise2_peak_reg   <= rise1_peak_reg;
      rise2_x24_reg    <= peak_x24;
      rise2_x224_reg   <= peak_x224;
      rise2_x6_reg     <= peak_x6;
      rise2_window_reg <= rise1_window_reg;
    end
  end

  assign peak_x26 = rise2_x24_reg + {4'b0, rise2_peak_reg, 1'b0};
  assign peak_x230 = rise2_x224_reg + rise2_x6_reg;
  assign unused_level_fraction = ^{peak_x26[LEVEL_SHIFT-1:0], peak_x230[LEVEL_SHIFT-1:0]};

  // Rise stage 3: compare the history with both levels
  reg rise3_slot_reg;
  reg [LO_W-1:0] rise3_lo_reg;
  reg [HI_W-1:0] rise3_hi_reg;
  reg [SPAN-1:0] rise3_window_reg;
  wire signed [Y_W-1:0] lo_level;
  wire signed [Y_W-1:0] hi_level;
  wire [SPAN-1:0] lo_hits;
  wire [SPAN-1:0] hi_hits;

  always @(posedge clk) begin
    if (rise_valid_reg[1]) begin
      rise3_slot_reg   <= rise2_slot_reg;
      rise3_lo_reg     <= peak_x26[LOW_SUM_W-1:LEVEL_SHIFT];
      rise3_hi_reg     <= peak_x230[HIGH_SUM_W-1:LEVEL_SHIFT];
      rise3_window_reg <= rise2_window_reg;
    end
  end

  assign lo_level = $signed({{(Y_W - LO_W) {1'b0}}, rise3_lo_reg});
  assign hi_level = $signed({{(Y_W - HI_W) {1'b0}}, rise3_hi_reg});

  generate
    for (index = 0; index < SPAN; index = index + 1) begin : g_compare
      wire signed [Y_W-1:0] sample;

      assign sample = $signed(history_reg[index+HISTORY_LAG]);
      assign lo_hits[index] = rise3_window_reg[index] && (sample >= lo_level);
      assign hi_hits[index] = rise3_window_reg[index] && (sample >= hi_level);
    end
  endgenerate

  // Rise stage 4: oldest hits
  reg rise4_slot_reg;
  reg [SPAN-1:0] rise4_lo_hits_reg;
  reg [SPAN-1:0] rise4_hi_hits_reg;
  wire [INDEX_W-1:0] rise;

  always @(posedge clk) begin
    if (rise_valid_reg[2]) begin
      rise4_slot_reg    <= rise3_slot_reg;
      rise4_lo_hits_reg <= lo_hits;
      rise4_hi_hits_reg <= hi_hits;
    end
  end

  // Ages count back from the window end, so t90 - t10 is age10 - age90
  assign rise = oldest(rise4_lo_hits_reg) - oldest(rise4_hi_hits_reg);

  assign rise_write = rise_valid_reg[3];
  assign rise_slot = rise4_slot_reg;
  assign rise_value = {{(FEAT_W - INDEX_W) {1'b0}}, rise};

endmodule
