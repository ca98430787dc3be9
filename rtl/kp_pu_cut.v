// First in-gate pile-up edge of each event, on the live side
//
// The detector's edges and peaks arrive a few cycles behind the live stream,
// late enough that the trigger of an event is known when its own index t comes
// by. Before t we keep only two ages: samples since the last peak, and since
// the peak that led to the last edge. At t they tell whether the span already
// held a PU_IN edge and whether a peak qualifies the next one. From t on we
// walk the span and report the first PU_IN edge with what recovery needs of it.
`include "kp_defs.vh"

module kp_pu_cut #(
    parameter REL_W = 13
) (
    input wire clk,
    input wire rst_n,

    // Trigger, in the cycle before its index t arrives here, and the bounds it
    // latches: min(S, 0), S and E as offsets from t
    input wire             take,
    input wire             cfg_has_span,
    input wire [REL_W-1:0] cfg_peak_from,
    input wire [REL_W-1:0] cfg_span_first,
    input wire [REL_W-1:0] cfg_span_last,

    // Detector, index k in cycle k + CUT_DELAY + 2, with the reference it held
    // just before each edge
    input wire               rise,
    input wire               peak,
    input wire [`KP_Y_W-2:0] rise_level,

    // First PU_IN edge n of the event at or after t, a cycle after its index
    output wire                      cut_valid,
    output wire [  `KP_OFFSET_W-1:0] cut_offset,
    output wire [`KP_PEAK_AGE_W-1:0] cut_peak_age,
    output wire [       `KP_Y_W-2:0] cut_level
);

  localparam LEVEL_W = `KP_Y_W - 1;
  localparam OFFSET_W = `KP_OFFSET_W;
  localparam AGE_W = `KP_PEAK_AGE_W;

  // Ages saturate at 127, past the 64 samples that a pre-trigger window can
  // span and past the 63 that the decay test asks of a qualifying peak
  localparam SINCE_W = AGE_W;
  localparam [SINCE_W-1:0] SINCE_FULL = {SINCE_W{1'b1}};
  localparam [SINCE_W-1:0] SINCE_ONE = 1;
  localparam [REL_W-1:0] REL_ONE = 1;
  localparam [REL_W-1:0] REL_ZERO = 0;

  function automatic [SINCE_W-1:0] older;
    input [SINCE_W-1:0] age;
    begin
      older = (age == SINCE_FULL) ? SINCE_FULL : age + SINCE_ONE;
    end
  endfunction

  // Ages at the current index: since the last peak, and since the peak before
  // the last edge
  reg [SINCE_W-1:0] since_peak_reg;
  reg [SINCE_W-1:0] since_edge_peak_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_peak_reg      <= SINCE_FULL;
      since_edge_peak_reg <= SINCE_FULL;
    end else begin
      since_peak_reg      <= peak ? SINCE_ONE : older(since_peak_reg);
      since_edge_peak_reg <= rise ? older(since_peak_reg) : older(since_edge_peak_reg);
    end
  end

  // Bounds of the event. Before t a peak counts from t + min(S, 0) and an edge
  // from t + S, so the ages are compared with -min(S, 0) and -S.
  reg             active_reg;
  reg [REL_W-1:0] rel_reg;
  reg [REL_W-1:0] span_first_reg;
  reg [REL_W-1:0] span_last_reg;
  reg [REL_W-1:0] peak_reach_reg;
  reg [REL_W-1:0] edge_reach_reg;

  always @(posedge clk) begin
    if (take) begin
      span_first_reg <= cfg_span_first;
      span_last_reg  <= cfg_span_last;
      peak_reach_reg <= REL_ZERO - cfg_peak_from;
      edge_reach_reg <= REL_ZERO - cfg_span_first;
    end
  end

  wire signed [REL_W-1:0] rel = $signed(rel_reg);
  wire at_trigger = active_reg && (rel_reg == REL_ZERO);
  wire at_span_last = rel >= $signed(span_last_reg);
  wire in_span = (rel >= $signed(span_first_reg)) && !(rel > $signed(span_last_reg));
  wire [REL_W-1:0] since_peak_wide = {{(REL_W - SINCE_W) {1'b0}}, since_peak_reg};
  wire [REL_W-1:0] since_edge_peak_wide = {{(REL_W - SINCE_W) {1'b0}}, since_edge_peak_reg};

  // At t: a PU_IN edge before t ends the search, and a peak since
  // t + min(S, 0) qualifies the next edge
  wire edge_before = span_first_reg[REL_W-1] && (since_edge_peak_wide <= edge_reach_reg);
  wire peak_before = since_peak_wide <= peak_reach_reg;

  reg peak_seen_reg;
  reg done_reg;
  wire peak_seen = at_trigger ? peak_before : peak_seen_reg;
  wire done = at_trigger ? edge_before : done_reg;
  wire hit = active_reg && !done && rise && in_span && peak_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
    end else if (take) begin
      active_reg <= cfg_has_span;
    end else if (active_reg && at_span_last) begin
      active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      rel_reg <= REL_ZERO;
    end else if (active_reg) begin
      rel_reg <= rel_reg + REL_ONE;
    end
  end

  always @(posedge clk) begin
    peak_seen_reg <= peak_seen || peak;
    done_reg      <= done || hit;
  end

  // The edge, its offset, the age of its peak and the detector's reference
  reg                cut_valid_reg;
  reg [OFFSET_W-1:0] cut_offset_reg;
  reg [   AGE_W-1:0] cut_peak_age_reg;
  reg [ LEVEL_W-1:0] cut_level_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cut_valid_reg <= 1'b0;
    end else begin
      cut_valid_reg <= hit;
    end
  end

  always @(posedge clk) begin
    if (hit) begin
      cut_offset_reg   <= rel_reg[OFFSET_W-1:0];
      cut_peak_age_reg <= since_peak_reg;
      cut_level_reg    <= rise_level;
    end
  end

  assign cut_valid    = cut_valid_reg;
  assign cut_offset   = cut_offset_reg;
  assign cut_peak_age = cut_peak_age_reg;
  assign cut_level    = cut_level_reg;

endmodule
