// Decision forest: two table banks and four barrel evaluators
`include "kp_defs.vh"

module kp_tree (
    input  wire                                   clk,
    input  wire                                   rst_n,

    // Slot events
    input  wire [`KP_NUM_SLOTS-1:0]               slot_trigger,
    input  wire [`KP_NUM_SLOTS-1:0]               slot_close,
    input  wire [`KP_NUM_SLOTS-1:0]               slot_cancel,
    input  wire [`KP_NUM_SLOTS-1:0]               slot_release,
    input  wire [`KP_NUM_SLOTS*`KP_NUM_FEAT-1:0]  slot_final,
    input  wire [`KP_NUM_SLOTS*`KP_SLOT_FEAT_W-1:0] slot_feat,

    // Results, held from done until release
    output wire [`KP_NUM_SLOTS-1:0]               tree_done,
    output wire [`KP_NUM_SLOTS*`KP_CLASS_W-1:0]   tree_class,
    output wire [`KP_NUM_SLOTS*2-1:0]             tree_reason,
    output wire [`KP_NUM_SLOTS-1:0]               tree_bank,
    output wire                                   table_fault,

    // Register port
    input  wire                                   s_reg_valid,
    input  wire                                   s_reg_write,
    input  wire [`KP_REG_ADDR_W-1:0]              s_reg_addr,
    input  wire [31:0]                            s_reg_wdata,
    output wire                                   s_reg_ready,
    output wire [31:0]                            s_reg_rdata,
    output wire                                   s_reg_error
);

  // Port skeleton, to be replaced by the forest design
  assign tree_done   = {`KP_NUM_SLOTS{1'b0}};
  assign tree_class  = {`KP_NUM_SLOTS*`KP_CLASS_W{1'b0}};
  assign tree_reason = {`KP_NUM_SLOTS*2{1'b0}};
  assign tree_bank   = {`KP_NUM_SLOTS{1'b0}};
  assign table_fault = 1'b0;
  assign s_reg_ready = s_reg_valid;
  assign s_reg_rdata = 32'd0;
  assign s_reg_error = 1'b1;

endmodule
