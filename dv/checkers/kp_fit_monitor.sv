// Features of every closing slot of the forest, handed to the top-level testbench
`include "kp_defs.vh"
module kp_fit_monitor #(
    parameter NUM_SLOTS = 32
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [                NUM_SLOTS-1:0] slot_close,
    input logic [   NUM_SLOTS*`KP_NUM_FEAT-1:0] slot_final,
    input logic [NUM_SLOTS*`KP_SLOT_FEAT_W-1:0] slot_feat
);

  // A testbench that does not collect the reports links the defaults of dv/common
  import "DPI-C" function void kp_fit_monitor_attach();
  import "DPI-C" function void kp_fit_monitor_close(
    input int slot,
    input bit [`KP_SLOT_FEAT_W-1:0] features,
    input int final_bits
  );

  initial kp_fit_monitor_attach();

  genvar s;
  generate
    for (s = 0; s < NUM_SLOTS; s++) begin : g_slot
      always @(posedge clk) begin
        if (rst_n && slot_close[s]) begin
          kp_fit_monitor_close(s, slot_feat[s*`KP_SLOT_FEAT_W+:`KP_SLOT_FEAT_W],
                               int'(slot_final[s*`KP_NUM_FEAT+:`KP_NUM_FEAT]));
        end
      end
    end
  endgenerate

endmodule

bind kp_tree kp_fit_monitor #(
    .NUM_SLOTS(NUM_SLOTS)
) u_kp_fit_monitor (
    .clk       (clk),
    .rst_n     (rst_n),
    .slot_close(slot_close),
    .slot_final(slot_final),
    .slot_feat (slot_feat)
);
