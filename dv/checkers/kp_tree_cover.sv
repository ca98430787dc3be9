// Cover points of the forest's bank swaps
module kp_tree_cover #(
    parameter NUM_SLOTS = 32
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [NUM_SLOTS-1:0] slot_trigger,
    input logic [NUM_SLOTS-1:0] busy,
    input logic                 trigger_bank,
    input logic                 swapped,
    input logic                 walk,
    input logic [          2:0] port_state,
    input logic                 weight_taken
);

  // States of the table's register port
  localparam logic [2:0] PORT_WALK = 3'd4;
  localparam logic [2:0] PORT_WEIGHT = 3'd5;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // A trigger whose own edge is the swap's, so it takes the new bank first
  swap_at_trigger :
  cover property (|slot_trigger && trigger_bank != $past(trigger_bank));
  swap_in_flight :
  cover property (swapped && |busy);

  // An access that waits out a CLEAR walk, and a weight read that waits for
  // its channel
  access_waits_for_walk :
  cover property (walk && port_state == PORT_WALK);
  weight_read_waits :
  cover property (port_state == PORT_WEIGHT && !weight_taken ##1 weight_taken);

endmodule

bind kp_tree kp_tree_cover #(
    .NUM_SLOTS(NUM_SLOTS)
) u_kp_tree_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .slot_trigger(slot_trigger),
    .busy        (busy_reg),
    .trigger_bank(trigger_bank),
    .swapped     (swapped),
    .walk        (u_table.walk),
    .port_state  (u_table.port_state_reg),
    .weight_taken(u_table.weight_taken)
);
