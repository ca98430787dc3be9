// Two-port RAM wrapper, one read port and one write port
//
// Arrays of up to 4,096 bits are built from flops, larger ones from columns of
// the platform's fakeregfile_64x64 (up to 64 words) or fakeregfile_128x64 (up
// to 128 words); any other shape stops elaboration. A read returns its word on
// rd_data in the next cycle, and rd_data holds until the next read. When a read
// and a write meet on one address in the same cycle, the read returns the old
// data. Addresses from DEPTH up are not allowed. A read there returns zero from
// flops and an undefined word from a macro.
module kp_ram_1r1w #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 64,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

  localparam FLOP_MAX_BITS = 4096;
  localparam ARRAY_BITS = DEPTH * WIDTH;
  localparam MACRO_WIDTH = 64;
  localparam SMALL_MACRO_DEPTH = 64;
  localparam LARGE_MACRO_DEPTH = 128;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam PADDED_W = COLUMNS * MACRO_WIDTH;

  genvar column;
  genvar entry;

  generate
    if (ADDR_W != $clog2(DEPTH)) begin : g_bad_addr_w
      // ADDR_W is derived and must not be overridden
      kp_ram_1r1w_addr_width_mismatch u_error ();

    end else if (ARRAY_BITS <= FLOP_MAX_BITS) begin : g_flops
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          mem_reg[wr_addr] <= wr_data;
        end
      end

      if (DEPTH == (1 << ADDR_W)) begin : g_read
        always @(posedge clk) begin
          if (rd_en) begin
            rd_data_reg <= mem_reg[rd_addr];
          end
        end

      end else begin : g_read_padded
        // Words past the end read as zero, so that every address gives a known
        // word in simulation and the netlist alike
        wire [WIDTH-1:0] padded_mem[0:(1<<ADDR_W)-1];

        for (entry = 0; entry < (1 << ADDR_W); entry = entry + 1) begin : g_entry
          if (entry < DEPTH) begin : g_held
            assign padded_mem[entry] = mem_reg[entry];
          end else begin : g_past_end
            assign padded_mem[entry] = {WIDTH{1'b0}};
          end
        end

        always @(posedge clk) begin
          if (rd_en) begin
            rd_data_reg <= padded_mem[rd_addr];
          end
        end
      end

      assign rd_data = rd_data_reg;

    end else if (DEPTH <= LARGE_MACRO_DEPTH) begin : g_macro
      localparam MACRO_ADDR_W = (DEPTH <= SMALL_MACRO_DEPTH) ? 6 : 7;

      wire [MACRO_ADDR_W-1:0] macro_rd_addr;
      wire [MACRO_ADDR_W-1:0] macro_wr_addr;
      wire [PADDED_W-1:0] padded_wr_data;
      wire [PADDED_W-1:0] padded_rd_data;
      wire [MACRO_WIDTH-1:0] write_mask;
      wire unused_rd_data;

      assign macro_rd_addr[ADDR_W-1:0] = rd_addr;
      assign macro_wr_addr[ADDR_W-1:0] = wr_addr;
      if (MACRO_ADDR_W > ADDR_W) begin : g_pad_addr
        assign macro_rd_addr[MACRO_ADDR_W-1:ADDR_W] = {(MACRO_ADDR_W - ADDR_W) {1'b0}};
        assign macro_wr_addr[MACRO_ADDR_W-1:ADDR_W] = {(MACRO_ADDR_W - ADDR_W) {1'b0}};
      end
      assign padded_wr_data[WIDTH-1:0] = wr_data;
      if (PADDED_W > WIDTH) begin : g_pad
        assign padded_wr_data[PADDED_W-1:WIDTH] = {(PADDED_W - WIDTH) {1'b0}};
      end
      assign write_mask = {MACRO_WIDTH{1'b1}};

      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        if (DEPTH <= SMALL_MACRO_DEPTH) begin : g_64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (rd_en),
              .raddr_in (macro_rd_addr),
              .rdata_out(padded_rd_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wen_in   (wr_en),
              .waddr_in (macro_wr_addr),
              .wdata_in (padded_wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (write_mask)
          );
        end else begin : g_128
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (rd_en),
              .raddr_in (macro_rd_addr),
              .rdata_out(padded_rd_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wen_in   (wr_en),
              .waddr_in (macro_wr_addr),
              .wdata_in (padded_wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (write_mask)
          );
        end
      end

      assign rd_data = padded_rd_data[WIDTH-1:0];
      assign unused_rd_data = ^padded_rd_data;

    end else begin : g_unsupported
      // No macro arrangement for this shape; add one before using it
      kp_ram_1r1w_shape_not_supported u_error ();
    end
  endgenerate

endmodule
