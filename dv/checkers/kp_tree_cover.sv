// Cover points of the forest's bank swaps
module kp_tree_cover #(
    parameter NUM_SLOTS = 32
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [NUM_SLOTS-1:0] slot_trigger,
    input logic [NUM_SLOTS-1:0] busy,
    input logic                 trigger_bank,
    input logic                 swapped
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // A trigger whose own edge is the swap's, so it takes the new bank first
  swap_at_trigger :
  cover property (|slot_trigger && trigger_bank != $past(trigger_bank));
  swap_in_flight :
  cover property (swapped && |busy);

endmodule

bind kp_tree kp_tree_cover #(
    .NUM_SLOTS(NUM_SLOTS)
) u_kp_tree_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .slot_trigger(slot_trigger),
    .busy        (busy_reg),
    .trigger_bank(trigger_bank),
    .swapped     (swapped)
);
