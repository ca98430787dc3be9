// Pile-up edge detector
//
// A two-state tracker on the conditioned stream. While falling it follows the
// lowest level since the last peak, clamped at zero, and reports an edge when
// the sample stands T above it. While rising it follows the highest level and
// reports a peak when the sample drops T below it. An edge is steep when the
// sample four indices back stood below half a step above the level.
`include "kp_defs.vh"

module kp_pu_edge (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [     `KP_Y_W-1:0] y,
    input  wire                    valid,
    input  wire [`KP_PU_THR_W-1:0] threshold,
    output wire                    rise,
    output wire                    peak,
    output wire                    steep,
    // The level held just before the last edge
    output wire [     `KP_Y_W-2:0] rise_level
);

  localparam Y_W = `KP_Y_W;
  localparam FRAC_W = `KP_FRAC_W;
  localparam THR_W = `KP_PU_THR_W;

  // The level is a sample clamped at zero, so it fits in Y_W - 1 bits
  localparam LEVEL_W = Y_W - 1;
  localparam DIFF_W = Y_W + 2;
  localparam BACK = 4;
  localparam BACK_W = BACK * Y_W;

  reg                       rising_reg;
  reg         [LEVEL_W-1:0] level_reg;
  reg                       rise_reg;
  reg                       peak_reg;
  reg         [LEVEL_W-1:0] rise_level_reg;

  wire        [LEVEL_W-1:0] step = {threshold, {FRAC_W{1'b0}}};
  wire        [LEVEL_W-1:0] half_step = {1'b0, threshold, {(FRAC_W - 1) {1'b0}}};
  wire                      off = threshold == {THR_W{1'b0}};

  // Margins against the level, each one carry chain
  wire signed [ DIFF_W-1:0] y_ext = $signed({{(DIFF_W - Y_W) {y[Y_W-1]}}, y});
  wire signed [ DIFF_W-1:0] level_ext = $signed({{(DIFF_W - LEVEL_W) {1'b0}}, level_reg});
  wire signed [ DIFF_W-1:0] step_ext = $signed({{(DIFF_W - LEVEL_W) {1'b0}}, step});
  wire signed [ DIFF_W-1:0] above = y_ext - level_ext - step_ext;
  wire signed [ DIFF_W-1:0] below = level_ext - step_ext - y_ext;
  wire signed [ DIFF_W-1:0] up = level_ext - y_ext;
  wire signed [ DIFF_W-1:0] down = y_ext - level_ext;

  // Sample four indices back against the level, for the steep test
  reg         [ BACK_W-1:0] back_reg;
  reg                       steep_reg;
  wire        [    Y_W-1:0] y_back = back_reg[BACK_W-1-:Y_W];
  wire signed [ DIFF_W-1:0] back_ext = $signed({{(DIFF_W - Y_W) {y_back[Y_W-1]}}, y_back});
  wire signed [ DIFF_W-1:0] half_ext = $signed({{(DIFF_W - LEVEL_W) {1'b0}}, half_step});
  wire signed [ DIFF_W-1:0] lean = back_ext - level_ext - half_ext;

  wire                      rise_now = valid && !off && !rising_reg && !above[DIFF_W-1];
  wire                      peak_now = valid && !off && rising_reg && !below[DIFF_W-1];
  wire                      follow = rising_reg ? up[DIFF_W-1] : down[DIFF_W-1];
  wire        [LEVEL_W-1:0] y_floor = y[Y_W-1] ? {LEVEL_W{1'b0}} : y[LEVEL_W-1:0];

  always @(posedge clk) begin
    if (!rst_n || off) begin
      rising_reg <= 1'b0;
      level_reg  <= {LEVEL_W{1'b0}};
    end else if (rise_now || peak_now) begin
      rising_reg <= rise_now;
      level_reg  <= y_floor;
    end else if (valid && follow) begin
      level_reg <= y_floor;
    end
  end

  // Gaps enter the history as 0, as they do in the conditioned stream
  always @(posedge clk) begin
    if (!rst_n) begin
      back_reg <= {BACK_W{1'b0}};
    end else begin
      back_reg <= {back_reg[BACK_W-Y_W-1:0], valid ? y : {Y_W{1'b0}}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rise_reg  <= 1'b0;
      peak_reg  <= 1'b0;
      steep_reg <= 1'b0;
    end else begin
      rise_reg  <= rise_now;
      peak_reg  <= peak_now;
      steep_reg <= rise_now && lean[DIFF_W-1];
    end
  end

  always @(posedge clk) begin
    if (rise_now) begin
      rise_level_reg <= level_reg;
    end
  end

  assign rise = rise_reg;
  assign peak = peak_reg;
  assign steep = steep_reg;
  assign rise_level = rise_level_reg;

endmodule
