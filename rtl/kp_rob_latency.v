// Class latency counters and their running maximum
//
// Each slot counts cycles from slot_gate_end, the cycle its last sample
// t + Elast is integrated, until the forest result and the shift verdict are
// both in, saturating at 255. A fit window that ends last puts that cycle up
// to 24 cycles further ahead of close, so the count never refers to the close.
// The latencies finishing in a cycle go through a pipelined maximum tree into
// the running maximum. A clear drops everything finished up to and including
// its own cycle.
module kp_rob_latency #(
    parameter NUM_SLOTS = 32
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire [NUM_SLOTS-1:0] slot_gate_end,
    input  wire [NUM_SLOTS-1:0] tree_done,
    input  wire [NUM_SLOTS-1:0] shift_valid,
    input  wire                 clear,
    output wire [          7:0] latency_max
);

  localparam COUNT_W = 8;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_SATURATED = {COUNT_W{1'b1}};
  localparam GROUP = 4;
  localparam STAGE1_W = (NUM_SLOTS + GROUP - 1) / GROUP;
  localparam STAGE2_W = (STAGE1_W + GROUP - 1) / GROUP;

  integer                 slot;
  integer                 leaf;

  wire    [NUM_SLOTS-1:0] known;
  reg     [NUM_SLOTS-1:0] run_reg;
  reg     [  COUNT_W-1:0] count_reg    [     0:NUM_SLOTS-1];
  reg     [  COUNT_W-1:0] finished     [0:GROUP*STAGE1_W-1];
  reg     [  COUNT_W-1:0] stage1_padded[0:GROUP*STAGE2_W-1];

  reg     [  COUNT_W-1:0] stage1_next  [      0:STAGE1_W-1];
  reg     [  COUNT_W-1:0] stage1_reg   [      0:STAGE1_W-1];
  reg     [  COUNT_W-1:0] stage2_next  [      0:STAGE2_W-1];
  reg     [  COUNT_W-1:0] stage2_reg   [      0:STAGE2_W-1];
  reg     [  COUNT_W-1:0] stage3_next;
  reg     [  COUNT_W-1:0] max_reg;

  function automatic [COUNT_W-1:0] max2;
    input [COUNT_W-1:0] first;
    input [COUNT_W-1:0] second;
    begin
      max2 = (first > second) ? first : second;
    end
  endfunction

  function automatic [COUNT_W-1:0] max4;
    input [COUNT_W-1:0] first;
    input [COUNT_W-1:0] second;
    input [COUNT_W-1:0] third;
    input [COUNT_W-1:0] fourth;
    begin
      max4 = max2(max2(first, second), max2(third, fourth));
    end
  endfunction

  assign known = tree_done & shift_valid;

  // Per-slot counters. A class known in the gate-end cycle itself counts 0.
  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= {NUM_SLOTS{1'b0}};
    end else begin
      run_reg <= (run_reg | slot_gate_end) & ~known;
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
      if (slot_gate_end[slot]) begin
        count_reg[slot] <= COUNT_ONE;
      end else if (run_reg[slot] && count_reg[slot] != COUNT_SATURATED) begin
        count_reg[slot] <= count_reg[slot] + COUNT_ONE;
      end
    end
  end

  always @(*) begin
    for (slot = 0; slot < GROUP * STAGE1_W; slot = slot + 1) begin
      finished[slot] = {COUNT_W{1'b0}};
      if (slot < NUM_SLOTS && known[slot] && run_reg[slot]) begin
        finished[slot] = count_reg[slot];
      end
    end
  end

  // Maximum tree, two levels a stage
  always @(*) begin
    for (leaf = 0; leaf < STAGE1_W; leaf = leaf + 1) begin
      stage1_next[leaf] = max4(finished[leaf*GROUP], finished[leaf*GROUP+1], finished[leaf*GROUP+2],
                               finished[leaf*GROUP+3]);
    end
    for (leaf = 0; leaf < GROUP * STAGE2_W; leaf = leaf + 1) begin
      stage1_padded[leaf] = (leaf < STAGE1_W) ? stage1_reg[leaf] : {COUNT_W{1'b0}};
    end
    for (leaf = 0; leaf < STAGE2_W; leaf = leaf + 1) begin
      stage2_next[leaf] = max4(
        stage1_padded[leaf*GROUP],
        stage1_padded[leaf*GROUP+1],
        stage1_padded[leaf*GROUP+2],
        stage1_padded[leaf*GROUP+3]
      );
    end
    stage3_next = max_reg;
    for (leaf = 0; leaf < STAGE2_W; leaf = leaf + 1) begin
      stage3_next = max2(stage3_next, stage2_reg[leaf]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      for (leaf = 0; leaf < STAGE1_W; leaf = leaf + 1) begin
        stage1_reg[leaf] <= {COUNT_W{1'b0}};
      end
      for (leaf = 0; leaf < STAGE2_W; leaf = leaf + 1) begin
        stage2_reg[leaf] <= {COUNT_W{1'b0}};
      end
      max_reg <= {COUNT_W{1'b0}};
    end else begin
      for (leaf = 0; leaf < STAGE1_W; leaf = leaf + 1) begin
        stage1_reg[leaf] <= stage1_next[leaf];
      end
      for (leaf = 0; leaf < STAGE2_W; leaf = leaf + 1) begin
        stage2_reg[leaf] <= stage2_next[leaf];
      end
      max_reg <= stage3_next;
    end
  end

  assign latency_max = max_reg;

endmodule
