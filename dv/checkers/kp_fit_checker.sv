// Bound checker for kp_fit
module kp_fit_checker #(
    parameter LAG = 3,
    parameter Y_W = 21,
    parameter SET_W = 21,
    parameter ADDR_W = 9,
    parameter WORD_W = 32,
    parameter NUM_FIT_FEAT = 4,
    parameter FEAT_W = 32,
    // A window reads one memory for at most 128 cycles, and a read then
    // takes two more
    parameter int unsigned READ_WAIT_MAX = 130
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             s_start,
    input logic                             s_slot,
    input logic [                SET_W-1:0] s_setting,
    input logic [       2*NUM_FIT_FEAT-1:0] slot_final,
    input logic [2*NUM_FIT_FEAT*FEAT_W-1:0] slot_feat,
    input logic                             host_valid,
    input logic                             host_write,
    input logic                             host_clear,
    input logic                             host_bank,
    input logic [               ADDR_W-1:0] host_addr,
    input logic [               WORD_W-1:0] host_wdata,
    input logic                             host_ready,
    input logic                             read,
    input logic                             read_last,
    input logic [                      1:0] engine_memory,
    input logic                             event_slot,
    input logic                             active,
    input logic                             weight_valid,
    input logic                             sum_valid,
    input logic                             window_done,
    input logic                             residual_busy,
    input logic                             product_valid,
    input logic [                  Y_W-1:0] product_y,
    input logic                             pass_issue,
    input logic                             load_issue
);

  localparam SLOT_W = NUM_FIT_FEAT * (FEAT_W + 1);
  // Cycles from the last window read to the final bits: the last sample was
  // on the stream LAG - 2 cycles before that read
  localparam int unsigned AB_WAIT = 8 - (LAG - 2);
  localparam int unsigned RESIDUAL_WAIT = 24 - (LAG - 2);
  localparam int unsigned START_GAP = 26 - LAG;
  localparam logic [Y_W-1:0] Y_MIN = {1'b1, {(Y_W - 1) {1'b0}}};

  logic window_busy;

  assign window_busy = active || weight_valid || product_valid || sum_valid || window_done;

  // Settings of the start
  logic fit;
  logic signed [12:0] fit_start;
  logic [8:0] fit_len;
  logic signed [13:0] fit_end;

  assign fit = s_setting[20];
  assign fit_start = 13'(signed'(s_setting[11:0]));
  assign fit_len = {1'b0, s_setting[19:12]};
  assign fit_end = 14'(fit_start) + 14'(signed'({1'b0, fit_len})) - 14'sd1;

  // Window reads of the current event, and a window still reading
  logic [8:0] len_seen;
  logic [8:0] reads_seen;
  logic reading;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      len_seen   <= '0;
      reads_seen <= '0;
      reading    <= 1'b0;
    end else if (s_start) begin
      len_seen   <= fit_len;
      reads_seen <= '0;
      reading    <= fit;
    end else if (read) begin
      reads_seen <= reads_seen + 9'd1;
      if (read_last) begin
        reading <= 1'b0;
      end
    end
  end

  // Age of the host request in progress, 0 in its first cycle
  int unsigned host_age;
  logic host_load;

  assign host_load = host_valid && !host_write && !host_clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_age <= 0;
    end else begin
      if (host_valid && !host_ready) begin
        host_age <= host_age + 1;
      end else begin
        host_age <= 0;
      end
    end
  end

  // Final bits and features of the event's slot and of the other slot
  logic [NUM_FIT_FEAT-1:0] event_final;
  logic [SLOT_W-1:0] other_view;

  assign event_final = event_slot ? slot_final[2*NUM_FIT_FEAT-1:NUM_FIT_FEAT]
      : slot_final[NUM_FIT_FEAT-1:0];
  assign other_view = event_slot ?
      {slot_final[NUM_FIT_FEAT-1:0], slot_feat[NUM_FIT_FEAT*FEAT_W-1:0]} :
      {slot_final[2*NUM_FIT_FEAT-1:NUM_FIT_FEAT], slot_feat[2*NUM_FIT_FEAT*FEAT_W-1:NUM_FIT_FEAT*FEAT_W]};

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Host handshake: a request holds until ready, a write or walk write is
  // ready in its first cycle, and a read waits for its word
  a_request_held :
  assert property (host_valid && !host_ready |=> host_valid && $stable(
      {host_write, host_clear, host_bank, host_addr, host_wdata}
  ));
  a_ready_with_request :
  assert property (host_ready |-> host_valid);
  a_store_at_once :
  assert property (host_valid && (host_write || host_clear) |-> host_ready);
  a_read_not_at_once :
  assert property (host_load && host_age < 2 |-> !host_ready);
  a_read_bound :
  assert property (host_load |-> host_age <= READ_WAIT_MAX);
  a_read_issued_once :
  assert property (load_issue |=> !load_issue);
  a_read_not_with_engine :
  assert property (load_issue |-> !(read && engine_memory == {host_bank, host_addr[ADDR_W-1]}));

  // The table unit sends writes and walk writes only to a bank that no slot
  // holds, so they never meet an engine read
  a_store_not_engine_bank :
  assert property (host_valid && (host_write || host_clear) && read |->
      host_bank != engine_memory[1]);

  // One event at a time, with a legal window
  a_start_when_idle :
  assert property (s_start |-> !window_busy && !residual_busy);
  // The next trigger comes after the event's end, which lies past FIT_END + 24,
  // so the next start is at least 25 samples after the window's last one
  a_start_spacing :
  assert property (read_last |=> !s_start [* START_GAP]);
  a_window_legal :
  assert property (s_start && fit |->
      fit_len >= 9'd1 && fit_len <= 9'd128 && fit_start >= -13'sd64 && fit_end <= 14'sd1023);
  a_residual_after_window :
  assert property (pass_issue |-> !read);

  // The stream never reaches -2^20, which keeps |C| below 2^42
  a_y_in_range :
  assert property (product_valid |-> product_y != Y_MIN);

  // FIT_LEN reads without a break
  a_reads_unbroken :
  assert property (read && !read_last |=> read);
  a_read_count :
  assert property (read_last |-> reads_seen + 9'd1 == len_seen);
  a_read_only_in_window :
  assert property (read |-> reading);

  // Final bits: clear while the window reads, then within the bounds from
  // the cycle the last sample was on the stream
  a_final_clear_in_window :
  assert property (reading && !s_start |-> event_final == '0);
  a_ab_final :
  assert property (read_last |-> ##AB_WAIT(&event_final[2:0]));
  a_residual_final :
  assert property (read_last |-> ##RESIDUAL_WAIT event_final[3]);
  a_fit_off :
  assert property (s_start && !fit |=> event_final == '1 &&
      (event_slot ? slot_feat[2*NUM_FIT_FEAT*FEAT_W-1:NUM_FIT_FEAT*FEAT_W]
       : slot_feat[NUM_FIT_FEAT*FEAT_W-1:0]) == '0);
  a_other_slot_untouched :
  assert property (window_busy || residual_busy |=> $stable(other_view));

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    for (genvar feature = 0; feature < NUM_FIT_FEAT; feature++) begin : g_feature
      localparam int unsigned BIT = slot * NUM_FIT_FEAT + feature;

      a_final_holds :
      assert property (slot_final[BIT] && !(s_start && s_slot == 1'(slot)) |=> slot_final[BIT]);
      a_feature_holds :
      assert property (slot_final[BIT] && !(s_start && s_slot == 1'(slot)) |=> $stable(
          slot_feat[BIT*FEAT_W+:FEAT_W]
      ));
    end
  end

  c_read_blocked :
  cover property (host_load && read && engine_memory == {host_bank, host_addr[ADDR_W-1]});
  c_read_beside_window :
  cover property (load_issue && read);
  c_start_at_window :
  cover property (s_start && fit && fit_start == -13'sd64);
  c_full_window :
  cover property (s_start && fit && fit_len == 9'd128);
  c_fit_off :
  cover property (s_start && !fit);

endmodule

bind kp_fit kp_fit_checker #(
    .LAG(LAG)
) u_kp_fit_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_start      (s_start),
    .s_slot       (s_slot),
    .s_setting    (s_setting),
    .slot_final   (slot_final),
    .slot_feat    (slot_feat),
    .host_valid   (host_valid),
    .host_write   (host_write),
    .host_clear   (host_clear),
    .host_bank    (host_bank),
    .host_addr    (host_addr),
    .host_wdata   (host_wdata),
    .host_ready   (host_ready),
    .read         (read),
    .read_last    (read_last),
    .engine_memory(engine_memory),
    .event_slot   (slot_reg),
    .active       (active_reg),
    .weight_valid (weight_valid_reg),
    .sum_valid    (sum_valid_reg),
    .window_done  (window_done_reg),
    .residual_busy(|step_reg),
    .product_valid(product_valid_reg),
    .product_y    (product_y),
    .pass_issue   (pass_issue),
    .load_issue   (load_issue)
);
