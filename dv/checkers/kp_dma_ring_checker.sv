// Bound checker for one ring of the DMA master
`include "kp_defs.vh"

module kp_dma_ring_checker #(
    parameter STAGE_SLOTS = 16,
    parameter PTR_W       = 5
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_ready,
    input logic             freeze,
    input logic             stage_fire,
    input logic [PTR_W-1:0] stage_count,
    input logic [PTR_W-1:0] unissued,
    input logic             take_request,
    input logic             take,
    input logic             reg_commit,
    input logic [      3:0] take_items,
    input logic [      3:0] staged_items,
    input logic [     31:0] next_segment_reg,
    input logic [      3:0] take_len,
    input logic [      3:0] to_boundary,
    input logic             enable_reg,
    input logic             stopped_reg,
    input logic [     16:0] segments_reg,
    input logic [     15:0] last_segment_reg,
    input logic [     31:0] base_reg,
    input logic [     18:0] head_reg,
    input logic [     18:0] tail_reg,
    input logic [     18:0] write_reg,
    input logic [     18:0] issue_reg,
    input logic [     39:0] issue_addr_reg,
    input logic [     19:0] free_reg,
    input logic [      1:0] recompute_reg,
    input logic [      3:0] inflight_reg,
    input logic             b_hit,
    input logic             entry_valid,
    input logic             zero_now,
    input logic             disable_now,
    input logic             irq_error
);

  logic [19:0] ring_slots;
  logic [19:0] used;
  logic [19:0] free_expected;
  logic [39:0] issue_addr_expected;
  logic        settled;

  assign ring_slots = {segments_reg, 3'd0};
  assign used = (write_reg >= tail_reg) ? 20'(write_reg - tail_reg) :
      20'(write_reg) + ring_slots - 20'(tail_reg);
  assign free_expected = (segments_reg == '0) ? '0 : ring_slots - 20'd1 - used;
  assign issue_addr_expected = {base_reg + 32'(issue_reg[18:3]), issue_reg[2:0], 5'd0};
  assign settled = recompute_reg == 2'b00;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Staging
  a_stage_bound :
  assert property (stage_count <= PTR_W'(STAGE_SLOTS));
  a_not_ready_when_full :
  assert property (stage_count == PTR_W'(STAGE_SLOTS) |-> !s_ready);
  a_not_ready_when_frozen :
  assert property (freeze |-> !s_ready && !stage_fire);
  a_unissued_staged :
  assert property (unissued <= stage_count);

  // Bursts
  a_take_when_enabled :
  assert property (take_request |-> enable_reg && !freeze);
  a_take_within_segment :
  assert property (take_request |-> take_len != 4'd0 && take_len <= to_boundary);
  a_issue_address :
  assert property (settled && !freeze |-> issue_addr_reg == issue_addr_expected);

  // What the ring takes one cycle ahead: the item count and the next segment
  // hold at every take, because takes are apart and a write commits held
  a_takes_apart :
  assert property (take |=> !take);
  a_commit_held :
  assert property (reg_commit |-> freeze);
  a_take_items :
  assert property (take |-> take_items == staged_items);
  a_next_segment :
  assert property (take |-> next_segment_reg == issue_addr_reg[39:8] + 32'd1);

  // Offsets stay inside the ring, and free space follows write and tail
  a_offsets_inside :
  assert property (segments_reg != '0 |->
      head_reg <= {last_segment_reg, 3'b111} && tail_reg <= {last_segment_reg, 3'b111} &&
      write_reg <= {last_segment_reg, 3'b111} && issue_reg <= {last_segment_reg, 3'b111});
  a_free_space :
  assert property (enable_reg && settled |-> free_reg == free_expected);

  // Responses and stop
  a_inflight_bound :
  assert property (inflight_reg <= 4'(`KP_MAX_OUTSTANDING));
  a_hit_has_burst :
  assert property (b_hit |-> entry_valid);
  a_stopped_disabled :
  assert property (stopped_reg |-> !enable_reg);
  a_error_stops :
  assert property (irq_error |-> stopped_reg);
  a_head_moves_on_response :
  assert property (!b_hit && !zero_now |=> $stable(head_reg));

  // A disable drops every staged slot and writes on from the issue offset
  a_disable_restarts :
  assert property (disable_now |=> write_reg == issue_reg && unissued == '0);

endmodule

bind kp_dma_ring kp_dma_ring_checker #(
    .STAGE_SLOTS(STAGE_SLOTS),
    .PTR_W      (PTR_W)
) u_dma_ring_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_ready         (s_ready),
    .freeze          (freeze),
    .stage_fire      (stage_fire),
    .stage_count     (stage_count),
    .unissued        (unissued),
    .take_request    (take_request),
    .take            (take),
    .reg_commit      (reg_commit),
    .take_items      (take_items),
    .staged_items    (staged_items),
    .next_segment_reg(next_segment_reg),
    .take_len        (take_len),
    .to_boundary     (to_boundary),
    .enable_reg      (enable_reg),
    .stopped_reg     (stopped_reg),
    .segments_reg    (segments_reg),
    .last_segment_reg(last_segment_reg),
    .base_reg        (base_reg),
    .head_reg        (head_reg),
    .tail_reg        (tail_reg),
    .write_reg       (write_reg),
    .issue_reg       (issue_reg),
    .issue_addr_reg  (issue_addr_reg),
    .free_reg        (free_reg),
    .recompute_reg   (recompute_reg),
    .inflight_reg    (inflight_reg),
    .b_hit           (b_hit),
    .entry_valid     (entry_valid),
    .zero_now        (zero_now),
    .disable_now     (disable_now),
    .irq_error       (irq_error)
);
