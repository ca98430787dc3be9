// Bound checker for kp_tree
module kp_tree_checker #(
    parameter NUM_SLOTS = 32,
    parameter NUM_EVAL  = 4,
    parameter SLOT_W    = 5,
    parameter NUM_FEAT  = 12,
    parameter NUM_CH    = 16,
    parameter CLASS_W   = 2,
    // Close to done with at most 16 slots waiting: 180 cycles for 16 closes of
    // a forest with five tests after close, plus 25 for open-event contexts
    // that still hold the barrel positions
    parameter int unsigned BOUND = 205,
    // Any load: at most 31 waiting slots ahead, 332 cycles plus the same 25
    parameter int unsigned BOUND_ANY = 360
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [         NUM_SLOTS-1:0] slot_close,
    input logic [         NUM_SLOTS-1:0] slot_cancel,
    input logic [         NUM_SLOTS-1:0] slot_release,
    input logic [NUM_SLOTS*NUM_FEAT-1:0] slot_final,
    input logic [         NUM_SLOTS-1:0] busy,
    input logic [         NUM_SLOTS-1:0] tree_done,
    input logic [ NUM_SLOTS*CLASS_W-1:0] tree_class,
    input logic [       NUM_SLOTS*2-1:0] tree_reason,
    input logic [          NUM_EVAL-1:0] issue_valid,
    input logic [   NUM_EVAL*SLOT_W-1:0] issue_slot,
    input logic [          NUM_EVAL-1:0] fire_valid,
    input logic [   NUM_EVAL*SLOT_W-1:0] fire_slot,
    input logic [ NUM_EVAL*NUM_FEAT-1:0] fire_need,
    input logic                          active_bank,
    input logic [                   1:0] bank_held,
    input logic [            NUM_CH-1:0] fit_host_valid,
    input logic                          fit_host_write,
    input logic                          fit_host_clear,
    input logic                          fit_host_bank,
    input logic [                   8:0] fit_host_addr,
    input logic [            NUM_CH-1:0] fit_host_ready
);

  localparam COUNT_W = 10;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Slots closed and waiting for their class
  logic [NUM_SLOTS-1:0] waiting;
  logic [          5:0] waiting_count;
  logic                 counted;

  always_comb begin
    waiting_count = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      counted = waiting[slot] | (slot_close[slot] & ~slot_cancel[slot] & ~tree_done[slot]);
      waiting_count += {5'd0, counted};
    end
  end

  genvar s;
  genvar e;
  generate
    for (s = 0; s < NUM_SLOTS; s++) begin : g_slot
      logic               slot_waiting;
      logic [COUNT_W-1:0] age;
      logic [COUNT_W-1:0] limit;

      always_ff @(posedge clk) begin
        if (!rst_n || slot_release[s] || tree_done[s]) begin
          slot_waiting <= 1'b0;
          age          <= '0;
        end else if (slot_close[s] && !slot_cancel[s]) begin
          slot_waiting <= 1'b1;
          age          <= '0;
          limit        <= waiting_count <= 6'd16 ? COUNT_W'(BOUND) : COUNT_W'(BOUND_ANY);
        end else if (slot_waiting) begin
          age <= age + 1'b1;
        end
      end

      assign waiting[s] = slot_waiting;

      // Class within its bound after close
      a_class_in_bound :
      assert property (slot_waiting |-> age < limit);

      // Done and its class hold until release
      a_done_held :
      assert property (tree_done[s] && !slot_release[s] |=> tree_done[s]);
      a_class_held :
      assert property (tree_done[s] && !slot_release[s] |=> $stable(
          tree_class[s*CLASS_W+:CLASS_W]
      ) && $stable(
          tree_reason[s*2+:2]
      ));
      a_done_busy :
      assert property (tree_done[s] |-> busy[s]);
    end

    for (e = 0; e < NUM_EVAL; e++) begin : g_eval
      // Issue only for a busy slot
      a_issue_busy :
      assert property (issue_valid[e] |-> busy[issue_slot[e*SLOT_W+:SLOT_W]]);

      // A node fires only on final features
      a_fire_final :
      assert property (fire_valid[e] |->
          (fire_need[e*NUM_FEAT+:NUM_FEAT]
           & ~slot_final[fire_slot[e*SLOT_W+:SLOT_W]*NUM_FEAT+:NUM_FEAT]) == '0);
    end
  endgenerate

  // Weight memory port. A write reaches one channel or all of them, and a
  // walk write all of them; a read one channel.
  logic fit_host_writing;
  logic fit_host_reading;

  assign fit_host_writing = (fit_host_valid != '0) && (fit_host_write || fit_host_clear);
  assign fit_host_reading = (fit_host_valid != '0) && !fit_host_write && !fit_host_clear;

  a_fit_host_shape :
  assert property (fit_host_valid == '0 || fit_host_valid == '1 || $onehot(fit_host_valid));
  a_fit_host_one_kind :
  assert property (!(fit_host_write && fit_host_clear));
  a_fit_walk_all :
  assert property (fit_host_valid != '0 && fit_host_clear |-> fit_host_valid == '1);
  a_fit_read_one :
  assert property (fit_host_reading |-> $onehot(fit_host_valid));

  // Writes never meet an engine: they go only to a bank that is neither
  // active nor held, and every channel takes them in their first cycle
  a_fit_write_free_bank :
  assert property (fit_host_writing |-> fit_host_bank != active_bank && !bank_held[fit_host_bank]);
  a_fit_write_taken :
  assert property (fit_host_writing |-> (fit_host_valid & ~fit_host_ready) == '0);

  // A read is held until its channel is ready
  a_fit_read_held :
  assert property (fit_host_reading && (fit_host_valid & fit_host_ready) == '0 |=>
      fit_host_reading && $stable(
      {fit_host_valid, fit_host_bank, fit_host_addr}
  ));

endmodule

bind kp_tree kp_tree_checker #(
    .NUM_SLOTS(NUM_SLOTS),
    .NUM_EVAL (NUM_EVAL),
    .SLOT_W   (SLOT_W),
    .NUM_FEAT (NUM_FEAT),
    .NUM_CH   (NUM_CH)
) u_kp_tree_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .slot_close    (slot_close),
    .slot_cancel   (slot_cancel),
    .slot_release  (slot_release),
    .slot_final    (slot_final),
    .busy          (busy_reg),
    .tree_done     (tree_done),
    .tree_class    (tree_class),
    .tree_reason   (tree_reason),
    .issue_valid   (issue_valid),
    .issue_slot    (issue_slot),
    .fire_valid    (fire_valid),
    .fire_slot     (fire_slot),
    .fire_need     (fire_need),
    .active_bank   (active_bank),
    .bank_held     (bank_held),
    .fit_host_valid(fit_host_valid),
    .fit_host_write(fit_host_write),
    .fit_host_clear(fit_host_clear),
    .fit_host_bank (fit_host_bank),
    .fit_host_addr (fit_host_addr),
    .fit_host_ready(fit_host_ready)
);
