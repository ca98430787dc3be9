// Miter of the template-fit engine against a mutated copy from one power-up
// state, under the engine's input contract
//
// The inputs are assumed to keep the contract of doc/interface.rst, which the
// bound checker kp_fit_checker asserts in every simulation: the stream lies
// within |y| < 2^20 (section Gates and features, with the same bound for a
// recovered event's stream), an event's window is legal (section Template
// fit: FIT_START -64 to 1023, FIT_LEN 1 to 128, FIT_END at most 1023), and an
// event starts only when the engine is idle, because it starts after the
// previous event's Eclose, 24 samples past its window.
//
// Helper invariants on the design copy carry the bound of the sums from the
// stream to the residual: a window reads at most 128 samples in order, so
// |C1| and |C2| stay within 128 * (2^35 - 2^15) = 2^42 - 2^22. With s = 17
// both magnitudes are then below 2^25, the four passes build Q up below 2^51,
// and bit 55 of the scaled Q is clear whenever the clamp bit is loaded.
//
// The weight memories are the proof model that returns a free word on every
// read, the same word in both copies. dv/mutants/prove.py writes the state
// list and ties the registers outside the clamp bit's fan-out.
`include "kp_defs.vh"

module kp_fit_miter (
    input wire clk,

    // Free inputs, shared by both copies
    input wire                       rst_n,
    input wire [        `KP_Y_W-1:0] s_y,
    input wire                       s_start,
    input wire                       s_slot,
    input wire [`KP_FIT_PHASE_W-1:0] s_phase,
    input wire                       s_bank,
    input wire [  `KP_FIT_SET_W-1:0] s_setting,
    input wire                       host_valid,
    input wire                       host_write,
    input wire                       host_clear,
    input wire                       host_bank,
    input wire [ `KP_FIT_ADDR_W-1:0] host_addr,
    input wire [ `KP_FIT_WORD_W-1:0] host_wdata
);

  `include "miter_reset.svh"

  localparam Y_W = `KP_Y_W;
  // kp_fit's LAG, as kp_channel builds it
  localparam LAG = 3;
  localparam SUM_W = `KP_FIT_SUM_W;
  localparam BOUND_W = 52;
  // Largest |y * w| with |y| < 2^20 and a signed 16-bit w
  localparam [BOUND_W-1:0] PRODUCT_MAX = (52'd1 << 35) - (52'd1 << 15);
  // (2^25 - 1) times a low slice, and times itself
  localparam [BOUND_W-1:0] LOW_MAX = ((52'd1 << 25) - 52'd1) * ((52'd1 << 16) - 52'd1);
  localparam [BOUND_W-1:0] SQUARE_MAX = ((52'd1 << 25) - 52'd1) * ((52'd1 << 25) - 52'd1);
  localparam [4:0] SHIFT_MAX = 5'd17;

  // Outputs of each copy
  wire [2*`KP_NUM_FIT_FEAT-1:0] gold_slot_final;
  wire [  2*`KP_FIT_FEAT_W-1:0] gold_slot_feat;
  wire                          gold_host_ready;
  wire [   `KP_FIT_WORD_W-1:0] gold_host_rdata;

  wire [2*`KP_NUM_FIT_FEAT-1:0] gate_slot_final;
  wire [  2*`KP_FIT_FEAT_W-1:0] gate_slot_feat;
  wire                          gate_host_ready;
  wire [   `KP_FIT_WORD_W-1:0] gate_host_rdata;

  // Design and mutated copy, inputs connected by name
  kp_fit gold (
      .slot_final(gold_slot_final),
      .slot_feat (gold_slot_feat),
      .host_ready(gold_host_ready),
      .host_rdata(gold_host_rdata),
      .*
  );

  kp_fit_gate gate (
      .slot_final(gate_slot_final),
      .slot_feat (gate_slot_feat),
      .host_ready(gate_host_ready),
      .host_rdata(gate_host_rdata),
      .*
  );

  // Outputs agree in every cycle after the first
  always @(*) begin
    if (started) begin
      assert (gold_slot_final == gate_slot_final);
      assert (gold_slot_feat == gate_slot_feat);
      assert (gold_host_ready == gate_host_ready);
      assert (gold_host_rdata == gate_host_rdata);
    end
  end

  // Both copies read the same free words from their weight memories
  genvar memory;

  for (memory = 0; memory < 4; memory = memory + 1) begin : g_memory
    always @(*) begin
      assume (gold.g_memory[memory].u_weights.g_short.g_row[0].g_column[0].u_macro.free_word ==
              gate.g_memory[memory].u_weights.g_short.g_row[0].g_column[0].u_macro.free_word);
    end
  end

  // Input contract
  wire signed [31:0] y_value = $signed(s_y);
  wire fit = s_setting[`KP_FIT_SET_ENABLE];
  wire signed [31:0] fit_start = $signed(s_setting[`KP_FIT_SET_START_LSB+:`KP_FIT_START_W]);
  wire [31:0] fit_len = {24'd0, s_setting[`KP_FIT_SET_LEN_LSB+:`KP_FIT_LEN_W]};
  wire signed [31:0] fit_end = fit_start + $signed(fit_len) - 32'sd1;
  wire engine_idle = !gold.active_reg && !gold.weight_valid_reg && !gold.product_valid_reg &&
      !gold.sum_valid_reg && !gold.window_done_reg && (gold.step_reg == '0);

  always @(*) begin
    assume (y_value > -(32'sd1 <<< 20) && y_value < (32'sd1 <<< 20));
    if (rst_n && s_start) begin
      assume (engine_idle);
      if (fit) begin
        assume (fit_len >= 32'd1 && fit_len <= 32'd128);
        assume (fit_start >= -32'sd64 && fit_start <= 32'sd1023 && fit_end <= 32'sd1023);
      end
    end
  end

  // Ghost state: which lanes of the stream delay were filled since power-up,
  // the window index of each pipeline stage, the number of samples in the
  // running sums, and whether the sums were ever started
  reg [LAG-1:0] lane_known = '0;
  reg [6:0] weight_index;
  reg [6:0] product_index;
  reg [6:0] sum_index;
  reg [7:0] sum_count;
  reg sum_known = 1'b0;

  always @(posedge clk) begin
    lane_known    <= {lane_known[LAG-2:0], 1'b1};
    weight_index  <= gold.index_reg[6:0];
    product_index <= weight_index;
    sum_index     <= product_index;
    // The sums of the power-up cycle are not the design's
    if (started && gold.sum_valid_reg) begin
      sum_count <= {1'b0, sum_index} + 8'd1;
      if (gold.sum_first_reg) begin
        sum_known <= 1'b1;
      end
    end
  end

  // Bounds of the sums
  wire [BOUND_W-1:0] count_wide = {{(BOUND_W - 8) {1'b0}}, sum_count};
  wire signed [BOUND_W-1:0] sum_bound = $signed((count_wide << 35) - (count_wide << 15));

  function automatic signed [BOUND_W-1:0] widen(input [SUM_W-1:0] value);
    widen = $signed({{(BOUND_W - SUM_W) {value[SUM_W-1]}}, value});
  endfunction

  wire signed [BOUND_W-1:0] c1_product =
      widen(gold.u_c1.product_sum_reg + gold.u_c1.product_carry_reg);
  wire signed [BOUND_W-1:0] c2_product =
      widen(gold.u_c2.product_sum_reg + gold.u_c2.product_carry_reg);
  wire signed [BOUND_W-1:0] c1_value = widen(gold.c1_sum);
  wire signed [BOUND_W-1:0] c2_value = widen(gold.c2_sum);
  wire signed [BOUND_W-1:0] product_max = $signed(PRODUCT_MAX);

  // Residual values
  wire shift_max = gold.shift_reg == SHIFT_MAX;
  wire [26:0] c1_abs_next = {1'b0, gold.c1_magnitude_reg} + {26'd0, gold.c1_negative_reg};
  wire [26:0] c2_abs_next = {1'b0, gold.c2_magnitude_reg} + {26'd0, gold.c2_negative_reg};
  wire [BOUND_W-1:0] q_value = gold.q_reg;

  integer lane;

  always @(*) begin
    if (started) begin
      // The stream held for the products never holds -2^20, and a window's
      // samples come from the stream since power-up
      for (lane = 0; lane < LAG; lane = lane + 1) begin
        assert (!lane_known[lane] ||
                gold.stream_reg[lane*Y_W+:Y_W] != {1'b1, {(Y_W - 1) {1'b0}}});
        if (lane > 0) begin
          assert (!lane_known[lane] || lane_known[lane-1]);
        end
      end
      assert (lane_known[0]);
      assert (!gold.active_reg || lane_known[LAG-2]);
      assert (!(gold.weight_valid_reg || gold.product_valid_reg || gold.sum_valid_reg) ||
              lane_known[LAG-1]);

      // A window reads entries 0 to FIT_LEN - 1 in order and without a break
      assert (!(gold.active_reg && !gold.index_reg[12]) ||
              gold.index_reg[11:0] <= {5'd0, gold.last_entry_reg});
      assert (!(gold.read && !gold.read_first) ||
              (gold.weight_valid_reg && weight_index == gold.index_reg[6:0] - 7'd1));
      assert (!gold.weight_valid_reg || gold.weight_first_reg == (weight_index == 7'd0));
      assert (!gold.product_valid_reg || gold.product_first_reg == (product_index == 7'd0));
      assert (!gold.sum_valid_reg || gold.sum_first_reg == (sum_index == 7'd0));
      assert (!(gold.weight_valid_reg && !gold.weight_first_reg) ||
              (gold.product_valid_reg && product_index == weight_index - 7'd1));
      assert (!(gold.product_valid_reg && !gold.product_first_reg) ||
              (gold.sum_valid_reg && sum_index == product_index - 7'd1));
      assert (!(gold.sum_valid_reg && !gold.sum_first_reg) ||
              (sum_known && sum_count == {1'b0, sum_index}));

      // Nothing follows the last sample down the pipeline
      assert (!(gold.weight_valid_reg && gold.weight_last_reg) || !gold.active_reg);
      assert (!(gold.product_valid_reg && gold.product_last_reg) ||
              (!gold.active_reg && !gold.weight_valid_reg));
      assert (!(gold.sum_valid_reg && gold.sum_last_reg) ||
              (!gold.active_reg && !gold.weight_valid_reg && !gold.product_valid_reg));

      // The residual runs alone, one step at a time, on sums that were started
      assert (!(gold.window_done_reg || gold.step_reg != '0) ||
              (!gold.active_reg && !gold.weight_valid_reg && !gold.product_valid_reg &&
               !gold.sum_valid_reg && sum_known));
      assert (gold.step_reg == '0 || !gold.window_done_reg);
      assert ((gold.step_reg & (gold.step_reg - 1'b1)) == '0);

      // Each product and each sum within its bound
      assert (!gold.sum_valid_reg ||
              (c1_product <= product_max && c1_product >= -product_max &&
               c2_product <= product_max && c2_product >= -product_max));
      assert (!sum_known ||
              (sum_count <= 8'd128 && c1_value <= sum_bound && c1_value >= -sum_bound &&
               c2_value <= sum_bound && c2_value >= -sum_bound));

      // With s = 17 both magnitudes lie below 2^25, and Q builds up below 2^51
      assert (!(gold.step_reg[1] && shift_max) ||
              (c1_abs_next < 27'd33554432 && c2_abs_next < 27'd33554432));
      assert (!((|gold.step_reg[9:2]) && shift_max) ||
              (!gold.c1_abs_reg[25] && !gold.c2_abs_reg[25]));
      assert (!(gold.step_reg[6] && shift_max) || q_value <= LOW_MAX);
      assert (!(gold.step_reg[7] && shift_max) || q_value <= SQUARE_MAX);
      assert (!(gold.step_reg[8] && shift_max) || q_value <= SQUARE_MAX + LOW_MAX);
      assert (!(gold.step_reg[9] && shift_max) || q_value <= 2 * SQUARE_MAX);

      // So the top bit of the scaled Q, the only bit the row drops, stays clear
      assert (!gold.step_reg[10] || !gold.scaled_reg[55]);
    end
  end

  // The residual is reached with a large shift, and a window of the longest
  // length starts
  always @(*) begin
    if (started) begin
      cover (gold.step_reg[11] && gold.shift_reg >= 5'd10);
      cover (gold.sum_valid_reg && gold.sum_first_reg && gold.last_entry_reg == 7'd127);
    end
  end

  // Both copies power up in one state, and every register agrees from then
  // on. The list is written for the row from the registers of the unit.
  `include "miter_state.svh"

endmodule
