// Bound checker for waveform capture: engine assignment, the trace stream,
// the captured bits and the engines' output queues
`include "kp_defs.vh"

module kp_wave_checker (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      s_reg_valid,
    input logic                      s_reg_ready,
    input logic                      s_reg_error,
    input logic                      m_trc_valid,
    input logic                      m_trc_ready,
    input logic [`KP_AXI_DATA_W-1:0] m_trc_data,
    input logic                      m_trc_last,
    input logic [ `KP_NUM_SLOTS-1:0] slot_trigger,
    input logic [ `KP_NUM_SLOTS-1:0] slot_release,
    input logic [ `KP_NUM_SLOTS-1:0] capture_valid,
    input logic [ `KP_NUM_SLOTS-1:0] captured,
    input logic [ `KP_NUM_SLOTS-1:0] trigger_reg,
    input logic [    `KP_NUM_CH-1:0] candidate_reg,
    input logic [    `KP_NUM_CH-1:0] granted_mask,
    input logic [               1:0] engine_busy,
    input logic [               1:0] engine_start,
    input logic [               4:0] skipped_inc,
    input logic                      locked_reg,
    input logic                      owner_reg,
    input logic [               1:0] engine_push,
    input logic [               1:0] engine_queue_ready,
    input logic [               1:0] engine_write,
    input logic [               1:0] engine_read
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Register port
  a_ready_with_valid :
  assert property (s_reg_ready |-> s_reg_valid);
  a_error_with_ready :
  assert property (s_reg_error |-> s_reg_ready);

  // Trace stream: a beat waits unchanged until it is taken
  a_trc_held :
  assert property (m_trc_valid && !m_trc_ready |=> m_trc_valid);
  a_trc_stable :
  assert property (m_trc_valid && !m_trc_ready |=>
      m_trc_data == $past(m_trc_data) && m_trc_last == $past(m_trc_last));
  a_owner_kept :
  assert property (locked_reg && !(m_trc_valid && m_trc_ready && m_trc_last) |=>
      locked_reg && owner_reg == $past(owner_reg));

  // Engines start only when free, and only on a candidate
  a_start_free :
  assert property ((engine_start & engine_busy) == 2'b00);
  a_start_candidate :
  assert property (|engine_start |-> |candidate_reg);
  a_grant_candidate :
  assert property ((granted_mask & ~candidate_reg) == '0);
  a_grant_count :
  assert property ($countones(granted_mask) == $countones(engine_start));
  a_skip_only_busy :
  assert property (skipped_inc != 5'd0 |-> (engine_busy | engine_start) == 2'b11);

  // Captured bits: decided the cycle after the trigger, held until release
  a_captured_valid :
  assert property ((captured & ~capture_valid) == '0);
  a_decided_after_trigger :
  assert property (1'b1 |=> ((capture_valid & ~$past(capture_valid)) & ~$past(trigger_reg)) == '0);
  a_valid_held :
  assert property (1'b1 |=> (($past(capture_valid) & ~$past(slot_release)) & ~capture_valid) == '0);
  a_trigger_free_slot :
  assert property ((slot_trigger & capture_valid & ~slot_release) == '0);

  // Engine buffers and queues
  a_queue_room :
  assert property ((engine_push & ~engine_queue_ready) == 2'b00);
  a_buffer_one_use :
  assert property ((engine_write & engine_read) == 2'b00);

endmodule

bind kp_wave kp_wave_checker u_wave_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_reg_valid       (s_reg_valid),
    .s_reg_ready       (s_reg_ready),
    .s_reg_error       (s_reg_error),
    .m_trc_valid       (m_trc_valid),
    .m_trc_ready       (m_trc_ready),
    .m_trc_data        (m_trc_data),
    .m_trc_last        (m_trc_last),
    .slot_trigger      (slot_trigger),
    .slot_release      (slot_release),
    .capture_valid     (capture_valid),
    .captured          (captured),
    .trigger_reg       (trigger_reg),
    .candidate_reg     (candidate_reg),
    .granted_mask      (granted_mask),
    .engine_busy       (engine_busy),
    .engine_start      (engine_start),
    .skipped_inc       (skipped_inc),
    .locked_reg        (locked_reg),
    .owner_reg         (owner_reg),
    .engine_push       ({g_engine[1].u_engine.beat_push, g_engine[0].u_engine.beat_push}),
    .engine_queue_ready({
      g_engine[1].u_engine.out_ready_unused, g_engine[0].u_engine.out_ready_unused
    }),
    .engine_write      ({g_engine[1].u_engine.pack_write, g_engine[0].u_engine.pack_write}),
    .engine_read       ({
      g_engine[1].u_engine.issue && (g_engine[1].u_engine.issue_reg >= 9'd4),
      g_engine[0].u_engine.issue && (g_engine[0].u_engine.issue_reg >= 9'd4)
    })
);
