// Template-fit engine of one channel, with its weight memories
//
// We take the integrators' stream LAG cycles after kp_gate, so that the bank
// and phase of the event are latched and its first weight word has been read
// before the first window sample reaches the products. Three multiply-
// accumulate lanes form C1, C2 and E at one sample a cycle, and the residual
// then takes four passes of a 32 x 16 multiplier over 16-bit slices of |c1|
// and |c2|. The host shares the one-port memories, and a host read waits for a
// cycle in which the engine does not read the same memory.
`include "kp_defs.vh"

module kp_fit #(
    parameter LAG = 3
) (
    input wire clk,
    input wire rst_n,

    // Integrators' stream, with an event starting in the cycle it holds y[t - 64]
    input wire [        `KP_Y_W-1:0] s_y,
    input wire                       s_start,
    input wire                       s_slot,
    input wire [`KP_FIT_PHASE_W-1:0] s_phase,
    input wire                       s_bank,
    input wire [  `KP_FIT_SET_W-1:0] s_setting,

    // Fit features of both slots
    output wire [2*`KP_NUM_FIT_FEAT-1:0] slot_final,
    output wire [  2*`KP_FIT_FEAT_W-1:0] slot_feat,

    // Host port of the weight memories
    input  wire                      host_valid,
    input  wire                      host_write,
    input  wire                      host_clear,
    input  wire                      host_bank,
    input  wire [`KP_FIT_ADDR_W-1:0] host_addr,
    input  wire [`KP_FIT_WORD_W-1:0] host_wdata,
    output wire                      host_ready,
    output wire [`KP_FIT_WORD_W-1:0] host_rdata
);

  // Sizes
  localparam NUM_SLOTS = 2;
  localparam NUM_FIT_FEAT = `KP_NUM_FIT_FEAT;
  localparam FIT_FEAT_W = `KP_FIT_FEAT_W;
  localparam FEAT_W = `KP_FEAT_W;
  localparam Y_W = `KP_Y_W;
  localparam WEIGHT_W = `KP_FIT_WEIGHT_W;
  localparam WORD_W = `KP_FIT_WORD_W;
  localparam START_W = `KP_FIT_START_W;
  localparam LEN_W = `KP_FIT_LEN_W;
  localparam PHASE_W = `KP_FIT_PHASE_W;
  localparam ENTRY_W = `KP_FIT_ENTRY_W;
  localparam ADDR_W = `KP_FIT_ADDR_W;
  localparam SUM_W = `KP_FIT_SUM_W;
  localparam ENERGY_W = `KP_FIT_ENERGY_W;
  localparam SHORT_W = `KP_FIT_SHORT_W;
  localparam REL_W = START_W + 1;

  // Weight memories, one per bank and phase pair
  localparam NUM_MEMORIES = 4;
  localparam MEMORY_W = 2;
  localparam MEMORY_DEPTH = 256;
  localparam MEMORY_ADDR_W = 8;

  // A weight word is read two cycles before its sample reaches the products,
  // and the first read can come in the cycle after the start, so LAG must be 3
  // or more. REL_FIRST is the offset from t of the sample that first read serves.
  localparam READ_AHEAD = 2;
  localparam REL_FIRST = 1 + READ_AHEAD - LAG - `KP_PRE_TRIGGER;
  localparam [REL_W-1:0] REL_FIRST_VALUE = REL_FIRST[REL_W-1:0];
  localparam [REL_W-1:0] REL_ONE = 1;

  // Residual
  localparam SHIFT_W = 5;
  localparam SHIFT_BITS = SUM_W - SHORT_W;
  localparam PRODUCT_W = 48;
  localparam SLICE_W = 16;
  localparam HIGH_W = SHORT_W - SLICE_W;
  localparam Q_W = 2 * SHORT_W;
  // Q * 2^(2s) / 2^30 is taken as Q * 2^4 shifted right by 34 - 2s, which
  // covers every s up to 17
  localparam SCALE_UP = 4;
  localparam SCALED_W = Q_W + SCALE_UP;
  localparam [SHIFT_W:0] SCALE_RIGHT = 6'd34;
  localparam RESIDUAL_W = ENERGY_W + 1;
  localparam PASS_W = 2;

  // Residual steps, counted from the cycle after the window's sums are final
  localparam RESIDUAL_STEPS = 12;
  localparam STEP_MAGNITUDE = 0;
  localparam STEP_ABS = 1;
  localparam STEP_PASS_FIRST = 2;
  localparam STEP_PASS_LAST = 5;
  localparam STEP_SCALE = 9;
  localparam STEP_SUBTRACT = 10;
  localparam STEP_WRITE = 11;

  // Feature saturation
  localparam WIDE_W = 41;
  localparam [FEAT_W-1:0] FEAT_MAX = {1'b0, {(FEAT_W - 1) {1'b1}}};
  localparam [FEAT_W-1:0] FEAT_MIN = {1'b1, {(FEAT_W - 1) {1'b0}}};

  localparam FEATURE_A = 0;
  localparam FEATURE_B = 1;
  localparam FEATURE_ENERGY = 2;
  localparam FEATURE_RESIDUAL = 3;

  genvar memory;
  genvar slot;
  genvar feature;
  integer bit_index;

  generate
    if (LAG < READ_AHEAD + 1) begin : g_bad_lag
      kp_fit_lag_too_short u_error ();
    end
  endgenerate

  function automatic [FEAT_W-1:0] saturate;
    input [WIDE_W-1:0] value;
    begin
      if (value[WIDE_W-1:FEAT_W-1] == {(WIDE_W - FEAT_W + 1) {value[WIDE_W-1]}}) begin
        saturate = value[FEAT_W-1:0];
      end else begin
        saturate = value[WIDE_W-1] ? FEAT_MIN : FEAT_MAX;
      end
    end
  endfunction

  // Event settings, latched at the start
  wire [START_W-1:0] cfg_start = s_setting[`KP_FIT_SET_START_LSB+:START_W];
  wire [LEN_W-1:0] cfg_len = s_setting[`KP_FIT_SET_LEN_LSB+:LEN_W];
  wire cfg_fit = s_setting[`KP_FIT_SET_ENABLE];
  wire [REL_W-1:0] cfg_start_wide = {cfg_start[START_W-1], cfg_start};
  // FIT_LEN is 1 to 128, so the last index fits the entry
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LEN_W-1:0] cfg_last = cfg_len - {{(LEN_W - 1) {1'b0}}, 1'b1};
  /* verilator lint_on UNUSEDSIGNAL */

  reg active_reg;
  reg [REL_W-1:0] index_reg;
  reg [ENTRY_W-1:0] last_entry_reg;
  reg [PHASE_W-1:0] phase_reg;
  reg bank_reg;
  reg slot_reg;

  // Read stage, at the window index in index_reg
  wire read = active_reg && !index_reg[REL_W-1];
  wire read_first = read && (index_reg == {REL_W{1'b0}});
  wire read_last = read && (index_reg[ENTRY_W-1:0] == last_entry_reg);
  wire [MEMORY_W-1:0] engine_memory = {bank_reg, phase_reg[PHASE_W-1]};
  wire [MEMORY_ADDR_W-1:0] engine_addr = {phase_reg[0], index_reg[ENTRY_W-1:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg     <= 1'b0;
      index_reg      <= {REL_W{1'b0}};
      last_entry_reg <= {ENTRY_W{1'b0}};
      phase_reg      <= {PHASE_W{1'b0}};
      bank_reg       <= 1'b0;
      slot_reg       <= 1'b0;
    end else if (s_start) begin
      active_reg     <= cfg_fit;
      index_reg      <= REL_FIRST_VALUE - cfg_start_wide;
      last_entry_reg <= cfg_last[ENTRY_W-1:0];
      phase_reg      <= s_phase;
      bank_reg       <= s_bank;
      slot_reg       <= s_slot;
    end else if (active_reg) begin
      active_reg <= !read_last;
      index_reg  <= index_reg + REL_ONE;
    end
  end

  // Host port. A read waits while the engine reads the same memory, and its
  // word is registered before ready, so that no macro output reaches the port.
  wire host_access = rst_n && host_valid;
  wire host_store = host_access && (host_write || host_clear);
  wire host_load = host_access && !host_write && !host_clear;
  wire [MEMORY_W-1:0] host_memory = {host_bank, host_addr[ADDR_W-1]};
  wire host_blocked = read && (engine_memory == host_memory);
  reg load_data_reg;
  reg load_done_reg;
  reg [MEMORY_W-1:0] load_memory_reg;
  reg [WORD_W-1:0] host_rdata_reg;
  wire load_issue = host_load && !load_data_reg && !load_done_reg && !host_blocked;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_data_reg   <= 1'b0;
      load_done_reg   <= 1'b0;
      load_memory_reg <= {MEMORY_W{1'b0}};
    end else begin
      load_data_reg <= load_issue;
      load_done_reg <= load_data_reg;
      if (load_issue) begin
        load_memory_reg <= host_memory;
      end
    end
  end

  // Weight memories. An engine read wins over a host store to the same
  // memory, which the table unit never sends.
  wire [WORD_W-1:0] memory_rdata[0:NUM_MEMORIES-1];
  wire [WORD_W-1:0] store_wdata = host_clear ? {WORD_W{1'b0}} : host_wdata;

  generate
    for (memory = 0; memory < NUM_MEMORIES; memory = memory + 1) begin : g_memory
      localparam [MEMORY_W-1:0] MEMORY_INDEX = memory;

      wire engine_here = read && (engine_memory == MEMORY_INDEX);
      wire store_here = host_store && (host_bank == MEMORY_INDEX[MEMORY_W-1]) &&
          (host_clear || (host_addr[ADDR_W-1] == MEMORY_INDEX[0]));
      wire load_here = load_issue && (host_memory == MEMORY_INDEX);

      kp_ram_sp #(
          .DEPTH(MEMORY_DEPTH),
          .WIDTH(WORD_W)
      ) u_weights (
          .clk  (clk),
          .en   (engine_here || store_here || load_here),
          .we   (!engine_here && store_here),
          .addr (engine_here ? engine_addr : host_addr[MEMORY_ADDR_W-1:0]),
          .wdata(store_wdata),
          .rdata(memory_rdata[memory])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (load_data_reg) begin
      host_rdata_reg <= memory_rdata[load_memory_reg];
    end
  end

  assign host_ready = load_done_reg || host_store;
  assign host_rdata = host_rdata_reg;

  // Window pipeline: read, weight, product, sum
  reg weight_valid_reg;
  reg weight_first_reg;
  reg weight_last_reg;
  reg product_valid_reg;
  reg product_first_reg;
  reg product_last_reg;
  reg sum_valid_reg;
  reg sum_first_reg;
  reg sum_last_reg;
  reg window_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      weight_valid_reg  <= 1'b0;
      weight_first_reg  <= 1'b0;
      weight_last_reg   <= 1'b0;
      product_valid_reg <= 1'b0;
      product_first_reg <= 1'b0;
      product_last_reg  <= 1'b0;
      sum_valid_reg     <= 1'b0;
      sum_first_reg     <= 1'b0;
      sum_last_reg      <= 1'b0;
      window_done_reg   <= 1'b0;
    end else begin
      weight_valid_reg  <= read;
      weight_first_reg  <= read_first;
      weight_last_reg   <= read_last;
      product_valid_reg <= weight_valid_reg;
      product_first_reg <= weight_first_reg;
      product_last_reg  <= weight_last_reg;
      sum_valid_reg     <= product_valid_reg;
      sum_first_reg     <= product_first_reg;
      sum_last_reg      <= product_last_reg;
      window_done_reg   <= sum_valid_reg && sum_last_reg;
    end
  end

  // Weight stage
  reg [WORD_W-1:0] weight_reg;

  always @(posedge clk) begin
    if (weight_valid_reg) begin
      weight_reg <= memory_rdata[engine_memory];
    end
  end

  // Stream delay of LAG cycles
  reg [LAG*Y_W-1:0] stream_reg;
  wire [Y_W-1:0] product_y = stream_reg[(LAG-1)*Y_W+:Y_W];

  always @(posedge clk) begin
    stream_reg <= {stream_reg[(LAG-1)*Y_W-1:0], s_y};
  end

  // C1, C2 and E lanes
  wire [SUM_W-1:0] c1_sum;
  wire [SUM_W-1:0] c2_sum;
  wire [ENERGY_W-1:0] energy_sum;

  kp_fit_mac #(
      .A_W  (Y_W),
      .B_W  (WEIGHT_W),
      .SUM_W(SUM_W)
  ) u_c1 (
      .clk           (clk),
      .product_enable(product_valid_reg),
      .in_a          (product_y),
      .in_b          (weight_reg[WEIGHT_W-1:0]),
      .sum_enable    (sum_valid_reg),
      .sum_first     (sum_first_reg),
      .sum           (c1_sum)
  );

  kp_fit_mac #(
      .A_W  (Y_W),
      .B_W  (WEIGHT_W),
      .SUM_W(SUM_W)
  ) u_c2 (
      .clk           (clk),
      .product_enable(product_valid_reg),
      .in_a          (product_y),
      .in_b          (weight_reg[WORD_W-1:WEIGHT_W]),
      .sum_enable    (sum_valid_reg),
      .sum_first     (sum_first_reg),
      .sum           (c2_sum)
  );

  kp_fit_mac #(
      .A_W  (Y_W),
      .B_W  (Y_W),
      .SUM_W(ENERGY_W)
  ) u_energy (
      .clk           (clk),
      .product_enable(product_valid_reg),
      .in_a          (product_y),
      .in_b          (product_y),
      .sum_enable    (sum_valid_reg),
      .sum_first     (sum_first_reg),
      .sum           (energy_sum)
  );

  // Residual step chain
  reg [RESIDUAL_STEPS-1:0] step_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg <= {RESIDUAL_STEPS{1'b0}};
    end else begin
      step_reg <= {step_reg[RESIDUAL_STEPS-2:0], window_done_reg};
    end
  end

  // Per-event shift s
  reg [SHIFT_W-1:0] shift_reg;
  reg [SHIFT_W-1:0] shift_next;
  wire [SHIFT_BITS-1:0] c1_spread = c1_sum[SUM_W-2:SHORT_W-1] ^ {SHIFT_BITS{c1_sum[SUM_W-1]}};
  wire [SHIFT_BITS-1:0] c2_spread = c2_sum[SUM_W-2:SHORT_W-1] ^ {SHIFT_BITS{c2_sum[SUM_W-1]}};
  wire [SHIFT_BITS-1:0] spread = c1_spread | c2_spread;

  always @(*) begin
    shift_next = {SHIFT_W{1'b0}};
    for (bit_index = 0; bit_index < SHIFT_BITS; bit_index = bit_index + 1) begin
      if (spread[bit_index]) begin
        shift_next = bit_index[SHIFT_W-1:0] + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (window_done_reg) begin
      shift_reg <= shift_next;
    end
  end

  // Magnitudes of c1 and c2. After the shift the bits above the short width
  // only repeat the sign.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] c1_shifted = $signed(c1_sum) >>> shift_reg;
  wire signed [SUM_W-1:0] c2_shifted = $signed(c2_sum) >>> shift_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [SHORT_W-1:0] c1_magnitude_reg;
  reg [SHORT_W-1:0] c2_magnitude_reg;
  reg c1_negative_reg;
  reg c2_negative_reg;
  reg [SHORT_W-1:0] c1_abs_reg;
  reg [SHORT_W-1:0] c2_abs_reg;

  always @(posedge clk) begin
    if (step_reg[STEP_MAGNITUDE]) begin
      c1_magnitude_reg <= c1_shifted[SHORT_W-1:0] ^ {SHORT_W{c1_sum[SUM_W-1]}};
      c2_magnitude_reg <= c2_shifted[SHORT_W-1:0] ^ {SHORT_W{c2_sum[SUM_W-1]}};
      c1_negative_reg  <= c1_sum[SUM_W-1];
      c2_negative_reg  <= c2_sum[SUM_W-1];
    end
    if (step_reg[STEP_ABS]) begin
      c1_abs_reg <= c1_magnitude_reg + {{(SHORT_W - 1) {1'b0}}, c1_negative_reg};
      c2_abs_reg <= c2_magnitude_reg + {{(SHORT_W - 1) {1'b0}}, c2_negative_reg};
    end
  end

  // Passes |c1| * low, |c1| * high, |c2| * low, |c2| * high
  wire pass_issue = |step_reg[STEP_PASS_LAST:STEP_PASS_FIRST];
  wire [PASS_W-1:0] pass = {
    step_reg[STEP_PASS_FIRST+2] || step_reg[STEP_PASS_FIRST+3],
    step_reg[STEP_PASS_FIRST+1] || step_reg[STEP_PASS_FIRST+3]
  };
  wire [SHORT_W-1:0] pass_abs = pass[1] ? c2_abs_reg : c1_abs_reg;
  wire [SLICE_W-1:0] pass_high = {{(SLICE_W - HIGH_W) {1'b0}}, pass_abs[SHORT_W-1:SLICE_W]};
  wire [SLICE_W-1:0] pass_slice = pass[0] ? pass_high : pass_abs[SLICE_W-1:0];
  wire product_valid;
  wire [PASS_W-1:0] product_pass;
  // Every operand is below 2^26 and every slice below 2^16, so the top bits of
  // each product are zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PRODUCT_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */

  kp_mul32x16 #(
      .TAG_W(PASS_W)
  ) u_mul (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (pass_issue),
      .in_a       ($signed({{(32 - SHORT_W) {1'b0}}, pass_abs})),
      .in_b       (pass_slice),
      .in_tag     (pass),
      .out_valid  (product_valid),
      .out_product(product),
      .out_tag    (product_pass)
  );

  // Q = c1^2 + c2^2
  reg [Q_W-1:0] q_reg;
  wire [Q_W-1:0] q_base = (product_pass == {PASS_W{1'b0}}) ? {Q_W{1'b0}} : q_reg;
  wire [Q_W-1:0] q_addend = product_pass[0] ? {product[Q_W-SLICE_W-1:0], {SLICE_W{1'b0}}}
      : {{(Q_W - SHORT_W - SLICE_W) {1'b0}}, product[SHORT_W+SLICE_W-1:0]};

  always @(posedge clk) begin
    if (product_valid) begin
      q_reg <= q_base + q_addend;
    end
  end

  // R = E - floor(Q * 2^(2s) / 2^30). A scaled Q of 2^48 or more puts R below
  // -2^47, so we clamp the feature at once and keep the subtraction to 49 bits.
  reg [SCALED_W-1:0] scaled_reg;
  reg [RESIDUAL_W-1:0] residual_reg;
  reg residual_low_reg;
  wire [SHIFT_W:0] scale_right = SCALE_RIGHT - {shift_reg, 1'b0};

  always @(posedge clk) begin
    if (step_reg[STEP_SCALE]) begin
      scaled_reg <= {q_reg, {SCALE_UP{1'b0}}} >> scale_right;
    end
    if (step_reg[STEP_SUBTRACT]) begin
      residual_reg     <= {1'b0, energy_sum} - {1'b0, scaled_reg[ENERGY_W-1:0]};
      residual_low_reg <= |scaled_reg[SCALED_W-1:ENERGY_W];
    end
  end

  // Feature values
  wire [WIDE_W-1:0] c1_feature_wide = {
    {(WIDE_W - SUM_W + `KP_FIT_AB_SHIFT) {c1_sum[SUM_W-1]}}, c1_sum[SUM_W-1:`KP_FIT_AB_SHIFT]
  };
  wire [WIDE_W-1:0] c2_feature_wide = {
    {(WIDE_W - SUM_W + `KP_FIT_AB_SHIFT) {c2_sum[SUM_W-1]}}, c2_sum[SUM_W-1:`KP_FIT_AB_SHIFT]
  };
  wire [WIDE_W-1:0] energy_feature_wide = {
    {(WIDE_W - ENERGY_W + `KP_FIT_ENERGY_SHIFT) {1'b0}}, energy_sum[ENERGY_W-1:`KP_FIT_ENERGY_SHIFT]
  };
  wire [WIDE_W-1:0] residual_feature_wide = {
    {(WIDE_W - RESIDUAL_W + `KP_FIT_ENERGY_SHIFT) {residual_reg[RESIDUAL_W-1]}},
    residual_reg[RESIDUAL_W-1:`KP_FIT_ENERGY_SHIFT]
  };

  wire [NUM_FIT_FEAT-1:0] feat_write = {
    step_reg[STEP_WRITE], window_done_reg, window_done_reg, window_done_reg
  };
  wire [FIT_FEAT_W-1:0] feat_value;

  assign feat_value[FEATURE_A*FEAT_W+:FEAT_W] = saturate(c1_feature_wide);
  assign feat_value[FEATURE_B*FEAT_W+:FEAT_W] = saturate(c2_feature_wide);
  assign feat_value[FEATURE_ENERGY*FEAT_W+:FEAT_W] = saturate(energy_feature_wide);
  assign feat_value[FEATURE_RESIDUAL*FEAT_W+:FEAT_W] = residual_low_reg ? FEAT_MIN : saturate(
      residual_feature_wide
  );

  // Slot features and final bits
  reg [  NUM_SLOTS*FIT_FEAT_W-1:0] feat_reg;
  reg [NUM_SLOTS*NUM_FIT_FEAT-1:0] final_reg;

  generate
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin : g_slot
      localparam SLOT_INDEX = slot;

      wire start_here = s_start && (s_slot == SLOT_INDEX[0]);
      wire write_here = slot_reg == SLOT_INDEX[0];

      for (feature = 0; feature < NUM_FIT_FEAT; feature = feature + 1) begin : g_feature
        always @(posedge clk) begin
          if (start_here) begin
            feat_reg[slot*FIT_FEAT_W+feature*FEAT_W+:FEAT_W] <= {FEAT_W{1'b0}};
          end else if (feat_write[feature] && write_here) begin
            feat_reg[slot*FIT_FEAT_W+feature*FEAT_W+:FEAT_W] <= feat_value[feature*FEAT_W+:FEAT_W];
          end
        end

        always @(posedge clk) begin
          if (!rst_n) begin
            final_reg[slot*NUM_FIT_FEAT+feature] <= 1'b0;
          end else if (start_here) begin
            final_reg[slot*NUM_FIT_FEAT+feature] <= !cfg_fit;
          end else if (feat_write[feature] && write_here) begin
            final_reg[slot*NUM_FIT_FEAT+feature] <= 1'b1;
          end
        end
      end
    end
  endgenerate

  assign slot_feat  = feat_reg;
  assign slot_final = final_reg;

endmodule
