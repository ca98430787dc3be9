// Coincidence multiplicity and muon-paddle veto of every trigger
//
// Each channel keeps the age of its last non-paddle trigger, and one age
// covers the paddle triggers of all channels, so a new trigger sees the past
// half of its window in one compare. Its slot then collects the triggers of the
// next W cycles into a channel mask and a veto bit, and when the window closes
// the mask is counted into MULT. Every trigger takes the window in effect at
// its own trigger edge. An LED trigger opens its own slot's window like any
// other but is never seen by a window, its own included.
`include "kp_defs.vh"

module kp_coinc (
    input wire clk,
    input wire rst_n,

    // Trigger bus
    input wire [`KP_NUM_SLOTS-1:0] slot_trigger,
    input wire [`KP_NUM_SLOTS-1:0] slot_led,
    input wire [`KP_NUM_SLOTS-1:0] slot_release,
    input wire [   `KP_NUM_CH-1:0] ch_paddle,

    // Results, held from ready until the slot is released
    output wire [                `KP_NUM_SLOTS-1:0] coinc_valid,
    output wire [                `KP_NUM_SLOTS-1:0] coinc_veto,
    output wire [`KP_NUM_SLOTS*`KP_LATE_MULT_W-1:0] coinc_mult,

    // Register port
    input  wire                      s_reg_valid,
    input  wire                      s_reg_write,
    input  wire [`KP_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [              31:0] s_reg_wdata,
    output wire                      s_reg_ready,
    output wire [              31:0] s_reg_rdata,
    output wire                      s_reg_error
);

  localparam NUM_CH = `KP_NUM_CH;
  localparam NUM_SLOTS = `KP_NUM_SLOTS;
  localparam PER_CH = `KP_SLOTS_PER_CH;
  localparam WINDOW_W = 8;
  localparam MULT_W = `KP_LATE_MULT_W;
  localparam [WINDOW_W-1:0] AGE_MAX = {WINDOW_W{1'b1}};
  localparam [WINDOW_W-1:0] WINDOW_ONE = 1;

  // Window register
  reg  [ WINDOW_W-1:0] window_reg;

  // Triggers of this cycle
  reg  [NUM_SLOTS-1:0] new_slot_reg;
  reg  [   NUM_CH-1:0] cell_now_reg;
  reg                  paddle_now_reg;
  wire [NUM_SLOTS-1:0] slot_seen;
  wire [   NUM_CH-1:0] channel_trigger;
  genvar ch;

  assign slot_seen = slot_trigger & ~slot_led;

  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_channel_trigger
      assign channel_trigger[ch] = |slot_seen[ch*PER_CH+:PER_CH];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      new_slot_reg   <= {NUM_SLOTS{1'b0}};
      cell_now_reg   <= {NUM_CH{1'b0}};
      paddle_now_reg <= 1'b0;
    end else begin
      new_slot_reg   <= slot_trigger;
      cell_now_reg   <= channel_trigger & ~ch_paddle;
      paddle_now_reg <= |(channel_trigger & ch_paddle);
    end
  end

  // Ages of the last triggers, in cycles after the one they were seen in
  reg     [WINDOW_W-1:0] cell_age_reg                              [0:NUM_CH-1];
  reg     [WINDOW_W-1:0] paddle_age_reg;
  reg     [  NUM_CH-1:0] cell_past;
  wire                   paddle_past = paddle_age_reg < window_reg;
  integer                index;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (index = 0; index < NUM_CH; index = index + 1) begin
        cell_age_reg[index] <= AGE_MAX;
      end
      paddle_age_reg <= AGE_MAX;
    end else begin
      for (index = 0; index < NUM_CH; index = index + 1) begin
        if (cell_now_reg[index]) begin
          cell_age_reg[index] <= {WINDOW_W{1'b0}};
        end else if (cell_age_reg[index] != AGE_MAX) begin
          cell_age_reg[index] <= cell_age_reg[index] + WINDOW_ONE;
        end
      end
      if (paddle_now_reg) begin
        paddle_age_reg <= {WINDOW_W{1'b0}};
      end else if (paddle_age_reg != AGE_MAX) begin
        paddle_age_reg <= paddle_age_reg + WINDOW_ONE;
      end
    end
  end

  always @(*) begin
    for (index = 0; index < NUM_CH; index = index + 1) begin
      cell_past[index] = cell_age_reg[index] < window_reg;
    end
  end

  // Slot windows
  reg     [NUM_SLOTS-1:0] open_reg;
  reg     [NUM_SLOTS-1:0] valid_reg;
  reg     [NUM_SLOTS-1:0] veto_reg;
  reg     [ WINDOW_W-1:0] left_reg  [0:NUM_SLOTS-1];
  reg     [   NUM_CH-1:0] cells_reg [0:NUM_SLOTS-1];
  reg     [   MULT_W-1:0] mult_reg  [0:NUM_SLOTS-1];
  reg     [   NUM_CH-1:0] cells     [0:NUM_SLOTS-1];
  reg     [NUM_SLOTS-1:0] veto;
  reg     [NUM_SLOTS-1:0] closing;
  reg     [   MULT_W-1:0] cell_count[0:NUM_SLOTS-1];
  integer                 slot;
  integer                 bit_index;

  // A new trigger starts from the past half of its window, an open one adds
  // this cycle's triggers, and a window closes on its last cycle
  always @(*) begin
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
      if (new_slot_reg[slot]) begin
        cells[slot]   = cell_now_reg | cell_past;
        veto[slot]    = paddle_now_reg | paddle_past;
        closing[slot] = window_reg == {WINDOW_W{1'b0}};
      end else begin
        cells[slot]   = cells_reg[slot] | cell_now_reg;
        veto[slot]    = veto_reg[slot] | paddle_now_reg;
        closing[slot] = open_reg[slot] && (left_reg[slot] == WINDOW_ONE);
      end
      cell_count[slot] = {MULT_W{1'b0}};
      for (bit_index = 0; bit_index < NUM_CH; bit_index = bit_index + 1) begin
        cell_count[slot] = cell_count[slot] + {{(MULT_W - 1) {1'b0}}, cells[slot][bit_index]};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg  <= {NUM_SLOTS{1'b0}};
      valid_reg <= {NUM_SLOTS{1'b0}};
      veto_reg  <= {NUM_SLOTS{1'b0}};
      for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
        left_reg[slot]  <= {WINDOW_W{1'b0}};
        cells_reg[slot] <= {NUM_CH{1'b0}};
        mult_reg[slot]  <= {MULT_W{1'b0}};
      end
    end else begin
      for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
        if (new_slot_reg[slot] || open_reg[slot]) begin
          cells_reg[slot] <= cells[slot];
          veto_reg[slot]  <= veto[slot];
          open_reg[slot]  <= !closing[slot];
          left_reg[slot]  <= new_slot_reg[slot] ? window_reg : left_reg[slot] - WINDOW_ONE;
        end
        if (new_slot_reg[slot]) begin
          valid_reg[slot] <= 1'b0;
        end
        if (closing[slot]) begin
          valid_reg[slot] <= 1'b1;
          mult_reg[slot]  <= cell_count[slot];
        end
        if (slot_release[slot]) begin
          valid_reg[slot] <= 1'b0;
          open_reg[slot]  <= 1'b0;
        end
      end
    end
  end

  genvar sl;
  generate
    for (sl = 0; sl < NUM_SLOTS; sl = sl + 1) begin : g_result
      assign coinc_mult[sl*MULT_W+:MULT_W] = mult_reg[sl];
    end
  endgenerate

  assign coinc_valid = valid_reg;
  assign coinc_veto  = veto_reg;

  // Register access, answered at the edge after it is seen
  reg  busy_reg;
  reg  error_reg;
  wire in_page = (s_reg_addr[11:8] == 4'h0);
  wire access_done = s_reg_valid && busy_reg;
  wire unused_bits = &{1'b0, s_reg_addr[19:12], s_reg_addr[1:0], s_reg_wdata[31:WINDOW_W]};

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg   <= 1'b0;
      error_reg  <= 1'b0;
      window_reg <= {WINDOW_W{1'b0}};
    end else begin
      if (access_done) begin
        busy_reg <= 1'b0;
      end else if (s_reg_valid) begin
        busy_reg  <= 1'b1;
        error_reg <= !in_page;
      end
      if (access_done && s_reg_write && !error_reg && (s_reg_addr[7:2] == 6'd0)) begin
        window_reg <= s_reg_wdata[WINDOW_W-1:0];
      end
    end
  end

  assign s_reg_ready = busy_reg;
  assign s_reg_rdata = (busy_reg && !s_reg_write && !error_reg && (s_reg_addr[7:2] == 6'd0)) ?
      {{(32 - WINDOW_W) {1'b0}}, window_reg} : 32'd0;
  assign s_reg_error = busy_reg && error_reg;

endmodule
