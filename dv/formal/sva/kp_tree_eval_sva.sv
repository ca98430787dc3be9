// Forest evaluator leaves, exactly-once results and the lone-event bound, as concurrent SVA
`include "kp_defs.vh"
`include "kp_tree_walk.svh"

module kp_tree_eval_sva #(
    parameter NUM_SLOTS    = 32,
    parameter TABLE_ADDR_W = 7
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [                NUM_SLOTS-1:0] slot_start_low,
    input logic [                NUM_SLOTS-1:0] slot_start_high,
    input logic [                NUM_SLOTS-1:0] slot_kill,
    input logic [                NUM_SLOTS-1:0] slot_bank,
    input logic [   NUM_SLOTS*`KP_NUM_FEAT-1:0] slot_final,
    input logic [NUM_SLOTS*`KP_SLOT_FEAT_W-1:0] slot_feat,
    input logic                                 table_wr_en,
    input logic [             TABLE_ADDR_W-1:0] table_wr_addr,
    input logic [               `KP_NODE_W-1:0] table_wr_data,
    input logic                                 result_valid,
    input logic [        $clog2(NUM_SLOTS)-1:0] result_slot,
    input logic                                 result_high,
    input logic [              `KP_SCORE_W-1:0] result_score,
    input logic                                 result_reject,
    input logic                                 result_fault
);

  localparam NUM_CTX = 2 * NUM_SLOTS;
  localparam NODES = `KP_TREE_NODES;
  localparam AGE_W = 8;

  // Table as written, and the reference leaf of the context that ends
  logic [`KP_NODE_W-1:0] table_words[2**TABLE_ADDR_W];
  logic [NODES*`KP_NODE_W-1:0] tree;
  logic [`KP_WALK_W-1:0] walk;
  logic [NUM_CTX-1:0] starting;
  logic [NUM_CTX-1:0] open;
  logic [NUM_CTX-1:0] alone;
  logic [AGE_W-1:0] age[NUM_CTX];
  logic [$clog2(NUM_CTX)-1:0] ending;

  always_ff @(posedge clk) begin
    if (table_wr_en) table_words[table_wr_addr] <= table_wr_data;
  end

  always_comb begin
    for (int node = 0; node < NODES; node++) begin
      tree[node*`KP_NODE_W+:`KP_NODE_W] =
          table_words[{slot_bank[result_slot], result_high, 5'(unsigned'(node))}];
    end
    walk = kp_tree_walk(tree, slot_feat[result_slot*`KP_SLOT_FEAT_W+:`KP_SLOT_FEAT_W]);
    ending = {result_slot, result_high};
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      starting[2*slot]   = slot_start_low[slot];
      starting[2*slot+1] = slot_start_high[slot];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open  <= '0;
      alone <= '0;
    end else begin
      for (int context_index = 0; context_index < NUM_CTX; context_index++) begin
        if (starting[context_index]) begin
          open[context_index] <= 1'b1;
          age[context_index] <= 1;
          // Alone: its slot's features all final, no other context waiting or starting
          alone[context_index] <= (&slot_final[(context_index/2)*`KP_NUM_FEAT+:`KP_NUM_FEAT]) &&
              ((open & ~(1 << context_index) & ~(1 << (context_index ^ 1))) == '0) &&
              ((starting & ~(1 << context_index) & ~(1 << (context_index ^ 1))) == '0);
        end else begin
          if (slot_kill[context_index/2] ||
              (result_valid && ending == $clog2(NUM_CTX)'(context_index))) begin
            open[context_index] <= 1'b0;
          end
          if (age[context_index] != '1) age[context_index] <= age[context_index] + 1'b1;
          if ((starting & ~(1 << (context_index ^ 1))) != '0) alone[context_index] <= 1'b0;
          // The mask seen at the start can still be the previous event's
          if (!(&slot_final[(context_index/2)*`KP_NUM_FEAT+:`KP_NUM_FEAT])) begin
            alone[context_index] <= 1'b0;
          end
        end
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  a_result_once :
  assert property (result_valid |-> open[ending]);
  a_result_reject :
  assert property (result_valid |-> result_reject == walk[8] && result_fault == walk[9]);
  a_result_leaf :
  assert property (result_valid && !walk[8] |-> result_score == walk[7:0]);

  // The lone-event bound of 3 + 5k cycles, k the node words the context visits
  for (genvar context_index = 0; context_index < NUM_CTX; context_index++) begin : g_context
    logic [NODES*`KP_NODE_W-1:0] own_tree;
    logic [`KP_WALK_W-1:0] own_walk;
    logic [AGE_W-1:0] bound;

    always_comb begin
      for (int node = 0; node < NODES; node++) begin
        own_tree[node*`KP_NODE_W+:`KP_NODE_W] =
            table_words[{slot_bank[context_index/2], 1'(context_index % 2), 5'(unsigned'(node))}];
      end
      own_walk = kp_tree_walk(own_tree,
                              slot_feat[(context_index/2)*`KP_SLOT_FEAT_W+:`KP_SLOT_FEAT_W]);
      bound = AGE_W'(3 + 5 * own_walk[12:10]);
    end

    a_lone_bound :
    assert property (open[context_index] && alone[context_index] &&
                     !(result_valid && ending == context_index) |-> age[context_index] < bound);
    c_lone :
    cover property (result_valid && ending == context_index && alone[context_index]);
  end

endmodule

bind kp_tree_eval kp_tree_eval_sva #(
    .NUM_SLOTS   (NUM_SLOTS),
    .TABLE_ADDR_W(TABLE_ADDR_W)
) u_kp_tree_eval_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .slot_start_low (slot_start_low),
    .slot_start_high(slot_start_high),
    .slot_kill      (slot_kill),
    .slot_bank      (slot_bank),
    .slot_final     (slot_final),
    .slot_feat      (slot_feat),
    .table_wr_en    (table_wr_en),
    .table_wr_addr  (table_wr_addr),
    .table_wr_data  (table_wr_data),
    .result_valid   (result_valid),
    .result_slot    (result_slot),
    .result_high    (result_high),
    .result_score   (result_score),
    .result_reject  (result_reject),
    .result_fault   (result_fault)
);
