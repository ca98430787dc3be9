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
  localparam LOW_W = COUNT_W / 2;
  localparam HIGH_W = COUNT_W - LOW_W;
  localparam [LOW_W-1:0] LOW_ONE = 1;
  localparam [HIGH_W-1:0] HIGH_ONE = 1;
  localparam [LOW_W-1:0] LOW_LAST = {{(LOW_W - 1) {1'b1}}, 1'b0};
  localparam [HIGH_W-1:0] HIGH_LAST = {{(HIGH_W - 1) {1'b1}}, 1'b0};

  // Word offsets within the page
  localparam [3:0] WORD_TRIGGERS = 4'h8;
  localparam [3:0] WORD_ROB_DROP = 4'h9;

  // Triggers first, then drops
  wire [2*NUM_CH-1:0] events;
  reg [COUNT_W-1:0] count_reg[0:2*NUM_CH-1];
  reg [2*NUM_CH-1:0] low_full_reg;
  reg [2*NUM_CH-1:0] high_full_reg;
  integer index;

  assign events = {rob_drop, ch_trigger};

  // Saturating counts. Each count steps as two halves, and a flag per half
  // records that it is all ones, so that no path holds a full-width carry or
  // compare.
  always @(posedge clk) begin
    if (!rst_n) begin
      low_full_reg  <= {(2 * NUM_CH) {1'b0}};
      high_full_reg <= {(2 * NUM_CH) {1'b0}};
      for (index = 0; index < 2 * NUM_CH; index = index + 1) begin
        count_reg[index] <= {COUNT_W{1'b0}};
      end
    end else begin
      for (index = 0; index < 2 * NUM_CH; index = index + 1) begin
        if (events[index] && !(low_full_reg[index] && high_full_reg[index])) begin
          count_reg[index][LOW_W-1:0] <= count_reg[index][LOW_W-1:0] + LOW_ONE;
          low_full_reg[index] <= count_reg[index][LOW_W-1:0] == LOW_LAST;
          if (low_full_reg[index]) begin
            count_reg[index][COUNT_W-1:LOW_W] <= count_reg[index][COUNT_W-1:LOW_W] + HIGH_ONE;
            high_full_reg[index] <= count_reg[index][COUNT_W-1:LOW_W] == HIGH_LAST;
          end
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
