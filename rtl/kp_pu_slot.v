// Pile-up windows and baseline shift of one event slot
//
// From its trigger the slot walks the delayed stream with the sample's offset
// from the trigger, and checks each window by that offset against bounds taken
// at the trigger. The shift sum runs in three accumulators, the plain sum and
// two offset by the limits, so that the verdict is the sign of a register.
`include "kp_defs.vh"

module kp_pu_slot #(
    parameter REL_W = 13,
    parameter SUM_W = 26
) (
    input wire clk,
    input wire rst_n,

    // Trigger and the settings it latches, and the slot's release
    input wire                       take,
    input wire                       free,
    // Recovered from pile-up: PU_IN stays clear and the shift test abstains
    input wire                       recovered,
    input wire                       cfg_has_span,
    input wire [          REL_W-1:0] cfg_pre_at,
    input wire [          REL_W-1:0] cfg_peak_from,
    input wire [          REL_W-1:0] cfg_span_first,
    input wire [          REL_W-1:0] cfg_span_last,
    input wire [          REL_W-1:0] cfg_guard_first,
    input wire [          REL_W-1:0] cfg_shift_last,
    input wire [          REL_W-1:0] cfg_post_last,
    input wire [          REL_W-1:0] cfg_done_at,
    input wire [`KP_PU_WINDOW_W-1:0] cfg_pre_window,
    input wire                       cfg_detector_on,
    input wire                       cfg_limit_on,
    input wire [          SUM_W-1:0] cfg_above_start,
    input wire [          SUM_W-1:0] cfg_below_start,

    // Delayed stream, a steep rise two samples ahead, and samples since the last rise
    input wire [        `KP_Y_W-1:0] y,
    input wire                       valid,
    input wire                       rise,
    input wire                       peak,
    input wire                       steep_ahead,
    input wire [`KP_PU_WINDOW_W-1:0] quiet,

    // Results, held until the slot is released
    output wire                        pu_pre,
    output wire                        pu_in,
    output wire                        shift_valid,
    output wire                        shift_reject,
    output wire                        late_valid,
    output wire                        pu_post,
    output wire [`KP_LATE_SHIFT_W-1:0] shift_value
);

  localparam Y_W = `KP_Y_W;
  localparam WINDOW_W = `KP_PU_WINDOW_W;
  localparam FIELD_W = `KP_LATE_SHIFT_W;
  localparam MEAN_W = SUM_W - 4;
  // The first sample the slot sees is the one before the earliest gate start
  localparam [REL_W-1:0] REL_BEFORE = `KP_PRE_TRIGGER + 1;
  localparam [REL_W-1:0] REL_START = {REL_W{1'b0}} - REL_BEFORE;
  localparam [REL_W-1:0] REL_ONE = 1;
  localparam [FIELD_W-1:0] FIELD_MAX = {1'b0, {(FIELD_W - 1) {1'b1}}};
  localparam [FIELD_W-1:0] FIELD_MIN = {1'b1, {(FIELD_W - 2) {1'b0}}, 1'b1};

  // Settings of the event
  reg                running_reg;
  reg                has_span_reg;
  reg [   REL_W-1:0] rel_reg;
  reg [   REL_W-1:0] pre_at_reg;
  reg [   REL_W-1:0] peak_from_reg;
  reg [   REL_W-1:0] span_first_reg;
  reg [   REL_W-1:0] span_last_reg;
  reg [   REL_W-1:0] guard_first_reg;
  reg [   REL_W-1:0] shift_last_reg;
  reg [   REL_W-1:0] post_last_reg;
  reg [   REL_W-1:0] done_at_reg;
  reg [WINDOW_W-1:0] pre_window_reg;
  reg                detector_on_reg;
  reg                limit_on_reg;

  always @(posedge clk) begin
    if (take) begin
      has_span_reg    <= cfg_has_span;
      pre_at_reg      <= cfg_pre_at;
      peak_from_reg   <= cfg_peak_from;
      span_first_reg  <= cfg_span_first;
      span_last_reg   <= cfg_span_last;
      guard_first_reg <= cfg_guard_first;
      shift_last_reg  <= cfg_shift_last;
      post_last_reg   <= cfg_post_last;
      done_at_reg     <= cfg_done_at;
      pre_window_reg  <= cfg_pre_window;
      detector_on_reg <= cfg_detector_on;
      limit_on_reg    <= cfg_limit_on;
    end
  end

  // Where the current sample lies
  wire signed [REL_W-1:0] rel = $signed(rel_reg);
  wire at_pre = running_reg && (rel_reg == pre_at_reg);
  wire in_peak_range = running_reg && (rel >= $signed(peak_from_reg));
  wire in_span = running_reg && (rel >= $signed(span_first_reg)) && (rel <= $signed(span_last_reg));
  wire after_span = running_reg && (rel > $signed(span_last_reg));
  wire in_shift = after_span && (rel <= $signed(shift_last_reg));
  wire in_guard = running_reg && (rel >= $signed(
      guard_first_reg
  )) && (rel <= $signed(
      shift_last_reg
  ));
  wire in_post = after_span && (rel <= $signed(post_last_reg));
  wire shift_end = running_reg && (rel_reg == shift_last_reg);
  wire last = running_reg && (rel_reg == done_at_reg);

  // Window flags
  reg pre_reg;
  reg peak_seen_reg;
  reg in_reg;
  reg post_reg;
  reg gap_reg;
  reg guard_hit_reg;
  reg shift_done_reg;
  reg late_done_reg;
  reg field_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg    <= 1'b0;
      rel_reg        <= {REL_W{1'b0}};
      pre_reg        <= 1'b0;
      peak_seen_reg  <= 1'b0;
      in_reg         <= 1'b0;
      post_reg       <= 1'b0;
      gap_reg        <= 1'b0;
      guard_hit_reg  <= 1'b0;
      shift_done_reg <= 1'b0;
      late_done_reg  <= 1'b0;
      field_done_reg <= 1'b0;
    end else if (take) begin
      running_reg    <= cfg_has_span;
      rel_reg        <= REL_START;
      pre_reg        <= 1'b0;
      peak_seen_reg  <= 1'b0;
      in_reg         <= 1'b0;
      post_reg       <= 1'b0;
      gap_reg        <= 1'b0;
      guard_hit_reg  <= 1'b0;
      shift_done_reg <= !cfg_has_span;
      late_done_reg  <= !cfg_has_span;
      field_done_reg <= 1'b0;
    end else if (free) begin
      running_reg    <= 1'b0;
      pre_reg        <= 1'b0;
      in_reg         <= 1'b0;
      post_reg       <= 1'b0;
      shift_done_reg <= 1'b0;
      late_done_reg  <= 1'b0;
      field_done_reg <= 1'b0;
    end else begin
      if (running_reg) begin
        rel_reg <= rel_reg + REL_ONE;
      end
      if (last) begin
        running_reg   <= 1'b0;
        late_done_reg <= 1'b1;
      end
      if (at_pre) begin
        pre_reg <= quiet < pre_window_reg;
      end
      if (in_peak_range && peak) begin
        peak_seen_reg <= 1'b1;
      end
      if (in_span && rise && peak_seen_reg && !recovered) begin
        in_reg <= 1'b1;
      end
      if (in_post && rise) begin
        post_reg <= 1'b1;
      end
      if (in_shift && !valid) begin
        gap_reg <= 1'b1;
      end
      if (in_guard && steep_ahead) begin
        guard_hit_reg <= 1'b1;
      end
      if (shift_end) begin
        shift_done_reg <= 1'b1;
      end
      if (shift_done_reg) begin
        field_done_reg <= 1'b1;
      end
    end
  end

  // Shift sums: the plain sum Q, Q - 16*(LIMIT + 1) and Q + 16*LIMIT
  reg  [SUM_W-1:0] sum_reg;
  reg  [SUM_W-1:0] above_reg;
  reg  [SUM_W-1:0] below_reg;
  wire [SUM_W-1:0] y_ext = {{(SUM_W - Y_W) {y[Y_W-1]}}, y};

  always @(posedge clk) begin
    if (take) begin
      sum_reg   <= {SUM_W{1'b0}};
      above_reg <= cfg_above_start;
      below_reg <= cfg_below_start;
    end else if (in_shift) begin
      sum_reg   <= sum_reg + y_ext;
      above_reg <= above_reg + y_ext;
      below_reg <= below_reg + y_ext;
    end
  end

  wire abstain = !has_span_reg || !detector_on_reg || gap_reg || guard_hit_reg || recovered;
  wire beyond = !above_reg[SUM_W-1] || below_reg[SUM_W-1];

  // Mean clamped to the field, whose lowest code marks an abstained test
  wire [MEAN_W-1:0] mean = sum_reg[SUM_W-1:4];
  wire mean_high = !mean[MEAN_W-1] && (|mean[MEAN_W-2:FIELD_W-1]);
  wire               mean_low = mean[MEAN_W-1] &&
      (!(&mean[MEAN_W-2:FIELD_W-1]) || (mean[FIELD_W-2:0] == {(FIELD_W - 1) {1'b0}}));
  reg [FIELD_W-1:0] field_reg;

  always @(posedge clk) begin
    if (shift_done_reg && !field_done_reg) begin
      if (abstain) begin
        field_reg <= `KP_SHIFT_ABSTAIN;
      end else if (mean_high) begin
        field_reg <= FIELD_MAX;
      end else if (mean_low) begin
        field_reg <= FIELD_MIN;
      end else begin
        field_reg <= mean[FIELD_W-1:0];
      end
    end
  end

  assign pu_pre       = pre_reg;
  assign pu_in        = in_reg;
  assign shift_valid  = shift_done_reg;
  assign shift_reject = shift_done_reg && !abstain && limit_on_reg && beyond;
  assign late_valid   = late_done_reg && field_done_reg;
  assign pu_post      = post_reg;
  assign shift_value  = field_reg;

endmodule
