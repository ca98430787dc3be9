// Decision forest: two table banks and four barrel evaluators
//
// A slot latches the active bank at its trigger and starts one context per
// tree. Evaluator e runs trees e and e+4 of every slot, closed slots first in
// close order. When the last tree of a slot ends we sum its leaf scores in one
// cycle and compare the sum with the bank's thresholds in the next, and the
// class then holds until the slot is released.
`include "kp_defs.vh"

module kp_tree #(
    parameter NUM_SLOTS   = `KP_NUM_SLOTS,
    // Edges from a trigger's edge (sample t + 1 at the port) to its slot_trigger
    parameter TRIGGER_LAG = `KP_TRIG_LAG + 1,
    parameter ENABLE_FIT  = 1
) (
    input wire clk,
    input wire rst_n,

    // Slot events
    input wire [                NUM_SLOTS-1:0] slot_trigger,
    input wire [                NUM_SLOTS-1:0] slot_close,
    input wire [                NUM_SLOTS-1:0] slot_cancel,
    input wire [                NUM_SLOTS-1:0] slot_release,
    input wire [   NUM_SLOTS*`KP_NUM_FEAT-1:0] slot_final,
    input wire [NUM_SLOTS*`KP_SLOT_FEAT_W-1:0] slot_feat,

    // Results, held from done until release
    output wire [            NUM_SLOTS-1:0] tree_done,
    output wire [NUM_SLOTS*`KP_CLASS_W-1:0] tree_class,
    output wire [          NUM_SLOTS*2-1:0] tree_reason,
    output wire [            NUM_SLOTS-1:0] tree_bank,
    output wire                             table_fault,

    // Register port
    input  wire                      s_reg_valid,
    input  wire                      s_reg_write,
    input  wire [`KP_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [              31:0] s_reg_wdata,
    output wire                      s_reg_ready,
    output wire [              31:0] s_reg_rdata,
    output wire                      s_reg_error,

    // Fit settings, channel c and bank b at 2c + b, with FIT clear where the
    // bank is not valid
    output wire [NUM_SLOTS*`KP_FIT_SET_W-1:0] fit_setting,
    // Bit k is the active bank k + 1 edges ago
    output wire [            TRIGGER_LAG-1:0] bank_history,

    // Weight memories of the channels; valid is one-hot, or all ones for a
    // broadcast write or a walk write
    output wire [               NUM_SLOTS/`KP_SLOTS_PER_CH-1:0] fit_host_valid,
    output wire                                                 fit_host_write,
    output wire                                                 fit_host_clear,
    output wire                                                 fit_host_bank,
    output wire [                           `KP_FIT_ADDR_W-1:0] fit_host_addr,
    output wire [                           `KP_FIT_WORD_W-1:0] fit_host_wdata,
    input  wire [               NUM_SLOTS/`KP_SLOTS_PER_CH-1:0] fit_host_ready,
    input  wire [NUM_SLOTS/`KP_SLOTS_PER_CH*`KP_FIT_WORD_W-1:0] fit_host_rdata
);

  localparam NUM_CH = NUM_SLOTS / `KP_SLOTS_PER_CH;
  localparam SLOT_W = $clog2(NUM_SLOTS);
  localparam NUM_EVAL = 4;
  localparam NUM_TREES = `KP_NUM_TREES;
  localparam NUM_FEAT = `KP_NUM_FEAT;
  localparam SCORE_W = `KP_SCORE_W;
  localparam SUM_W = `KP_SCORE_SUM_W;
  localparam THR_W = 16;
  localparam TREE_COUNT_W = 4;
  localparam TABLE_ADDR_W = 7;
  localparam NODE_W = `KP_NODE_W;
  // Cycles the old bank stays held after a swap, a power of two
  localparam SWAP_HOLD = 32;
  localparam HOLD_W = $clog2(SWAP_HOLD);
  localparam [HOLD_W-1:0] HOLD_LAST = {HOLD_W{1'b1}};

  integer s;
  integer t;

  // Table banks and register port
  wire [1:0] bank_held;
  wire active_bank;
  wire [1:0] bank_valid;
  wire [2*TREE_COUNT_W-1:0] bank_trees;
  wire [2*THR_W-1:0] bank_neutron_thr;
  wire [2*THR_W-1:0] bank_gamma_thr;
  reg [2:0] fault_count;
  wire [NUM_EVAL-1:0] table_wr_en;
  wire [TABLE_ADDR_W-1:0] table_wr_addr;
  wire [NODE_W-1:0] table_wr_data;
  wire [NUM_EVAL-1:0] host_rd_req;
  wire [TABLE_ADDR_W-1:0] host_rd_addr;
  wire [NUM_EVAL-1:0] host_rd_grant;
  wire [NUM_EVAL*NODE_W-1:0] table_rd_data;

  kp_tree_table #(
      .NUM_EVAL    (NUM_EVAL),
      .TABLE_ADDR_W(TABLE_ADDR_W),
      .TREE_COUNT_W(TREE_COUNT_W),
      .ENABLE_FIT  (ENABLE_FIT),
      .NUM_CH      (NUM_CH)
  ) u_table (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_reg_valid     (s_reg_valid),
      .s_reg_write     (s_reg_write),
      .s_reg_addr      (s_reg_addr),
      .s_reg_wdata     (s_reg_wdata),
      .s_reg_ready     (s_reg_ready),
      .s_reg_rdata     (s_reg_rdata),
      .s_reg_error     (s_reg_error),
      .bank_held       (bank_held),
      .active_bank     (active_bank),
      .bank_valid      (bank_valid),
      .bank_trees      (bank_trees),
      .bank_neutron_thr(bank_neutron_thr),
      .bank_gamma_thr  (bank_gamma_thr),
      .fault_count     (fault_count),
      .table_wr_en     (table_wr_en),
      .table_wr_addr   (table_wr_addr),
      .table_wr_data   (table_wr_data),
      .host_rd_req     (host_rd_req),
      .host_rd_addr    (host_rd_addr),
      .host_rd_grant   (host_rd_grant),
      .table_rd_data   (table_rd_data),
      .fit_setting     (fit_setting),
      .fit_host_valid  (fit_host_valid),
      .fit_host_write  (fit_host_write),
      .fit_host_clear  (fit_host_clear),
      .fit_host_bank   (fit_host_bank),
      .fit_host_addr   (fit_host_addr),
      .fit_host_wdata  (fit_host_wdata),
      .fit_host_ready  (fit_host_ready),
      .fit_host_rdata  (fit_host_rdata)
  );

  // A trigger reaches us TRIGGER_LAG edges after its own edge, so it latches
  // the bank that was active then. The old bank stays held for SWAP_HOLD cycles
  // after a swap, which covers that lag, so the bank a late trigger latches is
  // never written under it.
  reg [TRIGGER_LAG-1:0] active_history_reg;
  reg [HOLD_W-1:0] swap_hold_reg;
  wire trigger_bank;
  wire swapped;
  wire [1:0] swap_held;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_history_reg <= {TRIGGER_LAG{1'b0}};
    end else begin
      active_history_reg <= {active_history_reg[TRIGGER_LAG-2:0], active_bank};
    end
  end

  assign trigger_bank = active_history_reg[TRIGGER_LAG-1];
  assign bank_history = active_history_reg;
  assign swapped = active_bank != active_history_reg[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      swap_hold_reg <= {HOLD_W{1'b0}};
    end else if (swapped) begin
      swap_hold_reg <= HOLD_LAST;
    end else if (swap_hold_reg != 0) begin
      swap_hold_reg <= swap_hold_reg - 1'b1;
    end
  end

  assign swap_held[0] = active_bank & (swapped | (swap_hold_reg != 0));
  assign swap_held[1] = ~active_bank & (swapped | (swap_hold_reg != 0));
  // Slot state
  reg [NUM_SLOTS*NUM_FEAT-1:0] final_reg;
  reg [NUM_SLOTS-1:0] busy_reg;
  reg [NUM_SLOTS-1:0] closed_reg;
  reg [NUM_SLOTS*NUM_SLOTS-1:0] closed_before_reg;
  reg [NUM_SLOTS-1:0] bank_reg;
  wire [NUM_SLOTS-1:0] slot_kill;

  assign slot_kill = slot_cancel | slot_release;

  always @(posedge clk) begin
    if (!rst_n) begin
      final_reg <= {NUM_SLOTS * NUM_FEAT{1'b0}};
    end else begin
      final_reg <= slot_final;
    end
  end

  // Close order. A slot closing now goes behind every slot closed before and
  // behind lower slots closing in the same cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg          <= {NUM_SLOTS{1'b0}};
      closed_reg        <= {NUM_SLOTS{1'b0}};
      closed_before_reg <= {NUM_SLOTS * NUM_SLOTS{1'b0}};
      bank_reg          <= {NUM_SLOTS{1'b0}};
    end else begin
      for (s = 0; s < NUM_SLOTS; s = s + 1) begin
        if (slot_trigger[s]) begin
          busy_reg[s] <= 1'b1;
          bank_reg[s] <= trigger_bank;
        end else if (slot_release[s]) begin
          busy_reg[s] <= 1'b0;
        end

        if (slot_trigger[s] || slot_release[s]) begin
          closed_reg[s] <= 1'b0;
        end else if (slot_close[s]) begin
          closed_reg[s] <= 1'b1;
        end

        if (slot_close[s]) begin
          closed_before_reg[s*NUM_SLOTS+:NUM_SLOTS] <= closed_reg | (slot_close & ((1 << s) - 1));
        end else begin
          closed_before_reg[s*NUM_SLOTS+:NUM_SLOTS] <=
              closed_before_reg[s*NUM_SLOTS+:NUM_SLOTS] & ~slot_close;
        end
      end
    end
  end

  // Issue order: closed slots in close order, then open slots by index
  reg [NUM_SLOTS*NUM_SLOTS-1:0] slot_ahead;

  always @(*) begin
    for (s = 0; s < NUM_SLOTS; s = s + 1) begin
      if (closed_reg[s]) begin
        slot_ahead[s*NUM_SLOTS+:NUM_SLOTS] = closed_before_reg[s*NUM_SLOTS+:NUM_SLOTS] & closed_reg;
      end else begin
        slot_ahead[s*NUM_SLOTS+:NUM_SLOTS] = closed_reg | ((1 << s) - 1);
      end
    end
  end

  assign bank_held[0] = swap_held[0] | (|(busy_reg & ~bank_reg));
  assign bank_held[1] = swap_held[1] | (|(busy_reg & bank_reg));

  // Contexts to start. Before the first swap the latched bank is not valid,
  // and the event is REJECT with the forest and table reasons.
  wire [TREE_COUNT_W-1:0] trigger_trees;
  wire trigger_valid;
  reg [NUM_TREES-1:0] start_trees;

  assign trigger_trees = bank_trees[trigger_bank*TREE_COUNT_W+:TREE_COUNT_W];
  assign trigger_valid = bank_valid[trigger_bank];

  always @(*) begin
    for (t = 0; t < NUM_TREES; t = t + 1) begin
      start_trees[t] = trigger_valid & (t < trigger_trees);
    end
  end

  // Evaluators
  wire [NUM_EVAL-1:0] result_valid;
  wire [NUM_EVAL*SLOT_W-1:0] result_slot;
  wire [NUM_EVAL-1:0] result_high;
  wire [NUM_EVAL*SCORE_W-1:0] result_score;
  wire [NUM_EVAL-1:0] result_reject;
  wire [NUM_EVAL-1:0] result_fault;

  // Issue and fire are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_EVAL-1:0] issue_valid;
  wire [NUM_EVAL*SLOT_W-1:0] issue_slot;
  wire [NUM_EVAL-1:0] fire_valid;
  wire [NUM_EVAL*SLOT_W-1:0] fire_slot;
  wire [NUM_EVAL*NUM_FEAT-1:0] fire_need;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar e;
  generate
    for (e = 0; e < NUM_EVAL; e = e + 1) begin : g_eval
      wire [NODE_W-1:0] eval_rd_data;

      assign table_rd_data[e*NODE_W+:NODE_W] = eval_rd_data;

      kp_tree_eval #(
          .NUM_SLOTS   (NUM_SLOTS),
          .SLOT_W      (SLOT_W),
          .TABLE_ADDR_W(TABLE_ADDR_W)
      ) u_eval (
          .clk            (clk),
          .rst_n          (rst_n),
          .slot_start_low (slot_trigger & {NUM_SLOTS{start_trees[e]}}),
          .slot_start_high(slot_trigger & {NUM_SLOTS{start_trees[e+NUM_EVAL]}}),
          .slot_kill      (slot_kill),
          .slot_bank      (bank_reg),
          .slot_final     (final_reg),
          .slot_feat      (slot_feat),
          .slot_ahead     (slot_ahead),
          .table_wr_en    (table_wr_en[e]),
          .table_wr_addr  (table_wr_addr),
          .table_wr_data  (table_wr_data),
          .host_rd_req    (host_rd_req[e]),
          .host_rd_addr   (host_rd_addr),
          .host_rd_grant  (host_rd_grant[e]),
          .table_rd_data  (eval_rd_data),
          .result_valid   (result_valid[e]),
          .result_slot    (result_slot[e*SLOT_W+:SLOT_W]),
          .result_high    (result_high[e]),
          .result_score   (result_score[e*SCORE_W+:SCORE_W]),
          .result_reject  (result_reject[e]),
          .result_fault   (result_fault[e]),
          .issue_valid    (issue_valid[e]),
          .issue_slot     (issue_slot[e*SLOT_W+:SLOT_W]),
          .fire_valid     (fire_valid[e]),
          .fire_slot      (fire_slot[e*SLOT_W+:SLOT_W]),
          .fire_need      (fire_need[e*NUM_FEAT+:NUM_FEAT])
      );
    end
  endgenerate

  // Tree results per slot and tree
  reg [NUM_SLOTS*NUM_TREES-1:0] tree_finish;
  reg [NUM_SLOTS*NUM_TREES*SCORE_W-1:0] tree_score;
  reg [NUM_SLOTS-1:0] slot_reject_now;
  reg [NUM_SLOTS-1:0] slot_fault_now;
  reg [NUM_EVAL-1:0] fault_event;

  always @(*) begin
    tree_finish     = {NUM_SLOTS * NUM_TREES{1'b0}};
    slot_reject_now = {NUM_SLOTS{1'b0}};
    slot_fault_now  = {NUM_SLOTS{1'b0}};
    for (s = 0; s < NUM_SLOTS; s = s + 1) begin
      for (t = 0; t < NUM_TREES; t = t + 1) begin
        if (result_valid[t%NUM_EVAL] && result_slot[(t%NUM_EVAL)*SLOT_W+:SLOT_W] == s[SLOT_W-1:0]
            && result_high[t%NUM_EVAL] == (t >= NUM_EVAL) && !slot_kill[s]) begin
          tree_finish[s*NUM_TREES+t] = 1'b1;
          slot_reject_now[s] = slot_reject_now[s] | result_reject[t%NUM_EVAL];
          slot_fault_now[s] = slot_fault_now[s] | result_fault[t%NUM_EVAL];
        end
      end
    end
    for (t = 0; t < NUM_EVAL; t = t + 1) begin
      fault_event[t] = result_valid[t] & result_fault[t]
          & ~slot_kill[result_slot[t*SLOT_W+:SLOT_W]];
    end
    fault_count = {2'd0, fault_event[0]} + {2'd0, fault_event[1]} + {2'd0, fault_event[2]}
        + {2'd0, fault_event[3]};
  end

  // Slot completion: sum in one cycle, thresholds in the next
  reg [NUM_SLOTS*NUM_TREES-1:0] pending_reg;
  reg [NUM_SLOTS*NUM_TREES*SCORE_W-1:0] score_reg;
  reg [NUM_SLOTS-1:0] reject_reg;
  reg [NUM_SLOTS-1:0] fault_reg;
  reg [NUM_SLOTS-1:0] running_reg;
  reg [NUM_SLOTS-1:0] summed_reg;
  reg [NUM_SLOTS*SUM_W-1:0] sum_reg;
  reg [NUM_SLOTS-1:0] done_reg;
  reg [NUM_SLOTS*`KP_CLASS_W-1:0] class_reg;
  reg [NUM_SLOTS*2-1:0] reason_reg;
  reg table_fault_reg;

  reg [NUM_SLOTS*NUM_TREES-1:0] pending_next;
  reg [NUM_SLOTS*SUM_W-1:0] sum_next;
  reg [NUM_SLOTS*`KP_CLASS_W-1:0] class_next;
  reg [SUM_W-1:0] sum_value;
  reg signed [THR_W-1:0] sum_wide;
  reg signed [THR_W-1:0] neutron_thr;
  reg signed [THR_W-1:0] gamma_thr;

  always @(*) begin
    pending_next = pending_reg & ~tree_finish;
    for (s = 0; s < NUM_SLOTS; s = s + 1) begin
      for (t = 0; t < NUM_TREES; t = t + 1) begin
        tree_score[(s*NUM_TREES+t)*SCORE_W+:SCORE_W] = tree_finish[s*NUM_TREES+t] ?
            result_score[(t%NUM_EVAL)*SCORE_W+:SCORE_W] :
            score_reg[(s*NUM_TREES+t)*SCORE_W+:SCORE_W];
      end
    end
    for (s = 0; s < NUM_SLOTS; s = s + 1) begin
      sum_value = {SUM_W{1'b0}};
      for (t = 0; t < NUM_TREES; t = t + 1) begin
        sum_value = sum_value + {{(SUM_W - SCORE_W) {tree_score[(s*NUM_TREES+t+1)*SCORE_W-1]}},
                                 tree_score[(s*NUM_TREES+t)*SCORE_W+:SCORE_W]};
      end
      sum_next[s*SUM_W+:SUM_W] = sum_value;
    end
    for (s = 0; s < NUM_SLOTS; s = s + 1) begin
      sum_value   = sum_reg[s*SUM_W+:SUM_W];
      neutron_thr = $signed(bank_neutron_thr[bank_reg[s]*THR_W+:THR_W]);
      gamma_thr   = $signed(bank_gamma_thr[bank_reg[s]*THR_W+:THR_W]);
      sum_wide    = $signed({{(THR_W - SUM_W) {sum_value[SUM_W-1]}}, sum_value});
      if (reject_reg[s]) begin
        class_next[s*`KP_CLASS_W+:`KP_CLASS_W] = `KP_CLASS_REJECT;
      end else if (sum_wide >= neutron_thr) begin
        class_next[s*`KP_CLASS_W+:`KP_CLASS_W] = `KP_CLASS_NEUTRON;
      end else if (sum_wide <= gamma_thr) begin
        class_next[s*`KP_CLASS_W+:`KP_CLASS_W] = `KP_CLASS_GAMMA;
      end else begin
        class_next[s*`KP_CLASS_W+:`KP_CLASS_W] = `KP_CLASS_AMBIGUOUS;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg     <= {NUM_SLOTS * NUM_TREES{1'b0}};
      reject_reg      <= {NUM_SLOTS{1'b0}};
      fault_reg       <= {NUM_SLOTS{1'b0}};
      running_reg     <= {NUM_SLOTS{1'b0}};
      summed_reg      <= {NUM_SLOTS{1'b0}};
      done_reg        <= {NUM_SLOTS{1'b0}};
      class_reg       <= {NUM_SLOTS * `KP_CLASS_W{1'b0}};
      reason_reg      <= {NUM_SLOTS * 2{1'b0}};
      table_fault_reg <= 1'b0;
    end else begin
      table_fault_reg <= |fault_event;
      for (s = 0; s < NUM_SLOTS; s = s + 1) begin
        if (slot_trigger[s]) begin
          pending_reg[s*NUM_TREES+:NUM_TREES] <= start_trees;
          reject_reg[s]  <= ~trigger_valid;
          fault_reg[s]   <= ~trigger_valid;
          running_reg[s] <= 1'b1;
          summed_reg[s]  <= 1'b0;
          done_reg[s]    <= 1'b0;
        end else if (slot_release[s]) begin
          pending_reg[s*NUM_TREES+:NUM_TREES] <= {NUM_TREES{1'b0}};
          running_reg[s] <= 1'b0;
          summed_reg[s]  <= 1'b0;
          done_reg[s]    <= 1'b0;
        end else if (slot_cancel[s]) begin
          pending_reg[s*NUM_TREES+:NUM_TREES] <= {NUM_TREES{1'b0}};
          running_reg[s] <= 1'b0;
          summed_reg[s] <= 1'b0;
          if (!done_reg[s]) begin
            done_reg[s] <= 1'b1;
            class_reg[s*`KP_CLASS_W+:`KP_CLASS_W] <= `KP_CLASS_REJECT;
            reason_reg[s*2+:2] <= 2'b00;
          end
        end else begin
          if (running_reg[s]) begin
            pending_reg[s*NUM_TREES+:NUM_TREES] <= pending_next[s*NUM_TREES+:NUM_TREES];
            reject_reg[s] <= reject_reg[s] | slot_reject_now[s];
            fault_reg[s] <= fault_reg[s] | slot_fault_now[s];
            if (pending_next[s*NUM_TREES+:NUM_TREES] == {NUM_TREES{1'b0}}) begin
              running_reg[s] <= 1'b0;
              summed_reg[s]  <= 1'b1;
            end
          end
          if (summed_reg[s]) begin
            summed_reg[s] <= 1'b0;
            done_reg[s] <= 1'b1;
            class_reg[s*`KP_CLASS_W+:`KP_CLASS_W] <= class_next[s*`KP_CLASS_W+:`KP_CLASS_W];
            reason_reg[s*2+:2] <= {fault_reg[s], reject_reg[s]};
          end
        end
      end
    end
  end

  // Scores and sums carry no control state
  always @(posedge clk) begin
    for (s = 0; s < NUM_SLOTS; s = s + 1) begin
      for (t = 0; t < NUM_TREES; t = t + 1) begin
        if (slot_trigger[s]) begin
          score_reg[(s*NUM_TREES+t)*SCORE_W+:SCORE_W] <= {SCORE_W{1'b0}};
        end else begin
          score_reg[(s*NUM_TREES+t)*SCORE_W+:SCORE_W] <=
              tree_score[(s*NUM_TREES+t)*SCORE_W+:SCORE_W];
        end
      end
      if (running_reg[s]) begin
        sum_reg[s*SUM_W+:SUM_W] <= sum_next[s*SUM_W+:SUM_W];
      end
    end
  end

  // Outputs
  assign tree_done   = done_reg;
  assign tree_class  = class_reg;
  assign tree_reason = reason_reg;
  assign tree_bank   = bank_reg;
  assign table_fault = table_fault_reg;

endmodule
