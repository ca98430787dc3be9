// Saturating bin counters in two banks of one-port memories
//
// A request reads its bin in the issue cycle, adds one two cycles later and
// writes the sum in the cycle after that. Requests are issued on even cycles
// only, so writes fall on odd cycles and no memory sees two accesses in one
// cycle. The request issued right after one to the same bin reads before that
// write lands, so it takes the written value instead of the memory's. The side
// port reads or clears the frozen bank while no request uses it.
`include "kp_defs.vh"

module kp_hist_rmw #(
    parameter NUM_RAMS  = 48,
    parameter RAM_IDX_W = 6,
    parameter COUNT_W   = 32
) (
    input wire clk,
    input wire rst_n,

    // Count requests
    input wire                      in_valid,
    input wire                      in_bank,
    input wire [     RAM_IDX_W-1:0] in_ram,
    input wire [`KP_HIST_BIN_W-1:0] in_addr,

    // Side port on one bank: a read returns side_rdata two cycles later
    input  wire                        side_bank,
    input  wire                        side_read,
    input  wire                        side_clear,
    input  wire [       RAM_IDX_W-1:0] side_ram,
    input  wire [  `KP_HIST_BIN_W-1:0] side_addr,
    output wire [`KP_HIST_COUNT_W-1:0] side_rdata
);

  localparam DATA_W = `KP_HIST_COUNT_W;
  localparam ADDR_W = `KP_HIST_BIN_W;
  localparam NUM_BANKS = 2;
  localparam NUM_SELECT = 1 << RAM_IDX_W;
  localparam KEY_W = 1 + RAM_IDX_W + ADDR_W;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam [COUNT_W-1:0] COUNT_ONE = 1;

  genvar bank;
  genvar ram;

  // Pipeline after the issue cycle
  reg                  read_valid_reg;
  reg  [    KEY_W-1:0] read_key_reg;
  reg                  sum_valid_reg;
  reg  [    KEY_W-1:0] sum_key_reg;
  reg  [  COUNT_W-1:0] stored_reg;
  reg                  forward_reg;
  reg  [  COUNT_W-1:0] forward_value_reg;
  reg                  write_valid_reg;
  reg  [    KEY_W-1:0] write_key_reg;
  reg  [   DATA_W-1:0] write_value_reg;

  wire [    KEY_W-1:0] in_key;
  wire                 write_bank;
  wire [RAM_IDX_W-1:0] write_ram;
  wire [   ADDR_W-1:0] write_addr;
  wire                 read_bank;
  wire [  COUNT_W-1:0] base;
  wire [  COUNT_W-1:0] count_next;
  wire [   DATA_W-1:0] count_wide;
  wire [   DATA_W-1:0] bank_rdata        [0:NUM_BANKS-1];

  // Side read
  reg                  side_valid_reg;
  reg                  side_bank_reg;
  reg  [   DATA_W-1:0] side_rdata_reg;

  assign in_key = {in_bank, in_ram, in_addr};
  assign {write_bank, write_ram, write_addr} = write_key_reg;
  assign read_bank = read_key_reg[KEY_W-1];

  // Memories
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
      wire                 side_here;
      wire [   ADDR_W-1:0] addr;
      wire [   DATA_W-1:0] wdata;
      wire [   DATA_W-1:0] rdata      [0:NUM_SELECT-1];
      reg  [RAM_IDX_W-1:0] select_reg;

      assign side_here = (side_read || side_clear) && (side_bank == bank);

      // Reads and writes of the pipeline fall on different cycles
      assign addr = side_here ? side_addr : write_valid_reg ? write_addr : in_addr;
      assign wdata = side_here ? {DATA_W{1'b0}} : write_value_reg;

      for (ram = 0; ram < NUM_RAMS; ram = ram + 1) begin : g_ram
        wire read_here;
        wire write_here;
        wire enable;
        wire write_enable;

        assign read_here = in_valid && (in_bank == bank) && (in_ram == ram);
        assign write_here = write_valid_reg && (write_bank == bank) && (write_ram == ram);
        assign enable = side_here ? (side_clear || (side_ram == ram)) : (read_here || write_here);
        assign write_enable = side_here ? side_clear : write_here;

        kp_ram_sp #(
            .DEPTH(`KP_HIST_BINS),
            .WIDTH(DATA_W)
        ) u_ram (
            .clk  (clk),
            .en   (enable),
            .we   (write_enable),
            .addr (addr),
            .wdata(wdata),
            .rdata(rdata[ram])
        );
      end

      // Unused select codes read zero, so the mux has no undefined inputs
      for (ram = NUM_RAMS; ram < NUM_SELECT; ram = ram + 1) begin : g_none
        assign rdata[ram] = {DATA_W{1'b0}};
      end

      // Memory whose read data the next cycle wants
      always @(posedge clk) begin
        if (in_valid && (in_bank == bank)) begin
          select_reg <= in_ram;
        end else if (side_read && (side_bank == bank)) begin
          select_reg <= side_ram;
        end
      end

      assign bank_rdata[bank] = rdata[select_reg];
    end
  endgenerate

  // Read, forward, add and write
  assign base = forward_reg ? forward_value_reg : stored_reg;
  assign count_next = (base == COUNT_MAX) ? COUNT_MAX : base + COUNT_ONE;

  generate
    if (COUNT_W < DATA_W) begin : g_narrow
      assign count_wide = {{(DATA_W - COUNT_W) {1'b0}}, count_next};
    end else begin : g_full
      assign count_wide = count_next;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg  <= 1'b0;
      sum_valid_reg   <= 1'b0;
      write_valid_reg <= 1'b0;
    end else begin
      read_valid_reg  <= in_valid;
      sum_valid_reg   <= read_valid_reg;
      write_valid_reg <= sum_valid_reg;
    end
  end

  always @(posedge clk) begin
    read_key_reg      <= in_key;
    sum_key_reg       <= read_key_reg;
    stored_reg        <= bank_rdata[read_bank][COUNT_W-1:0];
    forward_reg       <= write_valid_reg && (write_key_reg == read_key_reg);
    forward_value_reg <= write_value_reg[COUNT_W-1:0];
    write_key_reg     <= sum_key_reg;
    write_value_reg   <= count_wide;
  end

  // Side read data
  always @(posedge clk) begin
    if (!rst_n) begin
      side_valid_reg <= 1'b0;
    end else begin
      side_valid_reg <= side_read;
    end
  end

  always @(posedge clk) begin
    side_bank_reg <= side_bank;
    if (side_valid_reg) begin
      side_rdata_reg <= bank_rdata[side_bank_reg];
    end
  end

  assign side_rdata = side_rdata_reg;

endmodule
