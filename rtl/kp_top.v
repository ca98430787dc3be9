// kieserite-PSD top level
//
// Sixteen channel front ends feed two event slots each. The forest classifies
// the slots, the reorder buffer restores gate-close order and retires records
// to the DMA master. The forest's table unit also holds the fit settings and
// serves every channel's fit weight memories. Units left out of the build
// answer their register space with an error and their late record fields read
// as ready with no flag. The LED unit fires the pulser, marks the triggers
// of each fire's window as LED events and feeds the channels their gains.
`include "kp_defs.vh"

module kp_top #(
    parameter ENABLE_WAVE    = 1,
    parameter ENABLE_PSD_MAP = 1,
    parameter ENABLE_COINC   = 1,
    parameter ENABLE_FIT     = 1
) (
    input wire clk,
    input wire rst_n,

    // Converter lanes
    input wire [`KP_NUM_CH*`KP_SAMPLE_W-1:0] s_adc_data,
    input wire [             `KP_NUM_CH-1:0] s_adc_valid,
    input wire [             `KP_NUM_CH-1:0] s_adc_overrange,

    // APB4 slave
    input  wire [`KP_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire                      s_apb_psel,
    input  wire                      s_apb_penable,
    input  wire                      s_apb_pwrite,
    input  wire [              31:0] s_apb_pwdata,
    input  wire [               3:0] s_apb_pstrb,
    input  wire [               2:0] s_apb_pprot,
    output wire                      s_apb_pready,
    output wire [              31:0] s_apb_prdata,
    output wire                      s_apb_pslverr,

    // AXI4 write master
    output wire [  `KP_AXI_ID_W-1:0] m_axi_awid,
    output wire [`KP_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [               7:0] m_axi_awlen,
    output wire [               2:0] m_axi_awsize,
    output wire [               1:0] m_axi_awburst,
    output wire                      m_axi_awlock,
    output wire [               3:0] m_axi_awcache,
    output wire [               2:0] m_axi_awprot,
    output wire [               3:0] m_axi_awqos,
    output wire                      m_axi_awvalid,
    input  wire                      m_axi_awready,
    output wire [`KP_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`KP_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                      m_axi_wlast,
    output wire                      m_axi_wvalid,
    input  wire                      m_axi_wready,
    input  wire [  `KP_AXI_ID_W-1:0] m_axi_bid,
    input  wire [               1:0] m_axi_bresp,
    input  wire                      m_axi_bvalid,
    output wire                      m_axi_bready,

    // Time, interrupt and LED pulser
    input  wire pps,
    output wire irq,
    output wire led_fire
);

  localparam NUM_CH = `KP_NUM_CH;
  localparam NUM_SLOTS = `KP_NUM_SLOTS;
  localparam SHIFT_W = `KP_LATE_SHIFT_W;
  localparam MULT_W = `KP_LATE_MULT_W;
  localparam TRIGGER_LAG = `KP_TRIG_LAG + 1;
  localparam FIT_SET_W = `KP_FIT_SET_W;
  localparam FIT_WORD_W = `KP_FIT_WORD_W;
  localparam GAIN_W = `KP_GAIN_W;

  // Time base and configuration
  wire [               `KP_TIME_W-1:0] time_now;
  wire [               `KP_TIME_W-1:0] time_lagged;
  wire                                 pps_pulse;
  wire                                 run;
  wire [      NUM_CH*`KP_CH_CFG_W-1:0] ch_cfg_shadow;
  wire [                   NUM_CH-1:0] ch_cfg_pending;
  wire [                   NUM_CH-1:0] ch_cfg_take;
  wire [   NUM_CH*`KP_CH_STATUS_W-1:0] ch_status;
  wire [   NUM_CH*`KP_CH_STATUS_W-1:0] ch_status_clear;
  wire [    NUM_CH*`KP_BASELINE_W-1:0] ch_baseline;
  wire [                   NUM_CH-1:0] ch_live;
  wire [                   NUM_CH-1:0] ch_trigger;
  wire [                   NUM_CH-1:0] ch_paddle;
  wire [                   NUM_CH-1:0] ch_inside;

  // Slot buses
  wire [                NUM_SLOTS-1:0] slot_busy;
  wire [                NUM_SLOTS-1:0] slot_trigger;
  wire [                NUM_SLOTS-1:0] slot_gate_end;
  wire [                NUM_SLOTS-1:0] slot_close;
  wire [                NUM_SLOTS-1:0] slot_release;
  wire [                NUM_SLOTS-1:0] slot_cancel;
  wire [   NUM_SLOTS*`KP_NUM_FEAT-1:0] slot_final;
  wire [NUM_SLOTS*`KP_SLOT_FEAT_W-1:0] slot_feat;
  wire [     NUM_SLOTS*`KP_META_W-1:0] slot_meta;
  wire [                NUM_SLOTS-1:0] slot_led;

  // Forest results
  wire [                NUM_SLOTS-1:0] tree_done;
  wire [    NUM_SLOTS*`KP_CLASS_W-1:0] tree_class;
  wire [              NUM_SLOTS*2-1:0] tree_reason;
  wire [                NUM_SLOTS-1:0] tree_bank;
  wire                                 table_fault;

  // Fit settings, bank history and the weight memory port
  wire [       NUM_CH*2*FIT_SET_W-1:0] fit_setting;
  wire [              TRIGGER_LAG-1:0] bank_history;
  wire [                   NUM_CH-1:0] fit_host_valid;
  wire                                 fit_host_write;
  wire                                 fit_host_clear;
  wire                                 fit_host_bank;
  wire [           `KP_FIT_ADDR_W-1:0] fit_host_addr;
  wire [               FIT_WORD_W-1:0] fit_host_wdata;
  wire [                   NUM_CH-1:0] fit_host_ready;
  wire [        NUM_CH*FIT_WORD_W-1:0] fit_host_rdata;

  // Shift verdict and late fields, in parts per unit
  wire [                NUM_SLOTS-1:0] shift_valid;
  wire [                NUM_SLOTS-1:0] shift_reject;
  wire [                NUM_SLOTS-1:0] pu_valid;
  wire [                NUM_SLOTS-1:0] pu_post;
  wire [        NUM_SLOTS*SHIFT_W-1:0] pu_shift;
  wire [                NUM_SLOTS-1:0] coinc_valid;
  wire [                NUM_SLOTS-1:0] coinc_veto;
  wire [         NUM_SLOTS*MULT_W-1:0] coinc_mult;
  wire [                NUM_SLOTS-1:0] late_valid;
  wire [     NUM_SLOTS*`KP_LATE_W-1:0] slot_late;

  // Retire stream
  wire                                 rec_valid;
  wire                                 rec_ready;
  wire [                `KP_REC_W-1:0] rec_data;
  wire [                   NUM_CH-1:0] rob_drop;
  wire [                          7:0] class_latency_max;
  wire                                 class_latency_clear;
  wire [                          6:0] rob_occupancy;

  // Admission tap
  wire                                 adm_valid;
  wire [             `KP_CH_IDX_W-1:0] adm_channel;
  wire                                 adm_led;
  wire [          `KP_LED_REASONS-1:0] adm_reasons;
  wire                                 adm_recovered;
  wire [               `KP_FEAT_W-1:0] adm_total;

  // LED windows and gains
  wire [                   NUM_CH-1:0] led_window;
  wire [                   NUM_CH-1:0] led_dead;
  wire [            NUM_CH*GAIN_W-1:0] gain;
  wire                                 scale;
  wire                                 irq_led;
  wire                                 slot_held;
  wire [                   NUM_CH-1:0] rate_live;

  // Trace stream
  wire                                 trc_valid;
  wire                                 trc_ready;
  wire [           `KP_AXI_DATA_W-1:0] trc_data;
  wire                                 trc_last;

  // Unit register ports
  wire                                 tree_reg_valid;
  wire                                 tree_reg_write;
  wire [           `KP_REG_ADDR_W-1:0] tree_reg_addr;
  wire [                         31:0] tree_reg_wdata;
  wire                                 tree_reg_ready;
  wire [                         31:0] tree_reg_rdata;
  wire                                 tree_reg_error;
  wire                                 dma_reg_valid;
  wire                                 dma_reg_write;
  wire [           `KP_REG_ADDR_W-1:0] dma_reg_addr;
  wire [                         31:0] dma_reg_wdata;
  wire                                 dma_reg_ready;
  wire [                         31:0] dma_reg_rdata;
  wire                                 dma_reg_error;
  wire [                          4:0] dma_irq;
  wire [                          7:0] rec_drop_items;
  wire                                 rate_irq_alarm;
  wire                                 wave_reg_valid;
  wire                                 wave_reg_write;
  wire [           `KP_REG_ADDR_W-1:0] wave_reg_addr;
  wire [                         31:0] wave_reg_wdata;
  wire                                 wave_reg_ready;
  wire [                         31:0] wave_reg_rdata;
  wire                                 wave_reg_error;
  wire                                 rate_reg_valid;
  wire                                 rate_reg_write;
  wire [           `KP_REG_ADDR_W-1:0] rate_reg_addr;
  wire [                         31:0] rate_reg_wdata;
  wire                                 rate_reg_ready;
  wire [                         31:0] rate_reg_rdata;
  wire                                 rate_reg_error;
  wire                                 coinc_reg_valid;
  wire                                 coinc_reg_write;
  wire [           `KP_REG_ADDR_W-1:0] coinc_reg_addr;
  wire [                         31:0] coinc_reg_wdata;
  wire                                 coinc_reg_ready;
  wire [                         31:0] coinc_reg_rdata;
  wire                                 coinc_reg_error;
  wire                                 hist_reg_valid;
  wire                                 hist_reg_write;
  wire [           `KP_REG_ADDR_W-1:0] hist_reg_addr;
  wire [                         31:0] hist_reg_wdata;
  wire                                 hist_reg_ready;
  wire [                         31:0] hist_reg_rdata;
  wire                                 hist_reg_error;
  wire                                 hist_cleared;
  wire                                 led_reg_valid;
  wire                                 led_reg_write;
  wire [           `KP_REG_ADDR_W-1:0] led_reg_addr;
  wire [                         31:0] led_reg_wdata;
  wire                                 led_reg_ready;
  wire [                         31:0] led_reg_rdata;
  wire                                 led_reg_error;

  // Interrupt sources
  wire [                `KP_IRQ_W-1:0] irq_set;

  kp_csr #(
      .ENABLE_WAVE   (ENABLE_WAVE),
      .ENABLE_PSD_MAP(ENABLE_PSD_MAP),
      .ENABLE_COINC  (ENABLE_COINC),
      .ENABLE_FIT    (ENABLE_FIT),
      .TIME_LAG      (`KP_TIME_LAG)
  ) u_csr (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_apb_paddr        (s_apb_paddr),
      .s_apb_psel         (s_apb_psel),
      .s_apb_penable      (s_apb_penable),
      .s_apb_pwrite       (s_apb_pwrite),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_pstrb        (s_apb_pstrb),
      .s_apb_pprot        (s_apb_pprot),
      .s_apb_pready       (s_apb_pready),
      .s_apb_prdata       (s_apb_prdata),
      .s_apb_pslverr      (s_apb_pslverr),
      .pps                (pps),
      .irq                (irq),
      .irq_set            (irq_set),
      .time_now           (time_now),
      .time_lagged        (time_lagged),
      .pps_pulse          (pps_pulse),
      .run                (run),
      .ch_cfg_shadow      (ch_cfg_shadow),
      .ch_cfg_pending     (ch_cfg_pending),
      .ch_cfg_take        (ch_cfg_take),
      .ch_status          (ch_status),
      .ch_status_clear    (ch_status_clear),
      .ch_baseline        (ch_baseline),
      .ch_trigger         (ch_trigger),
      .rob_drop           (rob_drop),
      .rob_occupancy      (rob_occupancy),
      .class_latency_max  (class_latency_max),
      .class_latency_clear(class_latency_clear),
      .m_tree_reg_valid   (tree_reg_valid),
      .m_tree_reg_write   (tree_reg_write),
      .m_tree_reg_addr    (tree_reg_addr),
      .m_tree_reg_wdata   (tree_reg_wdata),
      .m_tree_reg_ready   (tree_reg_ready),
      .m_tree_reg_rdata   (tree_reg_rdata),
      .m_tree_reg_error   (tree_reg_error),
      .m_dma_reg_valid    (dma_reg_valid),
      .m_dma_reg_write    (dma_reg_write),
      .m_dma_reg_addr     (dma_reg_addr),
      .m_dma_reg_wdata    (dma_reg_wdata),
      .m_dma_reg_ready    (dma_reg_ready),
      .m_dma_reg_rdata    (dma_reg_rdata),
      .m_dma_reg_error    (dma_reg_error),
      .m_wave_reg_valid   (wave_reg_valid),
      .m_wave_reg_write   (wave_reg_write),
      .m_wave_reg_addr    (wave_reg_addr),
      .m_wave_reg_wdata   (wave_reg_wdata),
      .m_wave_reg_ready   (wave_reg_ready),
      .m_wave_reg_rdata   (wave_reg_rdata),
      .m_wave_reg_error   (wave_reg_error),
      .m_rate_reg_valid   (rate_reg_valid),
      .m_rate_reg_write   (rate_reg_write),
      .m_rate_reg_addr    (rate_reg_addr),
      .m_rate_reg_wdata   (rate_reg_wdata),
      .m_rate_reg_ready   (rate_reg_ready),
      .m_rate_reg_rdata   (rate_reg_rdata),
      .m_rate_reg_error   (rate_reg_error),
      .m_coinc_reg_valid  (coinc_reg_valid),
      .m_coinc_reg_write  (coinc_reg_write),
      .m_coinc_reg_addr   (coinc_reg_addr),
      .m_coinc_reg_wdata  (coinc_reg_wdata),
      .m_coinc_reg_ready  (coinc_reg_ready),
      .m_coinc_reg_rdata  (coinc_reg_rdata),
      .m_coinc_reg_error  (coinc_reg_error),
      .m_led_reg_valid    (led_reg_valid),
      .m_led_reg_write    (led_reg_write),
      .m_led_reg_addr     (led_reg_addr),
      .m_led_reg_wdata    (led_reg_wdata),
      .m_led_reg_ready    (led_reg_ready),
      .m_led_reg_rdata    (led_reg_rdata),
      .m_led_reg_error    (led_reg_error),
      .m_hist_reg_valid   (hist_reg_valid),
      .m_hist_reg_write   (hist_reg_write),
      .m_hist_reg_addr    (hist_reg_addr),
      .m_hist_reg_wdata   (hist_reg_wdata),
      .m_hist_reg_ready   (hist_reg_ready),
      .m_hist_reg_rdata   (hist_reg_rdata),
      .m_hist_reg_error   (hist_reg_error)
  );

  // Channels
  genvar ch;
  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_channel
      kp_channel #(
          .ENABLE_FIT(ENABLE_FIT)
      ) u_channel (
          .clk            (clk),
          .rst_n          (rst_n),
          .s_adc_data     (s_adc_data[ch*`KP_SAMPLE_W+:`KP_SAMPLE_W]),
          .s_adc_valid    (s_adc_valid[ch]),
          .s_adc_overrange(s_adc_overrange[ch]),
          .cfg_shadow     (ch_cfg_shadow[ch*`KP_CH_CFG_W+:`KP_CH_CFG_W]),
          .cfg_pending    (ch_cfg_pending[ch]),
          .cfg_take       (ch_cfg_take[ch]),
          .run            (run),
          .time_lagged    (time_lagged),
          .status         (ch_status[ch*`KP_CH_STATUS_W+:`KP_CH_STATUS_W]),
          .status_clear   (ch_status_clear[ch*`KP_CH_STATUS_W+:`KP_CH_STATUS_W]),
          .baseline       (ch_baseline[ch*`KP_BASELINE_W+:`KP_BASELINE_W]),
          .live           (ch_live[ch]),
          .in_event       (ch_inside[ch]),
          .paddle         (ch_paddle[ch]),
          .led_window     (led_window[ch]),
          .gain           (gain[ch*GAIN_W+:GAIN_W]),
          .scale          (scale),
          .slot_busy      (slot_busy[ch*2+:2]),
          .slot_trigger   (slot_trigger[ch*2+:2]),
          .slot_gate_end  (slot_gate_end[ch*2+:2]),
          .slot_close     (slot_close[ch*2+:2]),
          .slot_final     (slot_final[ch*2*`KP_NUM_FEAT+:2*`KP_NUM_FEAT]),
          .slot_feat      (slot_feat[ch*2*`KP_SLOT_FEAT_W+:2*`KP_SLOT_FEAT_W]),
          .slot_meta      (slot_meta[ch*2*`KP_META_W+:2*`KP_META_W]),
          .slot_release   (slot_release[ch*2+:2]),
          .shift_valid    (shift_valid[ch*2+:2]),
          .shift_reject   (shift_reject[ch*2+:2]),
          .pu_valid       (pu_valid[ch*2+:2]),
          .pu_post        (pu_post[ch*2+:2]),
          .pu_shift       (pu_shift[ch*2*SHIFT_W+:2*SHIFT_W]),
          .fit_setting    (fit_setting[ch*2*FIT_SET_W+:2*FIT_SET_W]),
          .bank_history   (bank_history),
          .host_valid     (fit_host_valid[ch]),
          .host_write     (fit_host_write),
          .host_clear     (fit_host_clear),
          .host_bank      (fit_host_bank),
          .host_addr      (fit_host_addr),
          .host_wdata     (fit_host_wdata),
          .host_ready     (fit_host_ready[ch]),
          .host_rdata     (fit_host_rdata[ch*FIT_WORD_W+:FIT_WORD_W])
      );
      assign ch_trigger[ch] = |slot_trigger[ch*2+:2];
      assign slot_led[ch*2+:2] = slot_trigger[ch*2+:2] & {2{led_window[ch]}};
    end
  endgenerate

  // Lane faults: any stuck bit or over-range run
  wire [NUM_CH-1:0] lane_fault;
  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_lane_fault
      assign lane_fault[ch] =
          (|ch_status[ch*`KP_CH_STATUS_W+`KP_STATUS_STUCK_LSB+:`KP_SAMPLE_W]) |
          ch_status[ch*`KP_CH_STATUS_W+`KP_STATUS_OVR_FAULT];
    end
  endgenerate

  // Close-time rejects and LED events cancel their forest work
  genvar sl;
  generate
    for (sl = 0; sl < NUM_SLOTS; sl = sl + 1) begin : g_cancel
      assign slot_cancel[sl] = slot_close[sl] &
          ((|slot_meta[sl*`KP_META_W+`KP_META_REASON_LSB+:`KP_REASON_W]) |
           slot_meta[sl*`KP_META_W+`KP_META_LED]);
    end
  endgenerate

  kp_tree #(
      .ENABLE_FIT (ENABLE_FIT),
      .TRIGGER_LAG(TRIGGER_LAG)
  ) u_tree (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_trigger  (slot_trigger),
      .slot_close    (slot_close),
      .slot_cancel   (slot_cancel),
      .slot_release  (slot_release),
      .slot_final    (slot_final),
      .slot_feat     (slot_feat),
      .tree_done     (tree_done),
      .tree_class    (tree_class),
      .tree_reason   (tree_reason),
      .tree_bank     (tree_bank),
      .table_fault   (table_fault),
      .fit_setting   (fit_setting),
      .bank_history  (bank_history),
      .fit_host_valid(fit_host_valid),
      .fit_host_write(fit_host_write),
      .fit_host_clear(fit_host_clear),
      .fit_host_bank (fit_host_bank),
      .fit_host_addr (fit_host_addr),
      .fit_host_wdata(fit_host_wdata),
      .fit_host_ready(fit_host_ready),
      .fit_host_rdata(fit_host_rdata),
      .s_reg_valid   (tree_reg_valid),
      .s_reg_write   (tree_reg_write),
      .s_reg_addr    (tree_reg_addr),
      .s_reg_wdata   (tree_reg_wdata),
      .s_reg_ready   (tree_reg_ready),
      .s_reg_rdata   (tree_reg_rdata),
      .s_reg_error   (tree_reg_error)
  );

  // Waveform capture
  wire [NUM_SLOTS-1:0] capture_valid;
  wire [NUM_SLOTS-1:0] capture_captured;

  generate
    if (ENABLE_WAVE) begin : g_wave
      wire [              NUM_CH-1:0] cfg_capture;
      wire [NUM_SLOTS*`KP_TIME_W-1:0] slot_time;

      for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_capture
        assign cfg_capture[ch] = ch_cfg_shadow[ch*`KP_CH_CFG_W+`KP_CFG_CAPTURE];
      end
      for (sl = 0; sl < NUM_SLOTS; sl = sl + 1) begin : g_slot_time
        assign slot_time[sl*`KP_TIME_W+:`KP_TIME_W] =
            slot_meta[sl*`KP_META_W+`KP_META_TIME_LSB+:`KP_TIME_W];
      end

      kp_wave u_wave (
          .clk            (clk),
          .rst_n          (rst_n),
          .s_adc_data     (s_adc_data),
          .s_adc_valid    (s_adc_valid),
          .s_adc_overrange(s_adc_overrange),
          .cfg_take       (ch_cfg_take),
          .cfg_capture    (cfg_capture),
          .slot_trigger   (slot_trigger),
          .slot_time      (slot_time),
          .slot_release   (slot_release),
          .capture_valid  (capture_valid),
          .captured       (capture_captured),
          .m_trc_valid    (trc_valid),
          .m_trc_ready    (trc_ready),
          .m_trc_data     (trc_data),
          .m_trc_last     (trc_last),
          .s_reg_valid    (wave_reg_valid),
          .s_reg_write    (wave_reg_write),
          .s_reg_addr     (wave_reg_addr),
          .s_reg_wdata    (wave_reg_wdata),
          .s_reg_ready    (wave_reg_ready),
          .s_reg_rdata    (wave_reg_rdata),
          .s_reg_error    (wave_reg_error)
      );
    end else begin : g_no_wave
      // kp_csr refuses the capture space itself, so the port never sees an access
      wire unused_wave_reg;
      wire unused_trc_ready;

      assign unused_wave_reg = &{1'b0, wave_reg_valid, wave_reg_write, wave_reg_addr,
                                 wave_reg_wdata};
      assign unused_trc_ready = trc_ready;
      assign wave_reg_ready = 1'b1;
      assign wave_reg_error = 1'b1;
      assign wave_reg_rdata = 32'd0;
      assign trc_valid = 1'b0;
      assign trc_data = {`KP_AXI_DATA_W{1'b0}};
      assign trc_last = 1'b0;
      assign capture_valid = {NUM_SLOTS{1'b1}};
      assign capture_captured = {NUM_SLOTS{1'b0}};
    end
  endgenerate

  // Coincidence part of the late fields
  generate
    if (ENABLE_COINC != 0) begin : g_coinc
      kp_coinc u_coinc (
          .clk         (clk),
          .rst_n       (rst_n),
          .slot_trigger(slot_trigger),
          .slot_led    (slot_led),
          .slot_release(slot_release),
          .ch_paddle   (ch_paddle),
          .coinc_valid (coinc_valid),
          .coinc_veto  (coinc_veto),
          .coinc_mult  (coinc_mult),
          .s_reg_valid (coinc_reg_valid),
          .s_reg_write (coinc_reg_write),
          .s_reg_addr  (coinc_reg_addr),
          .s_reg_wdata (coinc_reg_wdata),
          .s_reg_ready (coinc_reg_ready),
          .s_reg_rdata (coinc_reg_rdata),
          .s_reg_error (coinc_reg_error)
      );
    end else begin : g_no_coinc
      wire unused_coinc;
      assign unused_coinc = &{
        1'b0, ch_paddle, slot_led, coinc_reg_valid, coinc_reg_write, coinc_reg_addr, coinc_reg_wdata
      };
      assign coinc_valid = {NUM_SLOTS{1'b1}};
      assign coinc_veto = {NUM_SLOTS{1'b0}};
      assign coinc_mult = {NUM_SLOTS * MULT_W{1'b0}};
      assign coinc_reg_ready = 1'b1;
      assign coinc_reg_error = 1'b1;
      assign coinc_reg_rdata = 32'd0;
    end
  endgenerate

  // Late bus, each unit's part at its place
  assign late_valid = pu_valid & coinc_valid & capture_valid;

  generate
    for (sl = 0; sl < NUM_SLOTS; sl = sl + 1) begin : g_late
      wire [`KP_LATE_W-1:0] late;

      assign late[`KP_LATE_PU_POST] = pu_post[sl];
      assign late[`KP_LATE_VETO] = coinc_veto[sl];
      assign late[`KP_LATE_CAPTURED] = capture_captured[sl];
      assign late[`KP_LATE_MULT_LSB+:MULT_W] = coinc_mult[sl*MULT_W+:MULT_W];
      assign late[`KP_LATE_SHIFT_LSB+:SHIFT_W] = pu_shift[sl*SHIFT_W+:SHIFT_W];
      assign slot_late[sl*`KP_LATE_W+:`KP_LATE_W] = late;
    end
  endgenerate

  kp_rob u_rob (
      .clk                (clk),
      .rst_n              (rst_n),
      .slot_close         (slot_close),
      .slot_gate_end      (slot_gate_end),
      .slot_feat          (slot_feat),
      .slot_meta          (slot_meta),
      .tree_done          (tree_done),
      .tree_class         (tree_class),
      .tree_reason        (tree_reason),
      .tree_bank          (tree_bank),
      .shift_valid        (shift_valid),
      .shift_reject       (shift_reject),
      .late_valid         (late_valid),
      .slot_late          (slot_late),
      .slot_release       (slot_release),
      .m_rec_valid        (rec_valid),
      .m_rec_ready        (rec_ready),
      .m_rec_data         (rec_data),
      .adm_valid          (adm_valid),
      .adm_channel        (adm_channel),
      .adm_led            (adm_led),
      .adm_reasons        (adm_reasons),
      .adm_recovered      (adm_recovered),
      .adm_total          (adm_total),
      .drop               (rob_drop),
      .occupancy          (rob_occupancy),
      .class_latency_max  (class_latency_max),
      .class_latency_clear(class_latency_clear)
  );

  kp_dma u_dma (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_rec_valid   (rec_valid),
      .s_rec_ready   (rec_ready),
      .s_rec_data    (rec_data),
      .s_trc_valid   (trc_valid),
      .s_trc_ready   (trc_ready),
      .s_trc_data    (trc_data),
      .s_trc_last    (trc_last),
      .s_reg_valid   (dma_reg_valid),
      .s_reg_write   (dma_reg_write),
      .s_reg_addr    (dma_reg_addr),
      .s_reg_wdata   (dma_reg_wdata),
      .s_reg_ready   (dma_reg_ready),
      .s_reg_rdata   (dma_reg_rdata),
      .s_reg_error   (dma_reg_error),
      .irq_event     (dma_irq),
      .rec_drop_items(rec_drop_items),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awqos   (m_axi_awqos),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready)
  );

  // A masked channel's window indices count as dead
  assign rate_live = ch_live & ~led_dead;

  kp_rate u_rate (
      .clk            (clk),
      .rst_n          (rst_n),
      .pps_pulse      (pps_pulse),
      .ch_live        (rate_live),
      .rec_valid      (rec_valid),
      .rec_ready      (rec_ready),
      .rec_data       (rec_data),
      .rob_drop       (rob_drop),
      .ring_drop_items(rec_drop_items),
      .irq_alarm      (rate_irq_alarm),
      .s_reg_valid    (rate_reg_valid),
      .s_reg_write    (rate_reg_write),
      .s_reg_addr     (rate_reg_addr),
      .s_reg_wdata    (rate_reg_wdata),
      .s_reg_ready    (rate_reg_ready),
      .s_reg_rdata    (rate_reg_rdata),
      .s_reg_error    (rate_reg_error)
  );

  // Histograms watch the retire stream and never hold it
  kp_hist #(
      .ENABLE_PSD_MAP(ENABLE_PSD_MAP)
  ) u_hist (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_rec_valid(rec_valid),
      .s_rec_ready(rec_ready),
      .s_rec_data (rec_data),
      .s_reg_valid(hist_reg_valid),
      .s_reg_write(hist_reg_write),
      .s_reg_addr (hist_reg_addr),
      .s_reg_wdata(hist_reg_wdata),
      .s_reg_ready(hist_reg_ready),
      .s_reg_rdata(hist_reg_rdata),
      .s_reg_error(hist_reg_error),
      .cleared    (hist_cleared)
  );

  // LED pulser, windows, tracking and gains
  assign slot_held = |slot_busy;

  kp_led u_led (
      .clk          (clk),
      .rst_n        (rst_n),
      .led_fire     (led_fire),
      .time_now     (time_now),
      .run          (run),
      .slot_held    (slot_held),
      .led_window   (led_window),
      .slot_trigger (slot_trigger),
      .led_dead     (led_dead),
      .ch_inside    (ch_inside),
      .gain         (gain),
      .scale        (scale),
      .adm_valid    (adm_valid),
      .adm_channel  (adm_channel),
      .adm_led      (adm_led),
      .adm_reasons  (adm_reasons),
      .adm_recovered(adm_recovered),
      .adm_total    (adm_total),
      .irq_led      (irq_led),
      .s_reg_valid  (led_reg_valid),
      .s_reg_write  (led_reg_write),
      .s_reg_addr   (led_reg_addr),
      .s_reg_wdata  (led_reg_wdata),
      .s_reg_ready  (led_reg_ready),
      .s_reg_rdata  (led_reg_rdata),
      .s_reg_error  (led_reg_error)
  );

  // Interrupt sources
  assign irq_set[`KP_IRQ_REC_THRESHOLD] = dma_irq[0];
  assign irq_set[`KP_IRQ_REC_ERROR]     = dma_irq[1];
  assign irq_set[`KP_IRQ_TRC_THRESHOLD] = dma_irq[2];
  assign irq_set[`KP_IRQ_TRC_ERROR]     = dma_irq[3];
  assign irq_set[`KP_IRQ_ALARM]         = rate_irq_alarm;
  assign irq_set[`KP_IRQ_PPS]           = pps_pulse;
  assign irq_set[`KP_IRQ_LANE_FAULT]    = |lane_fault;
  assign irq_set[`KP_IRQ_ROB_DROP]      = |rob_drop;
  assign irq_set[`KP_IRQ_RING_DROP]     = dma_irq[4];
  assign irq_set[`KP_IRQ_TABLE_FAULT]   = table_fault;
  assign irq_set[`KP_IRQ_HIST_CLEARED]  = hist_cleared;
  assign irq_set[`KP_IRQ_TIME_LOADED]   = 1'b0;
  assign irq_set[`KP_IRQ_LED]           = irq_led;

endmodule
