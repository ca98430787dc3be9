// One forest evaluator: a five-stage barrel over two trees of every slot
//
// Each slot has two contexts here, one per tree this evaluator holds. A waiting
// context is eligible while the features its node needs are final, and the
// oldest closed slot wins the issue. A pass reads the node word, selects the
// features, forms both products and compares them. A pass that lands on a node
// keeps its barrel position and issues again five cycles later.
`include "kp_defs.vh"

module kp_tree_eval #(
    parameter NUM_SLOTS    = `KP_NUM_SLOTS,
    parameter SLOT_W       = $clog2(NUM_SLOTS),
    parameter TABLE_ADDR_W = 7
) (
    input wire clk,
    input wire rst_n,

    // Slots
    input wire [                NUM_SLOTS-1:0] slot_start_low,
    input wire [                NUM_SLOTS-1:0] slot_start_high,
    input wire [                NUM_SLOTS-1:0] slot_kill,
    input wire [                NUM_SLOTS-1:0] slot_bank,
    input wire [   NUM_SLOTS*`KP_NUM_FEAT-1:0] slot_final,
    input wire [NUM_SLOTS*`KP_SLOT_FEAT_W-1:0] slot_feat,
    input wire [      NUM_SLOTS*NUM_SLOTS-1:0] slot_ahead,

    // Table access from the register port
    input  wire                    table_wr_en,
    input  wire [TABLE_ADDR_W-1:0] table_wr_addr,
    input  wire [  `KP_NODE_W-1:0] table_wr_data,
    input  wire                    host_rd_req,
    input  wire [TABLE_ADDR_W-1:0] host_rd_addr,
    output wire                    host_rd_grant,
    output wire [  `KP_NODE_W-1:0] table_rd_data,

    // Tree results
    output wire                   result_valid,
    output wire [     SLOT_W-1:0] result_slot,
    output wire                   result_high,
    output wire [`KP_SCORE_W-1:0] result_score,
    output wire                   result_reject,
    output wire                   result_fault,

    // Observation
    output wire                    issue_valid,
    output wire [      SLOT_W-1:0] issue_slot,
    output wire                    fire_valid,
    output wire [      SLOT_W-1:0] fire_slot,
    output wire [`KP_NUM_FEAT-1:0] fire_need
);

  localparam NUM_CTX = 2 * NUM_SLOTS;
  localparam NODE_W = `KP_TREE_NODE_IDX_W;
  localparam TESTS_W = 3;
  localparam FEAT_W = `KP_FEAT_W;
  localparam NUM_FEAT = `KP_NUM_FEAT;
  localparam FEAT_IDX_W = `KP_FEAT_IDX_W;
  localparam SLOT_FEAT_W = `KP_SLOT_FEAT_W;
  localparam CHILD_W = `KP_NODE_CHILD_W;
  localparam PRODUCT_W = 48;
  localparam HALF_W = PRODUCT_W / 2;
  localparam [TESTS_W-1:0] MAX_TESTS = `KP_MAX_TESTS;
  localparam [1:0] TYPE_THRESHOLD = `KP_NODE_THRESHOLD;
  localparam [1:0] TYPE_RATIO = `KP_NODE_RATIO;
  localparam [1:0] TYPE_LEAF = `KP_NODE_LEAF;
  localparam [1:0] KIND_NODE = `KP_CHILD_NODE;
  localparam [1:0] KIND_LEAF = `KP_CHILD_LEAF;
  localparam [1:0] KIND_REJECT = `KP_CHILD_REJECT;
  // Host reads wait at most this many cycles before new issues give way
  localparam HOST_WAIT_W = 3;

  integer i;

  // Context state
  reg [NUM_CTX-1:0] ctx_wait_reg;
  reg [NUM_CTX*NUM_FEAT-1:0] ctx_need_reg;
  reg [NUM_CTX*NODE_W-1:0] ctx_node_reg;
  reg [NUM_CTX*TESTS_W-1:0] ctx_tests_reg;

  // Pipeline registers: S0 candidate, S1 to S4 passes, continuation
  reg cand_valid_reg;
  reg [NUM_CTX-1:0] cand_onehot_reg;

  reg s1_valid_reg;
  reg [SLOT_W-1:0] s1_slot_reg;
  reg s1_high_reg;
  reg [NODE_W-1:0] s1_node_reg;
  reg [TESTS_W-1:0] s1_tests_reg;
  reg [SLOT_FEAT_W-1:0] s1_feat_reg;

  // A pass in S2 to S4 is one word: slot, tree, tests, type, children, reject
  localparam PASS_W = SLOT_W + 1 + TESTS_W + 2 + 2 * CHILD_W + 1;
  reg s2_valid_reg;
  reg s3_valid_reg;
  reg s4_valid_reg;
  reg [PASS_W-1:0] s2_pass_reg;
  reg [PASS_W-1:0] s3_pass_reg;
  reg [PASS_W-1:0] s4_pass_reg;
  wire [SLOT_W-1:0] s2_slot;
  wire [SLOT_W-1:0] s3_slot;

  reg cont_valid_reg;
  reg [SLOT_W-1:0] cont_slot_reg;
  reg cont_high_reg;
  reg [NODE_W-1:0] cont_node_reg;
  reg [TESTS_W-1:0] cont_tests_reg;

  reg result_valid_reg;
  reg [SLOT_W-1:0] result_slot_reg;
  reg result_high_reg;
  reg [`KP_SCORE_W-1:0] result_score_reg;
  reg result_reject_reg;
  reg result_fault_reg;

  reg [HOST_WAIT_W-1:0] host_wait_reg;

  // Eligibility and pick by slot order
  reg [NUM_CTX-1:0] eligible;
  reg [NUM_SLOTS-1:0] slot_eligible;
  reg [NUM_SLOTS-1:0] slot_win;
  reg [NUM_CTX-1:0] cand_onehot_next;
  wire cand_live;
  wire cand_issue;
  wire host_take;
  wire host_urgent;

  assign cand_live   = cand_valid_reg & (|(cand_onehot_reg & ctx_wait_reg));
  assign host_urgent = &host_wait_reg;
  assign host_take   = host_rd_req & ~cont_valid_reg & (~cand_live | host_urgent);
  assign cand_issue  = cand_live & ~cont_valid_reg & ~host_take;

  always @(*) begin
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      eligible[i] = ctx_wait_reg[i]
          & ~(|(ctx_need_reg[i*NUM_FEAT+:NUM_FEAT] & ~slot_final[(i/2)*NUM_FEAT+:NUM_FEAT]))
          & ~(cand_onehot_reg[i] & cand_issue);
    end
    for (i = 0; i < NUM_SLOTS; i = i + 1) begin
      slot_eligible[i] = eligible[2*i] | eligible[2*i+1];
    end
    for (i = 0; i < NUM_SLOTS; i = i + 1) begin
      slot_win[i] = slot_eligible[i] & ~(|(slot_ahead[i*NUM_SLOTS+:NUM_SLOTS] & slot_eligible));
    end
    for (i = 0; i < NUM_SLOTS; i = i + 1) begin
      cand_onehot_next[2*i]   = slot_win[i] & eligible[2*i];
      cand_onehot_next[2*i+1] = slot_win[i] & ~eligible[2*i] & eligible[2*i+1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cand_valid_reg  <= 1'b0;
      cand_onehot_reg <= {NUM_CTX{1'b0}};
    end else begin
      cand_valid_reg  <= |slot_eligible;
      cand_onehot_reg <= cand_onehot_next;
    end
  end

  // Host reads give new issues way after a bounded wait
  always @(posedge clk) begin
    if (!rst_n || !host_rd_req || host_take) begin
      host_wait_reg <= {HOST_WAIT_W{1'b0}};
    end else if (!host_urgent) begin
      host_wait_reg <= host_wait_reg + 1'b1;
    end
  end

  // S0: table read
  reg [SLOT_W-1:0] cand_slot;
  reg cand_high;
  reg [NODE_W-1:0] cand_node;
  reg [TESTS_W-1:0] cand_tests;
  wire s0_valid;
  wire [SLOT_W-1:0] s0_slot;
  wire s0_high;
  wire [NODE_W-1:0] s0_node;
  wire [TESTS_W-1:0] s0_tests;
  wire [TABLE_ADDR_W-1:0] s0_addr;

  always @(*) begin
    cand_slot  = {SLOT_W{1'b0}};
    cand_high  = 1'b0;
    cand_node  = {NODE_W{1'b0}};
    cand_tests = {TESTS_W{1'b0}};
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      if (cand_onehot_reg[i]) begin
        cand_slot  = cand_slot | i[SLOT_W:1];
        cand_high  = cand_high | i[0];
        cand_node  = cand_node | ctx_node_reg[i*NODE_W+:NODE_W];
        cand_tests = cand_tests | ctx_tests_reg[i*TESTS_W+:TESTS_W];
      end
    end
  end

  assign s0_valid = cont_valid_reg | cand_issue;
  assign s0_slot  = cont_valid_reg ? cont_slot_reg : cand_slot;
  assign s0_high  = cont_valid_reg ? cont_high_reg : cand_high;
  assign s0_node  = cont_valid_reg ? cont_node_reg : cand_node;
  assign s0_tests = cont_valid_reg ? cont_tests_reg : cand_tests;
  assign s0_addr  = {slot_bank[s0_slot], s0_high, s0_node};

  kp_ram_1r1w #(
      .DEPTH(1 << TABLE_ADDR_W),
      .WIDTH(`KP_NODE_W)
  ) u_table (
      .clk    (clk),
      .rd_en  (s0_valid | host_take),
      .rd_addr(host_take ? host_rd_addr : s0_addr),
      .rd_data(table_rd_data),
      .wr_en  (table_wr_en),
      .wr_addr(table_wr_addr),
      .wr_data(table_wr_data)
  );

  assign host_rd_grant = host_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= s0_valid & ~slot_kill[s0_slot];
    end
  end

  always @(posedge clk) begin
    if (s0_valid) begin
      s1_slot_reg  <= s0_slot;
      s1_high_reg  <= s0_high;
      s1_node_reg  <= s0_node;
      s1_tests_reg <= s0_tests;
      s1_feat_reg  <= slot_feat[s0_slot*SLOT_FEAT_W+:SLOT_FEAT_W];
    end
  end

  // S1: feature select and readiness
  wire [1:0] node_type;
  wire [FEAT_IDX_W-1:0] node_x;
  wire [FEAT_IDX_W-1:0] node_y;
  wire [CHILD_W-1:0] node_true;
  wire [CHILD_W-1:0] node_false;
  wire [`KP_FEAT_W-1:0] node_value;
  wire is_ratio;
  wire is_test;
  wire signed [FEAT_W-1:0] feature_x;
  wire signed [FEAT_W-1:0] feature_y;
  wire [NUM_FEAT-1:0] need;
  wire [NUM_FEAT-1:0] s1_final;
  wire s1_ready;
  wire s1_park;
  wire s1_fire;
  wire y_nonpositive;

  assign node_type = table_rd_data[`KP_NODE_TYPE_LSB+:2];
  assign node_x = {table_rd_data[`KP_NODE_X3], table_rd_data[`KP_NODE_X_LSB+:FEAT_IDX_W-1]};
  assign node_y = {table_rd_data[`KP_NODE_Y3], table_rd_data[`KP_NODE_Y_LSB+:FEAT_IDX_W-1]};
  assign node_true = table_rd_data[`KP_NODE_TRUE_LSB+:CHILD_W];
  assign node_false = table_rd_data[`KP_NODE_FALSE_LSB+:CHILD_W];
  assign node_value = table_rd_data[`KP_NODE_T_LSB+:`KP_FEAT_W];
  assign is_ratio = node_type == TYPE_RATIO;
  assign is_test = (node_type == TYPE_THRESHOLD) | is_ratio;

  // Loading refuses an index above the last feature on a test, but a LEAF
  // word may hold any, so the select reads 0 past the last feature
  wire [(1<<FEAT_IDX_W)*FEAT_W-1:0] s1_feat_all;

  assign s1_feat_all = {{((1 << FEAT_IDX_W) - NUM_FEAT) * FEAT_W{1'b0}}, s1_feat_reg};
  assign feature_x = $signed(s1_feat_all[node_x*FEAT_W+:FEAT_W]);
  assign feature_y = $signed(s1_feat_all[node_y*FEAT_W+:FEAT_W]);
  assign y_nonpositive = feature_y[FEAT_W-1] | ~(|feature_y);

  assign need = ({NUM_FEAT{is_test}} & ({{(NUM_FEAT - 1) {1'b0}}, 1'b1} << node_x))
      | ({NUM_FEAT{is_ratio}} & ({{(NUM_FEAT - 1) {1'b0}}, 1'b1} << node_y));
  assign s1_final = slot_final[s1_slot_reg*NUM_FEAT+:NUM_FEAT];

  assign s1_ready = ~(|(need & ~s1_final));
  assign s1_park = s1_valid_reg & ~s1_ready & ~slot_kill[s1_slot_reg];
  assign s1_fire = s1_valid_reg & s1_ready;

  // Both products run for every node: a*X and b*Y, or X*1 and T*1
  wire signed [FEAT_W-1:0] product_a_in;
  wire [15:0] product_a_scale;
  wire signed [FEAT_W-1:0] product_b_in;
  wire [15:0] product_b_scale;
  wire signed [PRODUCT_W-1:0] product_a;
  wire signed [PRODUCT_W-1:0] product_b;
  wire unused_product_a_valid;
  wire unused_product_b_valid;
  wire unused_product_a_tag;
  wire unused_product_b_tag;

  assign product_a_in = feature_x;
  assign product_a_scale = is_ratio ? node_value[`KP_NODE_A_LSB+:16] : 16'd1;
  assign product_b_in = is_ratio ? feature_y : $signed(node_value);
  assign product_b_scale = is_ratio ? node_value[`KP_NODE_B_LSB+:16] : 16'd1;

  kp_mul32x16 #(
      .TAG_W(1)
  ) u_product_a (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (s1_fire),
      .in_a       (product_a_in),
      .in_b       (product_a_scale),
      .in_tag     (1'b0),
      .out_valid  (unused_product_a_valid),
      .out_product(product_a),
      .out_tag    (unused_product_a_tag)
  );

  kp_mul32x16 #(
      .TAG_W(1)
  ) u_product_b (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (s1_fire),
      .in_a       (product_b_in),
      .in_b       (product_b_scale),
      .in_tag     (1'b0),
      .out_valid  (unused_product_b_valid),
      .out_product(product_b),
      .out_tag    (unused_product_b_tag)
  );

  // S2, S3: products settle
  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s4_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_fire & ~slot_kill[s1_slot_reg];
      s3_valid_reg <= s2_valid_reg & ~slot_kill[s2_slot];
      s4_valid_reg <= s3_valid_reg & ~slot_kill[s3_slot];
    end
  end

  always @(posedge clk) begin
    if (s1_fire) begin
      s2_pass_reg <= {
        s1_slot_reg,
        s1_high_reg,
        s1_tests_reg,
        node_type,
        node_true,
        node_false,
        is_ratio & y_nonpositive
      };
    end
    if (s2_valid_reg) begin
      s3_pass_reg <= s2_pass_reg;
    end
    if (s3_valid_reg) begin
      s4_pass_reg <= s3_pass_reg;
    end
  end

  // S4: compare and child. The sign of a*X - b*Y comes from two half-width
  // compares so that the stage holds less than one 32-bit add.
  wire [SLOT_W-1:0] s4_slot;
  wire s4_high;
  wire [TESTS_W-1:0] s4_tests;
  wire [1:0] s4_type;
  wire [CHILD_W-1:0] s4_true;
  wire [CHILD_W-1:0] s4_false;
  wire s4_reject;
  wire s4_fault;
  wire high_less;
  wire high_equal;
  wire low_less;
  wire product_less;
  wire take_true;
  wire [CHILD_W-1:0] child;
  wire [1:0] child_kind;
  wire s4_tested;
  wire [TESTS_W-1:0] s4_tests_next;
  wire s4_live;
  wire s4_continue;
  wire s4_end;
  wire s4_end_reject;

  assign s2_slot = s2_pass_reg[PASS_W-1-:SLOT_W];
  assign s3_slot = s3_pass_reg[PASS_W-1-:SLOT_W];
  assign {s4_slot, s4_high, s4_tests, s4_type, s4_true, s4_false, s4_reject} = s4_pass_reg;

  assign high_less = $signed(
      product_a[PRODUCT_W-1:HALF_W]
  ) < $signed(
      product_b[PRODUCT_W-1:HALF_W]
  );
  assign high_equal = product_a[PRODUCT_W-1:HALF_W] == product_b[PRODUCT_W-1:HALF_W];
  assign low_less = product_a[HALF_W-1:0] < product_b[HALF_W-1:0];
  assign product_less = high_less | (high_equal & low_less);

  assign take_true = (s4_type == TYPE_LEAF) | ~product_less;
  assign child = take_true ? s4_true : s4_false;
  assign child_kind = child[CHILD_W-1:CHILD_W-2];
  assign s4_tested = s4_type != TYPE_LEAF;
  assign s4_tests_next = s4_tests + {{(TESTS_W - 1) {1'b0}}, s4_tested};

  assign s4_live = s4_valid_reg & ~slot_kill[s4_slot];
  // Following a node child from the fifth test would be a sixth test
  assign s4_fault = (child_kind == KIND_NODE) & ~s4_reject & (s4_tests_next == MAX_TESTS);
  assign s4_end_reject = s4_fault | s4_reject | (child_kind == KIND_REJECT);
  assign s4_continue = s4_live & ~s4_fault & ~s4_reject & (child_kind == KIND_NODE);
  assign s4_end = s4_live & ~s4_continue;

  always @(posedge clk) begin
    if (!rst_n) begin
      cont_valid_reg   <= 1'b0;
      result_valid_reg <= 1'b0;
    end else begin
      cont_valid_reg   <= s4_continue;
      result_valid_reg <= s4_end;
    end
  end

  always @(posedge clk) begin
    if (s4_continue) begin
      cont_slot_reg  <= s4_slot;
      cont_high_reg  <= s4_high;
      cont_node_reg  <= child[NODE_W-1:0];
      cont_tests_reg <= s4_tests_next;
    end
    if (s4_end) begin
      result_slot_reg <= s4_slot;
      result_high_reg <= s4_high;
      result_score_reg  <= (child_kind == KIND_LEAF) && !s4_end_reject ? child[`KP_SCORE_W-1:0] :
          {`KP_SCORE_W{1'b0}};
      result_reject_reg <= s4_end_reject;
      result_fault_reg <= s4_fault;
    end
  end

  // Context updates: start, issue, park and kill
  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_wait_reg <= {NUM_CTX{1'b0}};
    end else begin
      for (i = 0; i < NUM_CTX; i = i + 1) begin
        if ((i % 2 == 0) ? slot_start_low[i/2] : slot_start_high[i/2]) begin
          ctx_wait_reg[i] <= 1'b1;
        end else if (slot_kill[i/2]) begin
          ctx_wait_reg[i] <= 1'b0;
        end else if (s1_park && s1_slot_reg == i[SLOT_W:1] && s1_high_reg == i[0]) begin
          ctx_wait_reg[i] <= 1'b1;
        end else if (cand_issue && cand_onehot_reg[i]) begin
          ctx_wait_reg[i] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      if ((i % 2 == 0) ? slot_start_low[i/2] : slot_start_high[i/2]) begin
        ctx_need_reg[i*NUM_FEAT+:NUM_FEAT] <= {NUM_FEAT{1'b0}};
        ctx_node_reg[i*NODE_W+:NODE_W]     <= {NODE_W{1'b0}};
        ctx_tests_reg[i*TESTS_W+:TESTS_W]  <= {TESTS_W{1'b0}};
      end else if (s1_park && s1_slot_reg == i[SLOT_W:1] && s1_high_reg == i[0]) begin
        ctx_need_reg[i*NUM_FEAT+:NUM_FEAT] <= need;
        ctx_node_reg[i*NODE_W+:NODE_W]     <= s1_node_reg;
        ctx_tests_reg[i*TESTS_W+:TESTS_W]  <= s1_tests_reg;
      end
    end
  end

  // Outputs
  assign result_valid  = result_valid_reg;
  assign result_slot   = result_slot_reg;
  assign result_high   = result_high_reg;
  assign result_score  = result_score_reg;
  assign result_reject = result_reject_reg;
  assign result_fault  = result_fault_reg;

  assign issue_valid   = s0_valid;
  assign issue_slot    = s0_slot;
  assign fire_valid    = s1_fire;
  assign fire_slot     = s1_slot_reg;
  assign fire_need     = need;

endmodule
