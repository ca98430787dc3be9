// Channel register pages: configuration shadows, commit and lane status
//
// Each channel has twenty-one shadow words that the channel reads straight from
// ch_cfg_shadow when it takes a committed set. COMMIT marks every channel
// pending and a channel clears its own bit with ch_cfg_take. Bits that no field
// names are not stored and read 0. A gate or peak window word with an offset
// outside -64..1023, or enabled with end < start, is refused and not stored,
// and so is a CH_RECOVER word with FIT_LOG2 above 4. Without the fit,
// CH_CTRL.FIT_RECORD is not stored and reads 0.
`include "kp_defs.vh"

module kp_csr_channel #(
    parameter ENABLE_FIT = 1
) (
    input wire clk,
    input wire rst_n,

    // Register access, one channel page
    input  wire                    reg_write,
    input  wire [`KP_CH_IDX_W-1:0] reg_channel,
    input  wire [             4:0] reg_word,
    input  wire [            31:0] reg_wdata,
    output reg  [            31:0] reg_rdata,
    output wire                    reg_refused,
    input  wire                    commit,
    output wire [  `KP_NUM_CH-1:0] pending,

    // Channels
    output wire [   `KP_NUM_CH*`KP_CH_CFG_W-1:0] ch_cfg_shadow,
    input  wire [                `KP_NUM_CH-1:0] ch_cfg_take,
    input  wire [`KP_NUM_CH*`KP_CH_STATUS_W-1:0] ch_status,
    output wire [`KP_NUM_CH*`KP_CH_STATUS_W-1:0] ch_status_clear,
    input  wire [ `KP_NUM_CH*`KP_BASELINE_W-1:0] ch_baseline
);

  localparam NUM_CH = `KP_NUM_CH;
  localparam CFG_W = `KP_CH_CFG_W;
  localparam CFG_WORDS = `KP_CH_CFG_WORDS;
  localparam STATUS_W = `KP_CH_STATUS_W;
  localparam BASELINE_W = `KP_BASELINE_W;

  // Word offsets within the page
  localparam [4:0] WORD_LANE_STATUS = 5'h18;
  localparam [4:0] WORD_BASELINE = 5'h19;
  localparam [4:0] WORD_GATE_FIRST = 5'h04;
  localparam [4:0] WORD_GATE_LAST = 5'h09;
  localparam [4:0] WORD_RECOVER = 5'h10;

  // Gate offsets
  localparam OFFSET_W = `KP_OFFSET_W;
  localparam END_OFS = `KP_CFG_GATE_END_OFS;
  localparam ENABLE_BIT = `KP_CFG_GATE_ENABLE_OFS;

  // Level window length within CH_RECOVER
  localparam FIT_LOG2_W = `KP_FIT_LOG2_W;
  localparam FIT_LOG2_OFS = `KP_CFG_FIT_LOG2_LSB - `KP_CFG_RECOVER;
  localparam [FIT_LOG2_W-1:0] FIT_LOG2_MAX = `KP_FIT_LOG2_MAX;

  // Stored bits of each shadow word
  localparam [31:0] MASK_FIT_RECORD = (ENABLE_FIT != 0) ? 32'd1 << `KP_CFG_FIT_RECORD : 32'd0;
  localparam [31:0] MASK_CTRL = 32'h03FF_03F7 | MASK_FIT_RECORD;
  localparam [31:0] MASK_ARM = 32'hCFFF_3FFF;
  localparam [31:0] MASK_CFD = 32'h0000_1F3F;
  localparam [31:0] MASK_TIMING = 32'h07FF_03FF;
  localparam [31:0] MASK_GATE = 32'h8FFF_0FFF;
  localparam [31:0] MASK_TOT = 32'h0000_3FFF;
  localparam [31:0] MASK_PILEUP = 32'h3FFF_FFFF;
  localparam [31:0] MASK_DRIFT = 32'hFFFF_FFFF;
  localparam [31:0] MASK_BL_REF = 32'h800F_FFFF;
  localparam [31:0] MASK_SHIFT = 32'h0000_FFFF;
  localparam [31:0] MASK_FAULT = 32'h03FF_FFFF;
  localparam [31:0] MASK_RECOVER = 32'h03FF_07F1;
  localparam [31:0] MASK_MARGIN = 32'h0000_3FFF;
  localparam [31:0] MASK_FIT = 32'hFFFF_FFFF;
  localparam [31:0] MASK_CHECK = 32'hFFFF_3FFF;
  localparam [CFG_W-1:0] CFG_MASK = {
    MASK_CHECK,
    MASK_FIT,
    MASK_FIT,
    MASK_MARGIN,
    MASK_RECOVER,
    MASK_FAULT,
    MASK_SHIFT,
    MASK_BL_REF,
    MASK_DRIFT,
    MASK_PILEUP,
    MASK_TOT,
    {6{MASK_GATE}},
    MASK_TIMING,
    MASK_CFD,
    MASK_ARM,
    MASK_CTRL
  };
  localparam [STATUS_W-1:0] STATUS_MASK = 32'h0003_3FFF;

  // The shadows of a channel span the 32 words of its page, so that channel
  // and word select by their address bits. The words past the last shadow are
  // never written, and synthesis removes them as constants.
  localparam PAGE_W = 32 * 32;
  localparam [PAGE_W-1:0] PAGE_MASK = {{(PAGE_W - CFG_W) {1'b0}}, CFG_MASK};

  // CH_CTRL leaves reset with BL_LOG2 at 4
  localparam [PAGE_W-1:0] PAGE_RESET = {{(PAGE_W - 32) {1'b0}}, 32'h0000_0040};

  reg [NUM_CH*PAGE_W-1:0] shadow_reg;
  reg [NUM_CH-1:0] pending_reg;
  wire shadow_write;
  wire status_write;
  wire [31:0] word_mask;

  // Gate word checks. An offset lies in -64..1023 when its top two bits are
  // clear or its top six bits are set.
  wire [OFFSET_W-1:0] gate_start = reg_wdata[OFFSET_W-1:0];
  wire [OFFSET_W-1:0] gate_end = reg_wdata[END_OFS+:OFFSET_W];
  wire start_in_range = (gate_start[OFFSET_W-1-:2] == 2'b00) || (&gate_start[OFFSET_W-1-:6]);
  wire end_in_range = (gate_end[OFFSET_W-1-:2] == 2'b00) || (&gate_end[OFFSET_W-1-:6]);
  wire gate_reversed = reg_wdata[ENABLE_BIT] && ($signed(gate_end) < $signed(gate_start));
  wire gate_word = (reg_word >= WORD_GATE_FIRST) && (reg_word <= WORD_GATE_LAST);
  wire gate_bad = !start_in_range || !end_in_range || gate_reversed;

  // Recovery word check
  wire recover_word = (reg_word == WORD_RECOVER);
  wire fit_log2_bad = (reg_wdata[FIT_LOG2_OFS+:FIT_LOG2_W] > FIT_LOG2_MAX);

  assign reg_refused = reg_write && ((gate_word && gate_bad) || (recover_word && fit_log2_bad));

  assign shadow_write = reg_write && (reg_word < CFG_WORDS) && !reg_refused;
  assign status_write = reg_write && (reg_word == WORD_LANE_STATUS);
  assign word_mask = PAGE_MASK[reg_word*32+:32];

  // Shadows
  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_reg <= {NUM_CH{PAGE_RESET}};
    end else if (shadow_write) begin
      shadow_reg[{reg_channel, reg_word, 5'd0}+:32] <= reg_wdata & word_mask;
    end
  end

  // A commit in a take cycle leaves the channel pending
  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= {NUM_CH{1'b0}};
    end else begin
      pending_reg <= (pending_reg & ~ch_cfg_take) | {NUM_CH{commit}};
    end
  end

  // Lane status clear pulses and the shadow sets of the channels
  genvar ch;
  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_clear
      assign ch_status_clear[ch*STATUS_W+:STATUS_W] =
          (status_write && (reg_channel == ch)) ? (reg_wdata & STATUS_MASK) : {STATUS_W{1'b0}};
    end
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_shadow
      assign ch_cfg_shadow[ch*CFG_W+:CFG_W] = shadow_reg[ch*PAGE_W+:CFG_W];
    end
  endgenerate

  // Read data
  always @(*) begin
    if (reg_word < CFG_WORDS) begin
      reg_rdata = shadow_reg[{reg_channel, reg_word, 5'd0}+:32];
    end else if (reg_word == WORD_LANE_STATUS) begin
      reg_rdata = ch_status[reg_channel*STATUS_W+:STATUS_W] & STATUS_MASK;
    end else if (reg_word == WORD_BASELINE) begin
      reg_rdata = {{(32 - BASELINE_W) {1'b0}}, ch_baseline[reg_channel*BASELINE_W+:BASELINE_W]};
    end else begin
      reg_rdata = 32'd0;
    end
  end

  assign pending = pending_reg;

endmodule
