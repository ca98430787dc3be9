// Reference traversal of one tree, from section Evaluation of the specification
`ifndef KP_TREE_WALK_SVH
`define KP_TREE_WALK_SVH

// Result bits: {visits[2:0], fault, reject, score[7:0]}
`define KP_WALK_W 13

// A proof whose trees are shallower and whose values are narrower can say so
// here, which keeps its products small. The defaults cover every table.
`ifndef KP_WALK_STEPS
`define KP_WALK_STEPS `KP_MAX_TESTS
`endif
`ifndef KP_WALK_VALUE_W
`define KP_WALK_VALUE_W `KP_FEAT_W
`endif
`ifndef KP_WALK_SCALE_W
`define KP_WALK_SCALE_W 16
`endif

function automatic [`KP_WALK_W-1:0] kp_tree_walk(
    input [`KP_TREE_NODES*`KP_NODE_W-1:0] tree, input [`KP_SLOT_FEAT_W-1:0] features);
  reg [`KP_NODE_W-1:0] word;
  reg [1:0] node_type;
  reg [`KP_FEAT_IDX_W-1:0] x_index;
  reg [`KP_FEAT_IDX_W-1:0] y_index;
  // Indices past the last feature read 0; only a LEAF word may hold one
  reg [(1<<`KP_FEAT_IDX_W)*`KP_FEAT_W-1:0] all_features;
  reg [`KP_NODE_CHILD_W-1:0] child;
  reg signed [`KP_FEAT_W-1:0] x;
  reg signed [`KP_FEAT_W-1:0] y;
  reg signed [`KP_WALK_VALUE_W+`KP_WALK_SCALE_W:0] left;
  reg signed [`KP_WALK_VALUE_W+`KP_WALK_SCALE_W:0] right;
  reg [`KP_TREE_NODE_IDX_W-1:0] node;
  reg [2:0] visits;
  reg ended;
  reg reject;
  reg fault;
  reg [`KP_SCORE_W-1:0] score;
  integer step;
  begin
    node = 0;
    visits = 0;
    ended = 1'b0;
    reject = 1'b0;
    fault = 1'b0;
    score = 0;
    all_features = {{((1 << `KP_FEAT_IDX_W) * `KP_FEAT_W - `KP_SLOT_FEAT_W) {1'b0}}, features};
    for (step = 0; step < `KP_WALK_STEPS; step = step + 1) begin
      if (!ended) begin
        word = tree[node*`KP_NODE_W+:`KP_NODE_W];
        node_type = word[`KP_NODE_TYPE_LSB+:2];
        x_index = {word[`KP_NODE_X3], word[`KP_NODE_X_LSB+:`KP_FEAT_IDX_W-1]};
        y_index = {word[`KP_NODE_Y3], word[`KP_NODE_Y_LSB+:`KP_FEAT_IDX_W-1]};
        x = all_features[x_index*`KP_FEAT_W+:`KP_FEAT_W];
        y = all_features[y_index*`KP_FEAT_W+:`KP_FEAT_W];
        visits = visits + 1'b1;
        if (node_type == `KP_NODE_LEAF) begin
          child = word[`KP_NODE_TRUE_LSB+:`KP_NODE_CHILD_W];
        end else if (node_type == `KP_NODE_RATIO) begin
          left = $signed({1'b0, word[`KP_NODE_A_LSB+:`KP_WALK_SCALE_W]}) *
              $signed(x[`KP_WALK_VALUE_W-1:0]);
          right = $signed({1'b0, word[`KP_NODE_B_LSB+:`KP_WALK_SCALE_W]}) *
              $signed(y[`KP_WALK_VALUE_W-1:0]);
          child = (left >= right) ? word[`KP_NODE_TRUE_LSB+:`KP_NODE_CHILD_W] :
              word[`KP_NODE_FALSE_LSB+:`KP_NODE_CHILD_W];
        end else begin
          child = (x >= $signed(word[`KP_NODE_T_LSB+:`KP_FEAT_W])) ?
              word[`KP_NODE_TRUE_LSB+:`KP_NODE_CHILD_W] :
              word[`KP_NODE_FALSE_LSB+:`KP_NODE_CHILD_W];
        end

        // A ratio with Y <= 0 counts as a test and ends in a reject leaf
        if ((node_type == `KP_NODE_RATIO) && (y <= 0)) begin
          ended  = 1'b1;
          reject = 1'b1;
        end else if (child[`KP_NODE_CHILD_W-1-:2] == `KP_CHILD_NODE) begin
          if (visits == `KP_MAX_TESTS) begin
            ended  = 1'b1;
            reject = 1'b1;
            fault  = 1'b1;
          end
          node = child[`KP_TREE_NODE_IDX_W-1:0];
        end else if (child[`KP_NODE_CHILD_W-1-:2] == `KP_CHILD_LEAF) begin
          ended = 1'b1;
          score = child[`KP_SCORE_W-1:0];
        end else begin
          ended  = 1'b1;
          reject = 1'b1;
        end
      end
    end
    kp_tree_walk = {visits, fault, reject, score};
  end
endfunction

`endif
