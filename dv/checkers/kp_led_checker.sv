// Bound checker for kp_led: fire spacing, windows, update timing and tracking
module kp_led_checker #(
    parameter NUM_CH = 16,
    parameter GAIN_W = 16
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      fire,
    input logic                      led_fire,
    input logic [        NUM_CH-1:0] led_window,
    input logic [        NUM_CH-1:0] led_dead,
    input logic                      start,
    input logic [        NUM_CH-1:0] serve,
    input logic                      engine_busy,
    input logic                      engine_done,
    input logic                      cancel,
    input logic                      track,
    input logic [        NUM_CH-1:0] pending,
    input logic                      gain_write,
    input logic [ NUM_CH*GAIN_W-1:0] gain,
    input logic [        NUM_CH-1:0] miss_alarm,
    input logic [        NUM_CH-1:0] range_alarm,
    input logic                      irq_led,
    input logic                      tap_first,
    input logic [$clog2(NUM_CH)-1:0] tap_channel
);

  localparam MIN_GAP = 8192;
  localparam SERVICE = 4096;
  localparam UPDATE_LAG = 96;
  localparam WINDOW_LAG = 7;

  // Edges since the last fire, far after reset
  logic [13:0] gap;
  logic [ 6:0] update_age;
  logic        update_active;
  logic        track_lost;
  logic [ 3:0] history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap <= 14'(MIN_GAP);
      history <= 4'd0;
    end else begin
      if (fire) gap <= 14'd1;
      else if (gap < 14'(MIN_GAP)) gap <= gap + 14'd1;
      if (history != 4'd15) history <= history + 4'd1;
    end
  end

  // Age of the update in flight and whether TRACK fell during it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_active <= 1'b0;
      update_age <= 7'd0;
      track_lost <= 1'b0;
    end else if (start) begin
      update_active <= 1'b1;
      update_age <= 7'd1;
      track_lost <= 1'b0;
    end else if (update_active) begin
      update_age <= update_age + 7'd1;
      if (cancel || engine_done) update_active <= 1'b0;
      if (!track || cancel) track_lost <= 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Fires
  a_fire_gap :
  assert property (fire |-> gap >= 14'(MIN_GAP));
  a_fire_pulse :
  assert property (fire |=> led_fire);
  a_no_window_at_fire :
  assert property (fire |-> led_window == '0 && led_dead == '0);
  a_window_after_dead :
  assert property (history == 4'd15 |-> led_window == $past(led_dead, WINDOW_LAG));

  // Queue and engine
  a_start_idle :
  assert property (start |-> !engine_busy);
  a_start_after_service :
  assert property (start |-> gap >= 14'(SERVICE));
  a_start_lowest :
  assert property (start |-> $onehot(
      serve
  ) && (serve & pending) == serve && ((serve - 1'b1) & pending) == '0);
  a_done_exact :
  assert property (engine_done == (update_active && update_age == 7'(UPDATE_LAG) && !cancel));
  a_busy_with_update :
  assert property (engine_busy == update_active);

  // Tracking hands the gains back to the host when TRACK clears
  a_done_under_track :
  assert property (engine_done |-> track && !track_lost);
  a_gain_source :
  assert property (history != 4'd0 && !$stable(gain) |-> $past(engine_done || gain_write));
  a_no_pending_untracked :
  assert property (!track |-> pending == '0);

  // A counted LED event must see the write of the one before it, which only
  // a fire between two close LED events of one channel could break
  a_tap_read_after_write :
  assert property (history == 4'd15 && tap_first |-> !($past(
      tap_first
  ) && $past(
      tap_channel
  ) == tap_channel) && !($past(
      tap_first, 2
  ) && $past(
      tap_channel, 2
  ) == tap_channel));

  // Interrupt level
  a_irq_level :
  assert property (irq_led == (|miss_alarm || |range_alarm));

endmodule

bind kp_led kp_led_checker #(
    .NUM_CH(NUM_CH),
    .GAIN_W(GAIN_W)
) u_kp_led_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .fire       (fire),
    .led_fire   (led_fire),
    .led_window (led_window),
    .led_dead   (led_dead),
    .start      (start),
    .serve      (serve),
    .engine_busy(engine_busy),
    .engine_done(engine_done),
    .cancel     (track_fall),
    .track      (track_reg),
    .pending    (pending),
    .gain_write (gain_write),
    .gain       (gain),
    .miss_alarm (miss_alarm),
    .range_alarm(range_reg),
    .irq_led    (irq_led),
    .tap_first  (u_track.first),
    .tap_channel(u_track.channel_2_reg)
);

bind kp_led kp_reg_port_checker u_kp_reg_port_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(s_reg_valid),
    .ready(s_reg_ready),
    .error(s_reg_error)
);
