// Running trigger and reorder-buffer drop counters of each channel
`include "kp_defs.vh"

module kp_csr_count #(
    parameter COUNT_W = 32
) (
    input wire clk,
    input wire rst_n,

    // Events
    input wire [`KP_NUM_CH-1:0] ch_trigger,
    input wire [`KP_NUM_CH-1:0] rob_drop,

    // Register read, one counter page
    input  wire [`KP_CH_IDX_W-1:0] reg_channel,
    input  wire [             3:0] reg_word,
    output reg  [            31:0] reg_rdata
);

  localparam NUM_CH = `KP_NUM_CH;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  // Word offsets within the page
  localparam [3:0] WORD_TRIGGERS = 4'h8;
  localparam [3:0] WORD_ROB_DROP = 4'h9;

  // Triggers first, then drops
  wire [2*NUM_CH-1:0] events;
  reg [COUNT_W-1:0] count_reg[0:2*NUM_CH-1];
  integer index;

  assign events = {rob_drop, ch_trigger};

  // Saturating counts
  always @(posedge clk) begin
    if (!rst_n) begin
      for (index = 0; index < 2 * NUM_CH; index = index + 1) begin
        count_reg[index] <= {COUNT_W{1'b0}};
      end
    end else begin
      for (index = 0; index < 2 * NUM_CH; index = index + 1) begin
        if (events[index] && (count_reg[index] != COUNT_MAX)) begin
          count_reg[index] <= count_reg[index] + COUNT_ONE;
        end
      end
    end
  end

  // Read data
  always @(*) begin
    reg_rdata = 32'd0;
    case (reg_word)
      WORD_TRIGGERS: reg_rdata[COUNT_W-1:0] = count_reg[{1'b0, reg_channel}];
      WORD_ROB_DROP: reg_rdata[COUNT_W-1:0] = count_reg[{1'b1, reg_channel}];
      default: reg_rdata = 32'd0;
    endcase
  end

endmodule
