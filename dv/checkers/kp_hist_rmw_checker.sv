// Bound checker for the bin counters: one access per memory and cycle, and
// every count adds to the latest value written to its bin
`include "kp_defs.vh"

module kp_hist_rmw_checker #(
    parameter RAM_IDX_W = 6,
    parameter COUNT_W   = 32
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            in_valid,
    input logic                            in_bank,
    input logic                            side_bank,
    input logic                            side_read,
    input logic                            side_clear,
    input logic [  `KP_HIST_BIN_W-1:0]     side_addr,
    input logic                            sum_valid_reg,
    input logic [RAM_IDX_W+`KP_HIST_BIN_W:0] sum_key_reg,
    input logic [            COUNT_W-1:0]  base,
    input logic                            write_valid_reg,
    input logic [RAM_IDX_W+`KP_HIST_BIN_W:0] write_key_reg,
    input logic [  `KP_HIST_COUNT_W-1:0]   write_value_reg
);

  localparam ADDR_W = `KP_HIST_BIN_W;
  localparam KEY_W = 1 + RAM_IDX_W + ADDR_W;

  // Last value written to every bin, as the memories hold it. A clear writes a
  // whole row at once, so we stamp the row with its time instead of the bins.
  // Associative arrays keep the bins never written out of the check.
  logic [`KP_HIST_COUNT_W-1:0] shadow[int unsigned];
  longint unsigned written_at[int unsigned];
  longint unsigned cleared_at[int unsigned];
  longint unsigned now;
  logic pipeline_write;
  longint unsigned sum_written;
  longint unsigned sum_cleared;
  logic expected_known;
  logic [COUNT_W-1:0] expected_base;
  int unsigned sum_word;
  int unsigned sum_row;

  assign pipeline_write = write_valid_reg &&
      !((side_read || side_clear) && side_bank == write_key_reg[KEY_W-1]);

  // Blocking updates, as the arrays are dynamic. The sum stage never reads a
  // bin in the cycle it is written, so the order within the edge is free.
  initial now = 0;

  always @(posedge clk) begin
    now = now + 1;
    if (pipeline_write) begin
      shadow[32'(write_key_reg)] = write_value_reg;
      written_at[32'(write_key_reg)] = now;
    end
    if (side_clear) cleared_at[32'({side_bank, side_addr})] = now;
  end

  always_comb begin
    sum_word = 32'(sum_key_reg);
    sum_row = 32'({sum_key_reg[KEY_W-1], sum_key_reg[ADDR_W-1:0]});
    sum_written = written_at.exists(sum_word) ? written_at[sum_word] : 0;
    sum_cleared = cleared_at.exists(sum_row) ? cleared_at[sum_row] : 0;
    expected_known = (sum_written != 0) || (sum_cleared != 0);
    expected_base = (sum_cleared > sum_written || !shadow.exists(sum_word)) ? '0 :
        shadow[sum_word][COUNT_W-1:0];
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Reads on even cycles, writes on odd ones, side accesses on a bank of their own
  a_read_or_write :
  assert property (!(in_valid && write_valid_reg));
  a_side_one_kind :
  assert property (!(side_read && side_clear));
  a_side_read_alone :
  assert property ((side_read || side_clear) |-> !(in_valid && in_bank == side_bank));
  a_side_write_alone :
  assert property ((side_read || side_clear) |->
                   !(write_valid_reg && write_key_reg[KEY_W-1] == side_bank));

  // Forwarding: the count added to is the last one written to the bin
  a_forwarded_base :
  assert property (sum_valid_reg && expected_known |-> base == expected_base);

endmodule

bind kp_hist_rmw kp_hist_rmw_checker #(
    .RAM_IDX_W(RAM_IDX_W),
    .COUNT_W  (COUNT_W)
) u_hist_rmw_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_valid       (in_valid),
    .in_bank        (in_bank),
    .side_bank      (side_bank),
    .side_read      (side_read),
    .side_clear     (side_clear),
    .side_addr      (side_addr),
    .sum_valid_reg  (sum_valid_reg),
    .sum_key_reg    (sum_key_reg),
    .base           (base),
    .write_valid_reg(write_valid_reg),
    .write_key_reg  (write_key_reg),
    .write_value_reg(write_value_reg)
);
