// Bound checker for the fit weight port between the forest and the channels
`include "kp_defs.vh"

module kp_fit_port_checker #(
    parameter NUM_CH = 16,
    // A weight read of a held bank waits for a cycle without an engine read
    parameter READ_WAIT_MAX = 160
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [        NUM_CH-1:0] valid,
    input logic                      write,
    input logic                      clear,
    input logic                      bank,
    input logic [`KP_FIT_ADDR_W-1:0] addr,
    input logic [        NUM_CH-1:0] ready
);

  logic any;
  logic read;
  logic [$clog2(READ_WAIT_MAX+1)-1:0] wait_count;

  assign any  = |valid;
  assign read = any && !write && !clear;

  always_ff @(posedge clk) begin
    if (!rst_n || !read || (ready & valid) != '0) wait_count <= '0;
    else if (wait_count != READ_WAIT_MAX) wait_count <= wait_count + 1'b1;
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // One channel, or every channel for a broadcast or a walk write
  a_valid_shape :
  assert property ($onehot0(valid) || (&valid));
  a_read_one_channel :
  assert property (read |-> $onehot(valid));
  a_walk_every_channel :
  assert property (clear |-> (&valid) && !write && addr < `KP_FIT_WALK_WORDS);

  // Writes and walk writes are taken at once, reads are held until answered
  a_write_taken :
  assert property (any && (write || clear) |-> (ready & valid) == valid);
  a_read_held :
  assert property (read && (ready & valid) == '0 |=> valid == $past(
      valid
  ) && !write && !clear && $stable(
      {bank, addr}
  ));
  a_read_answered :
  assert property (wait_count < READ_WAIT_MAX);

endmodule

bind kp_top kp_fit_port_checker #(
    .NUM_CH(`KP_NUM_CH)
) u_kp_fit_port_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(fit_host_valid),
    .write(fit_host_write),
    .clear(fit_host_clear),
    .bank (fit_host_bank),
    .addr (fit_host_addr),
    .ready(fit_host_ready)
);
