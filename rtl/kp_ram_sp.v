// One-port RAM wrapper
//
// Arrays of up to 4,096 bits are built from flops, larger ones from the
// platform's one-port macros. Up to 1,024 words we tile fakeram7_256x32,
// deeper arrays up to 2,048 words take columns of fakeram7_2048x39; any other
// shape stops elaboration. An enabled cycle reads the word at addr as it was
// before any write in that cycle, and rdata shows it from the next cycle until
// the next enabled cycle. Addresses from DEPTH up are not allowed, and a read
// there returns an undefined word.
module kp_ram_sp #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  localparam FLOP_MAX_BITS = 4096;
  localparam ARRAY_BITS = DEPTH * WIDTH;

  // Tiles of fakeram7_256x32
  localparam SHORT_DEPTH = 256;
  localparam SHORT_WIDTH = 32;
  localparam SHORT_ADDR_W = 8;
  localparam SHORT_MAX_DEPTH = 1024;
  localparam SHORT_ROWS = (DEPTH + SHORT_DEPTH - 1) / SHORT_DEPTH;
  localparam SHORT_COLUMNS = (WIDTH + SHORT_WIDTH - 1) / SHORT_WIDTH;

  // Columns of fakeram7_2048x39
  localparam TALL_DEPTH = 2048;
  localparam TALL_WIDTH = 39;
  localparam TALL_ADDR_W = 11;
  localparam TALL_COLUMNS = (WIDTH + TALL_WIDTH - 1) / TALL_WIDTH;

  genvar row;
  genvar column;

  generate
    if (ADDR_W != $clog2(DEPTH)) begin : g_bad_addr_w
      // ADDR_W is derived and must not be overridden
      kp_ram_sp_addr_width_mismatch u_error ();

    end else if (ARRAY_BITS <= FLOP_MAX_BITS) begin : g_flops
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem_reg[addr] <= wdata;
          end
          rdata_reg <= mem_reg[addr];
        end
      end

      assign rdata = rdata_reg;

    end else if (DEPTH <= SHORT_MAX_DEPTH) begin : g_short
      localparam ROW_W = (SHORT_ROWS > 1) ? $clog2(SHORT_ROWS) : 1;
      localparam PADDED_W = SHORT_COLUMNS * SHORT_WIDTH;

      wire [SHORT_ADDR_W-1:0] word_addr;
      wire [ROW_W-1:0] row_sel;
      wire [PADDED_W-1:0] padded_wdata;
      wire [SHORT_ROWS*PADDED_W-1:0] row_rdata;
      wire [PADDED_W-1:0] selected_rdata;
      wire unused_rdata;

      assign word_addr = addr[SHORT_ADDR_W-1:0];
      assign padded_wdata[WIDTH-1:0] = wdata;
      if (PADDED_W > WIDTH) begin : g_pad
        assign padded_wdata[PADDED_W-1:WIDTH] = {(PADDED_W - WIDTH) {1'b0}};
      end

      for (row = 0; row < SHORT_ROWS; row = row + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_INDEX = row;

        wire row_enable;

        assign row_enable = en && (row_sel == ROW_INDEX);

        for (column = 0; column < SHORT_COLUMNS; column = column + 1) begin : g_column
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(word_addr),
              .wd_in  (padded_wdata[column*SHORT_WIDTH+:SHORT_WIDTH]),
              .rd_out (row_rdata[row*PADDED_W+column*SHORT_WIDTH+:SHORT_WIDTH])
          );
        end
      end

      if (SHORT_ROWS > 1) begin : g_row_sel
        reg [ROW_W-1:0] row_sel_reg;
        reg [PADDED_W-1:0] row_data;
        integer read_row;

        assign row_sel = addr[ADDR_W-1:SHORT_ADDR_W];

        // Row of the last read, which picks the macros that hold rdata
        always @(posedge clk) begin
          if (en) begin
            row_sel_reg <= row_sel;
          end
        end

        // We pick the row by comparing each code rather than by an indexed
        // part select, so that a code past the last row (left by power-up or
        // by an address past DEPTH) reads row 0, never past row_rdata.
        always @* begin
          row_data = row_rdata[PADDED_W-1:0];
          for (read_row = 1; read_row < SHORT_ROWS; read_row = read_row + 1) begin
            if (row_sel_reg == read_row[ROW_W-1:0]) begin
              row_data = row_rdata[read_row*PADDED_W+:PADDED_W];
            end
          end
        end

        assign selected_rdata = row_data;

      end else begin : g_one_row
        // One row of macros holds every word, so no row is kept
        assign row_sel = 1'b0;
        assign selected_rdata = row_rdata;
      end

      assign rdata = selected_rdata[WIDTH-1:0];
      assign unused_rdata = ^selected_rdata;

    end else if (DEPTH <= TALL_DEPTH) begin : g_tall
      localparam PADDED_W = TALL_COLUMNS * TALL_WIDTH;

      wire [TALL_ADDR_W-1:0] word_addr;
      wire [PADDED_W-1:0] padded_wdata;
      wire [PADDED_W-1:0] padded_rdata;
      wire unused_rdata;

      // Shorter arrays take the tiles above, so the address is always full width
      assign word_addr = addr;
      assign padded_wdata[WIDTH-1:0] = wdata;
      if (PADDED_W > WIDTH) begin : g_pad
        assign padded_wdata[PADDED_W-1:WIDTH] = {(PADDED_W - WIDTH) {1'b0}};
      end

      for (column = 0; column < TALL_COLUMNS; column = column + 1) begin : g_column
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(word_addr),
            .wd_in  (padded_wdata[column*TALL_WIDTH+:TALL_WIDTH]),
            .rd_out (padded_rdata[column*TALL_WIDTH+:TALL_WIDTH])
        );
      end

      assign rdata = padded_rdata[WIDTH-1:0];
      assign unused_rdata = ^padded_rdata;

    end else begin : g_unsupported
      // No macro arrangement for this shape; add one before using it
      kp_ram_sp_shape_not_supported u_error ();
    end
  endgenerate

endmodule
