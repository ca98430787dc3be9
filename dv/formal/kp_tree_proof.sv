// Proof harness for kp_tree_eval: two trees end at the reference leaf within their bound
`include "kp_defs.vh"
// Two tests a path, 4-bit features and 3-bit scales, as the parameters below
`define KP_WALK_STEPS 2
`define KP_WALK_VALUE_W 4
`define KP_WALK_SCALE_W 3
`include "kp_tree_walk.svh"

module kp_tree_proof #(
    parameter NUM_SLOTS = 2,
    // Node words per tree: a root and two children whose own children are
    // leaves, so a tree has depth 3 and a path takes at most two tests
    parameter NODES     = 3,
    // Features are signed values of FEAT_BITS, ratio scales unsigned of SCALE_BITS
    parameter FEAT_BITS  = 4,
    parameter SCALE_BITS = 3,
    parameter START_CYCLES = 2
) (
    input wire clk,

    // Free inputs
    input wire                                 rst_n,
    input wire [                NUM_SLOTS-1:0] start_request,
    input wire [   NUM_SLOTS*`KP_NUM_FEAT-1:0] final_request,
    input wire [NUM_SLOTS*`KP_SLOT_FEAT_W-1:0] early_value
);

  localparam SLOT_W = $clog2(NUM_SLOTS);
  localparam NUM_FEAT = `KP_NUM_FEAT;
  localparam FEAT_W = `KP_FEAT_W;
  localparam NODE_W = `KP_NODE_W;
  localparam SLOT_FEAT_W = `KP_SLOT_FEAT_W;
  localparam TABLE_ADDR_W = 7;
  localparam AGE_W = 6;

  integer index;
  genvar slot;
  genvar tree;
  genvar node;

  // Free constants hold their unknown initial value: the node words of the
  // two trees, which the table model returns, and the final feature values
  // of each slot
  reg [NODE_W-1:0] word_reg[0:1][0:NODES-1];
  reg [SLOT_FEAT_W-1:0] value_reg[0:NUM_SLOTS-1];
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    for (index = 0; index < NODES; index = index + 1) begin
      word_reg[0][index] <= word_reg[0][index];
      word_reg[1][index] <= word_reg[1][index];
    end
    for (index = 0; index < NUM_SLOTS; index = index + 1) begin
      value_reg[index] <= value_reg[index];
    end
  end

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Table words obey the load rules of section Load rules, with node
  // children kept below NODES
  generate
    for (tree = 0; tree < 2; tree = tree + 1) begin : g_tree_rules
      for (node = 0; node < NODES; node = node + 1) begin : g_node_rules
        wire [NODE_W-1:0] word = word_reg[tree][node];
        wire [1:0] node_type = word[`KP_NODE_TYPE_LSB+:2];
        wire [`KP_NODE_CHILD_W-1:0] child_true = word[`KP_NODE_TRUE_LSB+:`KP_NODE_CHILD_W];
        wire [`KP_NODE_CHILD_W-1:0] child_false = word[`KP_NODE_FALSE_LSB+:`KP_NODE_CHILD_W];
        wire [1:0] kind_true = child_true[`KP_NODE_CHILD_W-1-:2];
        wire [1:0] kind_false = child_false[`KP_NODE_CHILD_W-1-:2];
        wire [`KP_FEAT_IDX_W-1:0] x_index = {word[`KP_NODE_X3], word[`KP_NODE_X_LSB+:3]};
        wire [`KP_FEAT_IDX_W-1:0] y_index = {word[`KP_NODE_Y3], word[`KP_NODE_Y_LSB+:3]};
        always @(*) begin
          assume (node_type != 2'd3);
          assume (kind_true != 2'd3);
          assume (kind_false != 2'd3);
          // Tests name features up to 11, Y only for RATIO; the reserved
          // bits and a LEAF word's indices stay free
          if (node_type != `KP_NODE_LEAF) assume (x_index < NUM_FEAT);
          if (node_type == `KP_NODE_RATIO) assume (y_index < NUM_FEAT);
          if (kind_true == `KP_CHILD_NODE) begin
            assume (node == 0);
            assume (child_true[7:0] > node);
            assume (child_true[7:0] < NODES);
          end
          if (kind_false == `KP_CHILD_NODE && node_type != `KP_NODE_LEAF) begin
            assume (node == 0);
            assume (child_false[7:0] > node);
            assume (child_false[7:0] < NODES);
          end
          if (node_type == `KP_NODE_LEAF) assume (kind_true != `KP_CHILD_NODE);
          if (node_type == `KP_NODE_RATIO) begin
            assume (word[`KP_NODE_A_LSB+SCALE_BITS+:16-SCALE_BITS] == 0);
            assume (word[`KP_NODE_B_LSB+SCALE_BITS+:16-SCALE_BITS] == 0);
          end else begin
            assume (word[31:FEAT_BITS] == {(32 - FEAT_BITS) {word[FEAT_BITS]}});
          end
        end
      end
    end

    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin : g_value_rules
      for (node = 0; node < NUM_FEAT; node = node + 1) begin : g_feature
        wire [FEAT_W-1:0] value = value_reg[slot][node*FEAT_W+:FEAT_W];
        wire [FEAT_W-1:0] early = early_value[(slot*NUM_FEAT+node)*FEAT_W+:FEAT_W];
        always @(*) begin
          assume (value[FEAT_W-1:FEAT_BITS-1] == {(FEAT_W - FEAT_BITS + 1) {value[FEAT_BITS-1]}});
          assume (early[FEAT_W-1:FEAT_BITS-1] == {(FEAT_W - FEAT_BITS + 1) {early[FEAT_BITS-1]}});
        end
      end
    end
  endgenerate

  // Slots start once, both trees together. Final bits only
  // rise, and a feature shows its final value once its bit is set. The
  // evaluator sees the bits a cycle later, as kp_tree registers them, so a
  // value is always in place before its bit.
  reg [NUM_SLOTS-1:0] begun_reg;
  reg [NUM_SLOTS*NUM_FEAT-1:0] final_reg;
  reg [NUM_SLOTS*NUM_FEAT-1:0] final_seen_reg;
  wire [NUM_SLOTS-1:0] slot_start;
  reg [NUM_SLOTS*SLOT_FEAT_W-1:0] slot_feat;

  // Starts fall in the first START_CYCLES cycles after reset, so that every
  // result falls inside the depth of the proof
  reg [2:0] since_reset_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_reset_reg <= 3'd0;
    end else if (since_reset_reg != 3'd7) begin
      since_reset_reg <= since_reset_reg + 1'b1;
    end
  end

  assign slot_start = start_request & ~begun_reg &
      {NUM_SLOTS{rst_n && (since_reset_reg < START_CYCLES)}};

  // Features may already be final when the proof begins, so a slot can
  // start with every feature final
  always @(posedge clk) begin
    if (!rst_n) begin
      begun_reg <= {NUM_SLOTS{1'b0}};
    end else begin
      begun_reg <= begun_reg | slot_start;
    end
    final_reg      <= final_reg | final_request;
    final_seen_reg <= final_reg;
  end

  always @(*) begin
    if (!started) assume (final_seen_reg == final_reg);
  end

  always @(*) begin
    for (index = 0; index < NUM_SLOTS * NUM_FEAT; index = index + 1) begin
      slot_feat[index*FEAT_W+:FEAT_W] = final_reg[index] ?
          value_reg[index/NUM_FEAT][(index%NUM_FEAT)*FEAT_W+:FEAT_W] :
          early_value[index*FEAT_W+:FEAT_W];
    end
  end

  // Unit under proof; lower slots are ahead, as for open slots in kp_tree
  wire result_valid;
  wire [SLOT_W-1:0] result_slot;
  wire result_high;
  wire [`KP_SCORE_W-1:0] result_score;
  wire result_reject;
  wire result_fault;
  wire host_rd_grant;
  wire [NODE_W-1:0] table_rd_data;
  wire issue_valid;
  wire [SLOT_W-1:0] issue_slot;
  wire fire_valid;
  wire [SLOT_W-1:0] fire_slot;
  wire [NUM_FEAT-1:0] fire_need;
  reg [NUM_SLOTS*NUM_SLOTS-1:0] slot_ahead;

  always @(*) begin
    for (index = 0; index < NUM_SLOTS; index = index + 1) begin
      slot_ahead[index*NUM_SLOTS+:NUM_SLOTS] = (1 << index) - 1;
    end
  end

  kp_tree_eval #(
      .NUM_SLOTS   (NUM_SLOTS),
      .TABLE_ADDR_W(TABLE_ADDR_W)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_start_low (slot_start),
      .slot_start_high(slot_start),
      .slot_kill      ({NUM_SLOTS{1'b0}}),
      .slot_bank      ({NUM_SLOTS{1'b0}}),
      .slot_final     (final_seen_reg),
      .slot_feat      (slot_feat),
      .slot_ahead     (slot_ahead),
      .table_wr_en    (1'b0),
      .table_wr_addr  ({TABLE_ADDR_W{1'b0}}),
      .table_wr_data  ({NODE_W{1'b0}}),
      .host_rd_req    (1'b0),
      .host_rd_addr   ({TABLE_ADDR_W{1'b0}}),
      .host_rd_grant  (host_rd_grant),
      .table_rd_data  (table_rd_data),
      .result_valid   (result_valid),
      .result_slot    (result_slot),
      .result_high    (result_high),
      .result_score   (result_score),
      .result_reject  (result_reject),
      .result_fault   (result_fault),
      .issue_valid    (issue_valid),
      .issue_slot     (issue_slot),
      .fire_valid     (fire_valid),
      .fire_slot      (fire_slot),
      .fire_need      (fire_need)
  );

  // Both trees as the table model and the reference read them
  reg [`KP_TREE_NODES*NODE_W-1:0] tree_words[0:1];
  wire [2*`KP_TREE_NODES*NODE_W-1:0] table_words = {tree_words[1], tree_words[0]};

  always @(*) begin
    tree_words[0] = {`KP_TREE_NODES * NODE_W{1'b0}};
    tree_words[1] = {`KP_TREE_NODES * NODE_W{1'b0}};
    for (index = 0; index < NODES; index = index + 1) begin
      tree_words[0][index*NODE_W+:NODE_W] = word_reg[0][index];
      tree_words[1][index*NODE_W+:NODE_W] = word_reg[1][index];
    end
  end

  // Each context: started, ended, its age, and whether it ran alone with
  // every feature final from its start
  generate
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin : g_slot
      reg [AGE_W-1:0] age_reg;
      reg alone_reg;
      wire [NUM_SLOTS-1:0] others = begun_reg & ~(1 << slot);
      for (tree = 0; tree < 2; tree = tree + 1) begin : g_tree
        wire [`KP_WALK_W-1:0] walk = kp_tree_walk(tree_words[tree], value_reg[slot]);
        wire [2:0] visits = walk[12:10];
        wire ends = result_valid && (result_slot == slot) && (result_high == tree);
        reg open_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            open_reg <= 1'b0;
          end else begin
            open_reg <= slot_start[slot] || (open_reg && !ends);
          end
        end

        always @(posedge clk) begin
          if (started && rst_n) begin
            // Exactly one result per start
            assert (!ends || open_reg);
            // The reference leaf, or the reference reject with its fault
            if (ends) begin
              assert (result_reject == walk[8]);
              assert (result_fault == walk[9]);
              if (!walk[8]) assert (result_score == walk[7:0]);
            end
            // Within 3 + 5k cycles of the start for k node words visited, when
            // the event runs alone with its features final
            if (open_reg && alone_reg && !ends) assert (age_reg < 3 + 5 * visits);
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          age_reg   <= {AGE_W{1'b0}};
          alone_reg <= 1'b0;
        end else if (slot_start[slot]) begin
          age_reg   <= 1;
          alone_reg <= (&final_seen_reg[slot*NUM_FEAT+:NUM_FEAT]) && (others == 0) &&
              ((slot_start & ~(1 << slot)) == 0);
        end else begin
          if (age_reg != {AGE_W{1'b1}}) age_reg <= age_reg + 1'b1;
          if (slot_start != 0) alone_reg <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (started && rst_n) begin
          cover (g_tree[0].ends && (g_tree[0].visits == 2) && !g_tree[0].walk[8]);
          cover (g_tree[1].ends && g_tree[1].walk[8]);
          cover (g_tree[1].ends && alone_reg && (g_tree[1].visits == 2));
        end
      end
    end
  endgenerate

endmodule
