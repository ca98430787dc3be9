// Fit tables of the forest banks: settings, CLEAR walk and the weight port
//
// Every channel has a fit setting per bank here in flops, and its weights in
// its own memories behind the host port. The table's register port decides
// each access and tells us at its completing edge what to store or send. A
// CLEAR zeroes the settings of its bank at once and then writes 0 through
// both weight memories of that bank in every channel, one address a cycle.
`include "kp_defs.vh"

module kp_tree_fit #(
    parameter NUM_CH = `KP_NUM_CH
) (
    input wire clk,
    input wire rst_n,

    // Access of the table's register port, captured with it
    input wire        capture,
    input wire        capture_weight,
    input wire [14:2] capture_addr,
    input wire        access_bank,
    input wire        access_all,
    input wire [31:0] access_wdata,

    // Outcome and data of the access
    output wire        setting_bad,
    output wire [31:0] setting_rdata,
    input  wire        setting_write,
    input  wire        weight_write,
    input  wire        weight_read,
    output wire        weight_taken,
    output wire [31:0] weight_rdata,
    input  wire        clear,
    input  wire        clear_bank,

    // Bank state
    input  wire [1:0] bank_valid,
    output wire [1:0] bank_fit,
    output wire [1:0] bank_cleared,
    output wire       walk,
    output wire       walk_busy,

    // Channels
    output wire [NUM_CH*2*`KP_FIT_SET_W-1:0] fit_setting,
    output wire [                NUM_CH-1:0] fit_host_valid,
    output wire                              fit_host_write,
    output wire                              fit_host_clear,
    output wire                              fit_host_bank,
    output wire [        `KP_FIT_ADDR_W-1:0] fit_host_addr,
    output wire [        `KP_FIT_WORD_W-1:0] fit_host_wdata,
    input  wire [                NUM_CH-1:0] fit_host_ready,
    input  wire [ NUM_CH*`KP_FIT_WORD_W-1:0] fit_host_rdata
);

  localparam SET_W = `KP_FIT_SET_W;
  localparam START_W = `KP_FIT_START_W;
  localparam LEN_W = `KP_FIT_LEN_W;
  localparam ADDR_W = `KP_FIT_ADDR_W;
  localparam WORD_W = `KP_FIT_WORD_W;
  localparam CH_W = $clog2(NUM_CH);
  localparam WALK_W = $clog2(`KP_FIT_WALK_WORDS);
  localparam [LEN_W-1:0] MAX_LEN = `KP_FIT_MAX_LEN;
  localparam signed [START_W:0] MAX_END = `KP_MAX_GATE_END;

  integer ch;
  integer b;

  // Channel and weight address of the access
  reg [CH_W-1:0] channel_reg;
  reg [ADDR_W-1:0] entry_reg;

  always @(posedge clk) begin
    if (capture) begin
      channel_reg <= capture_weight ? capture_addr[14:11] : capture_addr[5:2];
      entry_reg   <= capture_addr[10:2];
    end
  end

  // Setting word checks. A start lies in -64..1023 when its top two bits are
  // clear or its top six bits are set, and a window that is on must end by
  // offset 1023.
  wire [START_W-1:0] new_start = access_wdata[START_W-1:0];
  wire [LEN_W-1:0] new_length = access_wdata[16+:LEN_W];
  wire new_enable = access_wdata[31];
  wire start_in_range = (new_start[START_W-1-:2] == 2'b00) || (&new_start[START_W-1-:6]);
  wire signed [START_W:0] window_end = $signed(
      {new_start[START_W-1], new_start}
  ) + $signed(
      {{(START_W + 1 - LEN_W) {1'b0}}, new_length}
  ) - 1;
  wire [SET_W-1:0] new_setting = {new_enable, new_length, new_start};

  assign setting_bad = !start_in_range || (new_length > MAX_LEN)
      || (new_enable && ((new_length == 0) || (window_end > MAX_END)));

  // Settings; bits that no field names are not stored
  reg [NUM_CH*2*SET_W-1:0] setting_reg;
  reg [2*NUM_CH-1:0] enabled;

  always @(posedge clk) begin
    if (!rst_n) begin
      setting_reg <= {NUM_CH * 2 * SET_W{1'b0}};
    end else begin
      for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
        for (b = 0; b < 2; b = b + 1) begin
          if (clear && clear_bank == b[0]) begin
            setting_reg[(2*ch+b)*SET_W+:SET_W] <= {SET_W{1'b0}};
          end else if (setting_write && access_bank == b[0]
              && (access_all || channel_reg == ch[CH_W-1:0])) begin
            setting_reg[(2*ch+b)*SET_W+:SET_W] <= new_setting;
          end
        end
      end
    end
  end

  wire [SET_W-1:0] read_setting = setting_reg[{channel_reg, access_bank}*SET_W+:SET_W];

  assign setting_rdata = {
    read_setting[`KP_FIT_SET_ENABLE],
    7'd0,
    read_setting[`KP_FIT_SET_LEN_LSB+:LEN_W],
    4'd0,
    read_setting[`KP_FIT_SET_START_LSB+:START_W]
  };

  always @(*) begin
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
      for (b = 0; b < 2; b = b + 1) begin
        enabled[b*NUM_CH+ch] = setting_reg[(2*ch+b)*SET_W+`KP_FIT_SET_ENABLE];
      end
    end
  end

  assign bank_fit[0] = |enabled[0+:NUM_CH];
  assign bank_fit[1] = |enabled[NUM_CH+:NUM_CH];

  // CLEAR walk. The write of address k lands at the (k+1)th edge after the
  // CLEAR completes, and CLEARED rises with the last one.
  reg walk_reg;
  reg walk_bank_reg;
  reg [WALK_W-1:0] walk_addr_reg;
  reg [1:0] cleared_reg;
  wire walk_last = &walk_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_reg    <= 1'b0;
      cleared_reg <= 2'b00;
    end else if (clear) begin
      walk_reg <= 1'b1;
    end else if (walk_reg && walk_last) begin
      walk_reg <= 1'b0;
      cleared_reg[walk_bank_reg] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      walk_bank_reg <= clear_bank;
      walk_addr_reg <= {WALK_W{1'b0}};
    end else if (walk_reg) begin
      walk_addr_reg <= walk_addr_reg + 1'b1;
    end
  end

  assign walk = walk_reg;
  assign walk_busy = walk_reg & ~walk_last;
  assign bank_cleared = cleared_reg;

  // Host port. An accepted weight write goes out in the cycle after its
  // completing edge, while the access fields still hold it, and is taken in
  // that cycle. A read waits for the channel's ready. Fit accesses wait for
  // the walk, so the three never meet.
  reg write_reg;
  reg [WORD_W-1:0] rdata_reg;
  wire [NUM_CH-1:0] channel_select = {{(NUM_CH - 1) {1'b0}}, 1'b1} << channel_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_reg <= 1'b0;
    end else begin
      write_reg <= weight_write;
    end
  end

  assign weight_taken = weight_read & fit_host_ready[channel_reg];

  always @(posedge clk) begin
    if (weight_taken) begin
      rdata_reg <= fit_host_rdata[channel_reg*WORD_W+:WORD_W];
    end
  end

  assign weight_rdata = rdata_reg;

  assign fit_host_valid = (walk_reg || (write_reg && access_all)) ? {NUM_CH{1'b1}} :
      channel_select & {NUM_CH{write_reg | weight_read}};
  assign fit_host_write = write_reg;
  assign fit_host_clear = walk_reg;
  assign fit_host_bank = walk_reg ? walk_bank_reg : access_bank;
  assign fit_host_addr = walk_reg ? {{(ADDR_W - WALK_W) {1'b0}}, walk_addr_reg} : entry_reg;
  assign fit_host_wdata = access_wdata;

  // Settings to the channels, FIT cleared in a bank that is not valid
  genvar channel;
  genvar bank;
  generate
    for (channel = 0; channel < NUM_CH; channel = channel + 1) begin : g_channel
      for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
        localparam LSB = (2 * channel + bank) * SET_W;
        assign fit_setting[LSB+:SET_W] = {
          setting_reg[LSB+`KP_FIT_SET_ENABLE] & bank_valid[bank], setting_reg[LSB+:SET_W-1]
        };
      end
    end
  endgenerate

endmodule
