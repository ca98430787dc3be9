// Conditioning and trigger of one channel, without the integrators
`include "kp_defs.vh"

module kp_trig_bench (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [   `KP_SAMPLE_W-1:0] s_adc_data,
    input  wire                       s_adc_valid,
    input  wire                       s_adc_overrange,
    input  wire [   `KP_CH_CFG_W-1:0] cfg,
    input  wire [   `KP_CH_CFG_W-1:0] cfg_shadow,
    input  wire                       cfg_pending,
    output wire                       cfg_take,
    input  wire                       run,
    input  wire [     `KP_TIME_W-1:0] time_lagged,
    input  wire                       slot_free,
    input  wire [2*`KP_FIT_SET_W-1:0] fit_setting,
    input  wire [     `KP_TRIG_LAG:0] bank_history,
    output wire [        `KP_Y_W-1:0] cond_y,
    output wire [   `KP_SAMPLE_W-1:0] cond_x,
    output wire                       cond_valid,
    output wire                       cond_gap,
    output wire                       cond_ovr,
    output wire                       level_over,
    output wire                       level_quiet,
    output wire [ `KP_BASELINE_W-1:0] baseline,
    output wire                       event_busy,
    output wire                       tail_hold,
    output wire                       live,
    output wire                       trig_valid,
    output wire [     `KP_TIME_W-1:0] trig_time,
    output wire [     `KP_FINE_W-1:0] trig_fine
);

  wire [`KP_SAMPLE_W-1:0] fault_stuck;
  wire                    fault_ovr_run;
  wire                    fault_drift;

  kp_fe u_fe (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_adc_data     (s_adc_data),
      .s_adc_valid    (s_adc_valid),
      .s_adc_overrange(s_adc_overrange),
      .cfg            (cfg),
      .cfg_shadow     (cfg_shadow),
      .cfg_take       (cfg_take),
      .event_busy     (event_busy),
      .tail_hold      (tail_hold),
      .run            (run),
      .cond_y         (cond_y),
      .cond_x         (cond_x),
      .cond_valid     (cond_valid),
      .cond_gap       (cond_gap),
      .cond_ovr       (cond_ovr),
      .level_over     (level_over),
      .level_quiet    (level_quiet),
      .baseline       (baseline),
      .fault_stuck    (fault_stuck),
      .fault_ovr_run  (fault_ovr_run),
      .fault_drift    (fault_drift)
  );

  kp_trig u_trig (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .cfg_pending (cfg_pending),
      .cfg_take    (cfg_take),
      .run         (run),
      .time_lagged (time_lagged),
      .fit_setting (fit_setting),
      .bank_history(bank_history),
      .cond_y      (cond_y),
      .cond_x      (cond_x),
      .cond_valid  (cond_valid),
      .level_over  (level_over),
      .level_quiet (level_quiet),
      .slot_free   (slot_free),
      .event_busy  (event_busy),
      .tail_hold   (tail_hold),
      .live        (live),
      .trig_valid  (trig_valid),
      .trig_time   (trig_time),
      .trig_fine   (trig_fine)
  );

endmodule
