// Register file, shadow configuration and commits, time base and interrupts
//
// Each APB transfer is captured in its setup cycle and then either answered
// here or forwarded to the register port of the unit that owns the address,
// whose ready and error become pready and pslverr. Our own registers and refused accesses answer
// without wait states. A read returns the value held before the edge that
// completes the transfer, and a write takes effect at that edge. The DMA, rate
// and histogram units register their read data, so their pages read one edge
// earlier.
`include "kp_defs.vh"

module kp_csr #(
    parameter ENABLE_WAVE    = 1,
    parameter ENABLE_PSD_MAP = 1,
    parameter ENABLE_COINC   = 1,
    parameter ENABLE_FIT     = 1,
    parameter TIME_LAG       = 8,
    // Narrower counters only shorten saturation tests
    parameter COUNT_W        = 32
) (
    input wire clk,
    input wire rst_n,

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

    // Interrupt
    input  wire                 pps,
    output wire                 irq,
    input  wire [`KP_IRQ_W-1:0] irq_set,

    // Time base
    output wire [`KP_TIME_W-1:0] time_now,
    output wire [`KP_TIME_W-1:0] time_lagged,
    output wire                  pps_pulse,

    // Channel configuration and status
    output wire                                  run,
    output wire [   `KP_NUM_CH*`KP_CH_CFG_W-1:0] ch_cfg_shadow,
    output wire [                `KP_NUM_CH-1:0] ch_cfg_pending,
    input  wire [                `KP_NUM_CH-1:0] ch_cfg_take,
    input  wire [`KP_NUM_CH*`KP_CH_STATUS_W-1:0] ch_status,
    output wire [`KP_NUM_CH*`KP_CH_STATUS_W-1:0] ch_status_clear,
    input  wire [ `KP_NUM_CH*`KP_BASELINE_W-1:0] ch_baseline,

    // Counters and statistics
    input  wire [`KP_NUM_CH-1:0] ch_trigger,
    input  wire [`KP_NUM_CH-1:0] rob_drop,
    input  wire [           6:0] rob_occupancy,
    input  wire [           7:0] class_latency_max,
    output wire                  class_latency_clear,

    // Forest register port
    output wire                      m_tree_reg_valid,
    output wire                      m_tree_reg_write,
    output wire [`KP_REG_ADDR_W-1:0] m_tree_reg_addr,
    output wire [              31:0] m_tree_reg_wdata,
    input  wire                      m_tree_reg_ready,
    input  wire [              31:0] m_tree_reg_rdata,
    input  wire                      m_tree_reg_error,

    // DMA register port
    output wire                      m_dma_reg_valid,
    output wire                      m_dma_reg_write,
    output wire [`KP_REG_ADDR_W-1:0] m_dma_reg_addr,
    output wire [              31:0] m_dma_reg_wdata,
    input  wire                      m_dma_reg_ready,
    input  wire [              31:0] m_dma_reg_rdata,
    input  wire                      m_dma_reg_error,

    // Waveform capture register port
    output wire                      m_wave_reg_valid,
    output wire                      m_wave_reg_write,
    output wire [`KP_REG_ADDR_W-1:0] m_wave_reg_addr,
    output wire [              31:0] m_wave_reg_wdata,
    input  wire                      m_wave_reg_ready,
    input  wire [              31:0] m_wave_reg_rdata,
    input  wire                      m_wave_reg_error,

    // Rate register port
    output wire                      m_rate_reg_valid,
    output wire                      m_rate_reg_write,
    output wire [`KP_REG_ADDR_W-1:0] m_rate_reg_addr,
    output wire [              31:0] m_rate_reg_wdata,
    input  wire                      m_rate_reg_ready,
    input  wire [              31:0] m_rate_reg_rdata,
    input  wire                      m_rate_reg_error,

    // Coincidence register port
    output wire                      m_coinc_reg_valid,
    output wire                      m_coinc_reg_write,
    output wire [`KP_REG_ADDR_W-1:0] m_coinc_reg_addr,
    output wire [              31:0] m_coinc_reg_wdata,
    input  wire                      m_coinc_reg_ready,
    input  wire [              31:0] m_coinc_reg_rdata,
    input  wire                      m_coinc_reg_error,

    // LED register port
    output wire                      m_led_reg_valid,
    output wire                      m_led_reg_write,
    output wire [`KP_REG_ADDR_W-1:0] m_led_reg_addr,
    output wire [              31:0] m_led_reg_wdata,
    input  wire                      m_led_reg_ready,
    input  wire [              31:0] m_led_reg_rdata,
    input  wire                      m_led_reg_error,

    // Histogram register port
    output wire                      m_hist_reg_valid,
    output wire                      m_hist_reg_write,
    output wire [`KP_REG_ADDR_W-1:0] m_hist_reg_addr,
    output wire [              31:0] m_hist_reg_wdata,
    input  wire                      m_hist_reg_ready,
    input  wire [              31:0] m_hist_reg_rdata,
    input  wire                      m_hist_reg_error
);

  localparam ADDR_W = `KP_APB_ADDR_W;
  localparam IRQ_W = `KP_IRQ_W;
  localparam NUM_CH = `KP_NUM_CH;

  // Transfer states
  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_RESPOND = 2'd1;
  localparam [1:0] STATE_FORWARD = 2'd2;

  // Forwarded units, one bit each
  localparam NUM_UNITS = 7;
  localparam UNIT_TREE = 0;
  localparam UNIT_DMA = 1;
  localparam UNIT_WAVE = 2;
  localparam UNIT_RATE = 3;
  localparam UNIT_COINC = 4;
  localparam UNIT_HIST = 5;
  localparam UNIT_LED = 6;

  // Pages answered here
  localparam [1:0] PAGE_GLOBAL = 2'd0;
  localparam [1:0] PAGE_CHANNEL = 2'd1;
  localparam [1:0] PAGE_COUNTER = 2'd2;

  // Address regions
  localparam [ADDR_W-1:0] GLOBAL_END = `KP_ADDR_GLOBAL + 20'h01000;
  localparam [ADDR_W-1:0] CHANNEL_BASE = `KP_ADDR_CHANNEL;
  localparam [ADDR_W-1:0] CHANNEL_END = CHANNEL_BASE + NUM_CH * `KP_CH_PAGE_BYTES;
  localparam [ADDR_W-1:0] DMA_BASE = `KP_ADDR_DMA;
  localparam [ADDR_W-1:0] DMA_END = DMA_BASE + 20'h00100;
  localparam [ADDR_W-1:0] WAVE_BASE = `KP_ADDR_WAVE;
  localparam [ADDR_W-1:0] WAVE_END = WAVE_BASE + 20'h01000;
  localparam [ADDR_W-1:0] COUNTER_BASE = `KP_ADDR_RATE;
  localparam [ADDR_W-1:0] COUNTER_END = COUNTER_BASE + NUM_CH * 20'h00040;
  localparam [ADDR_W-1:0] RATE_END = COUNTER_BASE + 20'h01000;
  localparam [ADDR_W-1:0] COINC_BASE = `KP_ADDR_COINC;
  localparam [ADDR_W-1:0] COINC_END = COINC_BASE + 20'h01000;
  localparam [ADDR_W-1:0] LED_BASE = `KP_ADDR_LED;
  localparam [ADDR_W-1:0] LED_END = LED_BASE + 20'h01000;
  localparam [ADDR_W-1:0] HIST_CTRL_BASE = `KP_ADDR_HIST_CTRL;
  localparam [ADDR_W-1:0] BOUNDARY_BASE = `KP_ADDR_BOUNDARY;
  localparam [ADDR_W-1:0] BOUNDARY_END = BOUNDARY_BASE + 20'h04000;
  localparam [ADDR_W-1:0] TREE_BASE = `KP_ADDR_TREE;
  localparam [ADDR_W-1:0] TREE_END = TREE_BASE + 20'h03000;
  localparam [ADDR_W-1:0] FIT_BASE = `KP_ADDR_FIT;
  localparam [ADDR_W-1:0] FIT_END = FIT_BASE + 20'h20000;
  localparam [ADDR_W-1:0] HIST_WINDOW_BASE = `KP_ADDR_HIST_WINDOW;

  // Global register words
  localparam [9:0] WORD_ID = 10'h000;
  localparam [9:0] WORD_BUILD = 10'h001;
  localparam [9:0] WORD_CTRL = 10'h002;
  localparam [9:0] WORD_COMMIT = 10'h003;
  localparam [9:0] WORD_CLASS_LATENCY_MAX = 10'h005;
  localparam [9:0] WORD_ROB_STATUS = 10'h006;
  localparam [9:0] WORD_IRQ_STATUS = 10'h008;
  localparam [9:0] WORD_IRQ_ENABLE = 10'h009;
  localparam [9:0] WORD_TIME_LO = 10'h00C;
  localparam [9:0] WORD_TIME_HI = 10'h00D;
  localparam [9:0] WORD_TIME_LOAD_LO = 10'h00E;
  localparam [9:0] WORD_TIME_LOAD_HI = 10'h00F;
  localparam [9:0] WORD_TIME_CTRL = 10'h010;

  // Constant registers
  localparam [31:0] ID_VALUE = 32'h4B50_5344;
  localparam [15:0] VERSION = 16'd1;
  localparam [7:0] CHANNELS = NUM_CH;
  localparam [31:0] BUILD_VALUE = {
    VERSION,
    CHANNELS,
    4'd0,
    ENABLE_FIT != 0,
    ENABLE_COINC != 0,
    ENABLE_PSD_MAP != 0,
    ENABLE_WAVE != 0
  };

  reg     [          1:0] state_reg;
  reg     [          1:0] state_next;
  reg     [NUM_UNITS-1:0] unit_reg;
  wire    [NUM_UNITS-1:0] unit_hit;
  wire    [NUM_UNITS-1:0] unit_valid;
  wire    [NUM_UNITS-1:0] unit_ready;
  wire    [NUM_UNITS-1:0] unit_error;
  wire    [         31:0] unit_rdata      [0:NUM_UNITS-1];
  reg     [         31:0] forward_rdata;
  wire                    forward_ready;
  wire                    forward_error;
  integer                 unit;
  reg     [          1:0] page_reg;
  reg     [   ADDR_W-1:0] addr_reg;
  reg                     write_reg;
  reg     [         31:0] wdata_reg;
  reg                     error_reg;
  reg                     run_reg;
  reg     [    IRQ_W-1:0] irq_status_reg;
  reg     [    IRQ_W-1:0] irq_enable_reg;
  reg     [         31:0] global_rdata;
  reg     [         31:0] own_rdata;
  wire                    capture;
  wire                    in_global;
  wire                    in_channel;
  wire                    in_counter;
  wire                    in_dma;
  wire                    in_tree;
  wire                    in_wave;
  wire                    in_rate;
  wire                    in_coinc;
  wire                    in_led;
  wire                    in_hist;
  wire                    refused;
  wire                    own_write;
  wire                    own_read;
  wire                    global_write;
  wire    [          9:0] global_word;
  wire    [         31:0] channel_rdata;
  wire                    channel_refused;
  wire    [         31:0] counter_rdata;
  wire    [         31:0] load_lo;
  wire    [         15:0] load_hi;
  wire                    armed;
  wire    [         15:0] time_hi_hold;
  wire                    time_loaded;
  wire    [    IRQ_W-1:0] irq_clear;
  wire    [    IRQ_W-1:0] irq_own;
  wire                    unused_apb;

  // A transfer is tracked from its setup cycle and APB guarantees the access
  // phase that follows, so PENABLE adds nothing. PPROT is ignored.
  assign unused_apb = &{1'b0, s_apb_penable, s_apb_pprot};

  // Address decode at capture
  assign in_global = (s_apb_paddr < GLOBAL_END);
  assign in_channel = (s_apb_paddr >= CHANNEL_BASE) && (s_apb_paddr < CHANNEL_END);
  assign in_dma = (s_apb_paddr >= DMA_BASE) && (s_apb_paddr < DMA_END);
  // The fit tables belong to the forest's banks, so the forest answers them
  assign in_tree = ((s_apb_paddr >= TREE_BASE) && (s_apb_paddr < TREE_END)) ||
      ((ENABLE_FIT != 0) && (s_apb_paddr >= FIT_BASE) && (s_apb_paddr < FIT_END));

  // Offsets 0x20 to 0x3C of each counter page hold our running counters, and
  // the rest of the counter region belongs to the rate unit.
  assign in_counter = (s_apb_paddr >= COUNTER_BASE) && (s_apb_paddr < COUNTER_END) &&
      s_apb_paddr[5];
  assign in_rate = (s_apb_paddr >= COUNTER_BASE) && (s_apb_paddr < RATE_END) && !in_counter;

  // Spaces of units left out of the build
  assign in_wave = (ENABLE_WAVE != 0) && (s_apb_paddr >= WAVE_BASE) && (s_apb_paddr < WAVE_END);
  assign in_coinc = (ENABLE_COINC != 0) && (s_apb_paddr >= COINC_BASE) && (s_apb_paddr < COINC_END);

  // The LED unit is in every build and refuses the rest of its region itself
  assign in_led = (s_apb_paddr >= LED_BASE) && (s_apb_paddr < LED_END);

  // Histogram control, boundaries and window. The histogram unit refuses the
  // map part of the window itself.
  assign in_hist = ((s_apb_paddr >= HIST_CTRL_BASE) && (s_apb_paddr < BOUNDARY_BASE)) ||
      ((ENABLE_PSD_MAP != 0) && (s_apb_paddr >= BOUNDARY_BASE) && (s_apb_paddr < BOUNDARY_END)) ||
      (s_apb_paddr >= HIST_WINDOW_BASE);

  assign unit_hit[UNIT_TREE] = in_tree;
  assign unit_hit[UNIT_DMA] = in_dma;
  assign unit_hit[UNIT_WAVE] = in_wave;
  assign unit_hit[UNIT_RATE] = in_rate;
  assign unit_hit[UNIT_COINC] = in_coinc;
  assign unit_hit[UNIT_HIST] = in_hist;
  assign unit_hit[UNIT_LED] = in_led;

  assign refused = (s_apb_pwrite && (s_apb_pstrb != 4'hF)) ||
      !(in_global || in_channel || in_counter || (|unit_hit));

  // Transfer sequence
  assign capture = s_apb_psel && (state_reg == STATE_IDLE);

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      STATE_IDLE: begin
        if (capture) begin
          if (!refused && (|unit_hit)) begin
            state_next = STATE_FORWARD;
          end else begin
            state_next = STATE_RESPOND;
          end
        end
      end
      STATE_RESPOND: state_next = STATE_IDLE;
      STATE_FORWARD: begin
        if (forward_ready) begin
          state_next = STATE_IDLE;
        end
      end
      default: state_next = STATE_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      unit_reg  <= {NUM_UNITS{1'b0}};
      page_reg  <= PAGE_GLOBAL;
      addr_reg  <= {ADDR_W{1'b0}};
      write_reg <= 1'b0;
      wdata_reg <= 32'd0;
      error_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      if (capture) begin
        addr_reg  <= s_apb_paddr;
        write_reg <= s_apb_pwrite;
        wdata_reg <= s_apb_pwdata;
        error_reg <= refused;
        unit_reg  <= refused ? {NUM_UNITS{1'b0}} : unit_hit;
        if (in_channel) begin
          page_reg <= PAGE_CHANNEL;
        end else if (in_counter) begin
          page_reg <= PAGE_COUNTER;
        end else begin
          page_reg <= PAGE_GLOBAL;
        end
      end
    end
  end

  // Own accesses complete in the cycle after capture
  assign own_write = (state_reg == STATE_RESPOND) && write_reg && !error_reg;
  assign own_read = (state_reg == STATE_RESPOND) && !write_reg && !error_reg;
  assign global_write = own_write && (page_reg == PAGE_GLOBAL);
  assign global_word = addr_reg[11:2];

  // Control and interrupts
  assign irq_clear = (global_write && (global_word == WORD_IRQ_STATUS)) ?
      wdata_reg[IRQ_W-1:0] : {IRQ_W{1'b0}};
  assign irq_own = {{(IRQ_W - 1) {1'b0}}, time_loaded} << `KP_IRQ_TIME_LOADED;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= 1'b0;
      irq_status_reg <= {IRQ_W{1'b0}};
      irq_enable_reg <= {IRQ_W{1'b0}};
    end else begin
      if (global_write && (global_word == WORD_CTRL)) begin
        run_reg <= wdata_reg[0];
      end
      if (global_write && (global_word == WORD_IRQ_ENABLE)) begin
        irq_enable_reg <= wdata_reg[IRQ_W-1:0];
      end
      irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_set | irq_own;
    end
  end

  assign irq = |(irq_status_reg & irq_enable_reg);
  assign run = run_reg;
  assign class_latency_clear = global_write && (global_word == WORD_CLASS_LATENCY_MAX);

  // Time base
  kp_csr_time #(
      .TIME_LAG(TIME_LAG)
  ) u_time (
      .clk          (clk),
      .rst_n        (rst_n),
      .load_lo_write(global_write && (global_word == WORD_TIME_LOAD_LO)),
      .load_hi_write(global_write && (global_word == WORD_TIME_LOAD_HI)),
      .arm_write    (global_write && (global_word == WORD_TIME_CTRL) && wdata_reg[0]),
      .time_lo_read (own_read && (page_reg == PAGE_GLOBAL) && (global_word == WORD_TIME_LO)),
      .wdata        (wdata_reg),
      .load_lo      (load_lo),
      .load_hi      (load_hi),
      .armed        (armed),
      .time_hi_hold (time_hi_hold),
      .pps          (pps),
      .time_now     (time_now),
      .time_lagged  (time_lagged),
      .pps_pulse    (pps_pulse),
      .loaded       (time_loaded)
  );

  // Channel pages
  kp_csr_channel #(
      .ENABLE_FIT(ENABLE_FIT)
  ) u_channel (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_write      (own_write && (page_reg == PAGE_CHANNEL)),
      .reg_channel    (addr_reg[10:7]),
      .reg_word       (addr_reg[6:2]),
      .reg_wdata      (wdata_reg),
      .reg_rdata      (channel_rdata),
      .reg_refused    (channel_refused),
      .commit         (global_write && (global_word == WORD_COMMIT) && wdata_reg[0]),
      .pending        (ch_cfg_pending),
      .ch_cfg_shadow  (ch_cfg_shadow),
      .ch_cfg_take    (ch_cfg_take),
      .ch_status      (ch_status),
      .ch_status_clear(ch_status_clear),
      .ch_baseline    (ch_baseline)
  );

  // Counter pages
  kp_csr_count #(
      .COUNT_W(COUNT_W)
  ) u_count (
      .clk        (clk),
      .rst_n      (rst_n),
      .ch_trigger (ch_trigger),
      .rob_drop   (rob_drop),
      .reg_channel(addr_reg[9:6]),
      .reg_word   (addr_reg[5:2]),
      .reg_rdata  (counter_rdata)
  );

  // Read data
  always @(*) begin
    case (global_word)
      WORD_ID: global_rdata = ID_VALUE;
      WORD_BUILD: global_rdata = BUILD_VALUE;
      WORD_CTRL: global_rdata = {31'd0, run_reg};
      WORD_COMMIT: global_rdata = {{(32 - NUM_CH) {1'b0}}, ch_cfg_pending};
      WORD_CLASS_LATENCY_MAX: global_rdata = {24'd0, class_latency_max};
      WORD_ROB_STATUS: global_rdata = {25'd0, rob_occupancy};
      WORD_IRQ_STATUS: global_rdata = {{(32 - IRQ_W) {1'b0}}, irq_status_reg};
      WORD_IRQ_ENABLE: global_rdata = {{(32 - IRQ_W) {1'b0}}, irq_enable_reg};
      WORD_TIME_LO: global_rdata = time_now[31:0];
      WORD_TIME_HI: global_rdata = {16'd0, time_hi_hold};
      WORD_TIME_LOAD_LO: global_rdata = load_lo;
      WORD_TIME_LOAD_HI: global_rdata = {16'd0, load_hi};
      WORD_TIME_CTRL: global_rdata = {31'd0, armed};
      default: global_rdata = 32'd0;
    endcase
  end

  always @(*) begin
    case (page_reg)
      PAGE_CHANNEL: own_rdata = channel_rdata;
      PAGE_COUNTER: own_rdata = counter_rdata;
      default: own_rdata = global_rdata;
    endcase
  end

  // Forwarded transfers
  assign unit_valid = (rst_n && (state_reg == STATE_FORWARD)) ? unit_reg : {NUM_UNITS{1'b0}};

  assign unit_ready[UNIT_TREE] = m_tree_reg_ready;
  assign unit_ready[UNIT_DMA] = m_dma_reg_ready;
  assign unit_ready[UNIT_WAVE] = m_wave_reg_ready;
  assign unit_ready[UNIT_RATE] = m_rate_reg_ready;
  assign unit_ready[UNIT_COINC] = m_coinc_reg_ready;
  assign unit_ready[UNIT_HIST] = m_hist_reg_ready;
  assign unit_ready[UNIT_LED] = m_led_reg_ready;
  assign unit_error[UNIT_TREE] = m_tree_reg_error;
  assign unit_error[UNIT_DMA] = m_dma_reg_error;
  assign unit_error[UNIT_WAVE] = m_wave_reg_error;
  assign unit_error[UNIT_RATE] = m_rate_reg_error;
  assign unit_error[UNIT_COINC] = m_coinc_reg_error;
  assign unit_error[UNIT_HIST] = m_hist_reg_error;
  assign unit_error[UNIT_LED] = m_led_reg_error;
  assign unit_rdata[UNIT_TREE] = m_tree_reg_rdata;
  assign unit_rdata[UNIT_DMA] = m_dma_reg_rdata;
  assign unit_rdata[UNIT_WAVE] = m_wave_reg_rdata;
  assign unit_rdata[UNIT_RATE] = m_rate_reg_rdata;
  assign unit_rdata[UNIT_COINC] = m_coinc_reg_rdata;
  assign unit_rdata[UNIT_HIST] = m_hist_reg_rdata;
  assign unit_rdata[UNIT_LED] = m_led_reg_rdata;

  assign forward_ready = |(unit_reg & unit_ready);
  assign forward_error = |(unit_reg & unit_error);

  always @(*) begin
    forward_rdata = 32'd0;
    for (unit = 0; unit < NUM_UNITS; unit = unit + 1) begin
      forward_rdata = forward_rdata | (unit_rdata[unit] & {32{unit_reg[unit]}});
    end
  end

  assign m_tree_reg_valid = unit_valid[UNIT_TREE];
  assign m_tree_reg_write = write_reg;
  assign m_tree_reg_addr = addr_reg;
  assign m_tree_reg_wdata = wdata_reg;
  assign m_dma_reg_valid = unit_valid[UNIT_DMA];
  assign m_dma_reg_write = write_reg;
  assign m_dma_reg_addr = addr_reg;
  assign m_dma_reg_wdata = wdata_reg;
  assign m_wave_reg_valid = unit_valid[UNIT_WAVE];
  assign m_wave_reg_write = write_reg;
  assign m_wave_reg_addr = addr_reg;
  assign m_wave_reg_wdata = wdata_reg;
  assign m_rate_reg_valid = unit_valid[UNIT_RATE];
  assign m_rate_reg_write = write_reg;
  assign m_rate_reg_addr = addr_reg;
  assign m_rate_reg_wdata = wdata_reg;
  assign m_coinc_reg_valid = unit_valid[UNIT_COINC];
  assign m_coinc_reg_write = write_reg;
  assign m_coinc_reg_addr = addr_reg;
  assign m_coinc_reg_wdata = wdata_reg;
  assign m_hist_reg_valid = unit_valid[UNIT_HIST];
  assign m_hist_reg_write = write_reg;
  assign m_hist_reg_addr = addr_reg;
  assign m_hist_reg_wdata = wdata_reg;
  assign m_led_reg_valid = unit_valid[UNIT_LED];
  assign m_led_reg_write = write_reg;
  assign m_led_reg_addr = addr_reg;
  assign m_led_reg_wdata = wdata_reg;

  // APB response
  assign s_apb_pready = rst_n && ((state_reg == STATE_RESPOND) ||
      ((state_reg == STATE_FORWARD) && forward_ready));

  // A refused read returns 0, whatever the page decode of its address holds
  assign s_apb_prdata = (state_reg == STATE_FORWARD) ? forward_rdata :
      (error_reg ? 32'd0 : own_rdata);

  assign s_apb_pslverr = s_apb_pready && ((state_reg == STATE_FORWARD) ? forward_error :
      (error_reg || channel_refused));

endmodule
