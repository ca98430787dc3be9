// Energy spectra and PSD map of the retired records
//
// We watch the record stream and never hold it. A counted record gets its
// spectrum bin from the channel's shift, waits at most one cycle for an even
// cycle, and is counted in the live bank; its map bin follows 28 cycles later,
// after the ratio search. A snapshot swaps the live and frozen banks between
// two records, and the host reads or clears the frozen bank through the side
// ports once the records of the old live bank have drained.
`include "kp_defs.vh"

module kp_hist #(
    parameter ENABLE_PSD_MAP = 1,
    parameter COUNT_W        = `KP_HIST_COUNT_W
) (
    input wire clk,
    input wire rst_n,

    // Record stream, observed only
    input wire                 s_rec_valid,
    input wire                 s_rec_ready,
    input wire [`KP_REC_W-1:0] s_rec_data,

    // Register port
    input  wire                      s_reg_valid,
    input  wire                      s_reg_write,
    input  wire [`KP_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [              31:0] s_reg_wdata,
    output wire                      s_reg_ready,
    output wire [              31:0] s_reg_rdata,
    output wire                      s_reg_error,

    // A clear finished
    output wire cleared
);

  localparam NUM_CH = `KP_NUM_CH;
  localparam CH_W = `KP_CH_IDX_W;
  localparam BIN_W = `KP_HIST_BIN_W;
  localparam SPECTRUM_W = `KP_HIST_SPECTRUM_W;
  localparam SHIFT_W = `KP_HIST_SHIFT_W;
  localparam ENERGY_W = `KP_PSD_ENERGY_W;
  localparam RATIO_W = `KP_PSD_RATIO_W;
  localparam PIECE_W = `KP_PSD_PIECE_W;
  localparam BOUND_W = `KP_PSD_BOUNDARY_W;
  localparam SEQ_W = `KP_REC_SEQ_W;
  localparam FEAT_W = 32;
  localparam MAP_KEY_W = 1 + ENERGY_W;
  localparam [BIN_W-1:0] BIN_LAST = {BIN_W{1'b1}};

  // Records of the old live bank reach it within 35 cycles of a snapshot, and a
  // search stops reading its boundary bank 22 cycles after the handover.
  localparam DRAIN_CYCLES = 40;
  localparam HOLD_CYCLES = 32;
  localparam WAIT_W = 6;

  // Register pages
  localparam [`KP_REG_ADDR_W-1:0] CTRL_BASE = `KP_ADDR_HIST_CTRL;
  localparam [`KP_REG_ADDR_W-1:0] BOUNDARY_BASE = `KP_ADDR_BOUNDARY;
  localparam [`KP_REG_ADDR_W-1:0] TREE_BASE = `KP_ADDR_TREE;
  localparam [11:0] CTRL_PAGE = 12'h080;
  localparam [11:0] PSD_PAGE = 12'h0C4;
  localparam [9:0] BOUNDARY_TABLE = 10'h030;
  localparam [5:0] WORD_HIST_CTRL = 6'h00;
  localparam [5:0] WORD_HIST_STATUS = 6'h01;
  localparam [5:0] WORD_SNAP_SEQUENCE = 6'h02;
  localparam [5:0] WORD_PSD_CTRL = 6'h00;
  localparam [5:0] WORD_PSD_STATUS = 6'h01;
  localparam [5:0] WORD_SWAP_SEQUENCE = 6'h02;
  localparam [1:0] COMMAND_REFUSED = 2'd3;

  // Register access states
  localparam [1:0] ACCESS_IDLE = 2'd0;
  localparam [1:0] ACCESS_DECODE = 2'd1;
  localparam [1:0] ACCESS_LATCH = 2'd2;
  localparam [1:0] ACCESS_DONE = 2'd3;

  integer                          c;

  // Configuration and bank state
  reg         [       SHIFT_W-1:0] shift_reg            [0:NUM_CH-1];
  reg                              live_bank_reg;
  reg                              psd_bank_reg;
  reg         [         SEQ_W-1:0] next_sequence_reg;
  reg         [         SEQ_W-1:0] snap_sequence_reg;
  reg         [         SEQ_W-1:0] swap_sequence_reg;
  reg         [        WAIT_W-1:0] drain_reg;
  reg         [        WAIT_W-1:0] hold_reg             [       0:1];
  reg                              clearing_reg;
  reg         [         BIN_W-1:0] clear_addr_reg;
  reg                              phase_reg;

  // Record capture
  reg                              capture_valid_reg;
  reg         [        FEAT_W-1:0] capture_total_reg;
  reg         [        FEAT_W-1:0] capture_tail_reg;
  reg         [    SPECTRUM_W-1:0] capture_spectrum_reg;
  reg         [       SHIFT_W-1:0] capture_shift_reg;
  reg                              capture_bank_reg;
  reg                              capture_psd_bank_reg;

  // Binned record, waiting for an even cycle
  reg                              pending_valid_reg;
  reg         [        FEAT_W-1:0] pending_total_reg;
  reg         [        FEAT_W-1:0] pending_tail_reg;
  reg         [    SPECTRUM_W-1:0] pending_spectrum_reg;
  reg         [         BIN_W-1:0] pending_bin_reg;
  reg                              pending_bank_reg;
  reg                              pending_psd_bank_reg;

  // Register access
  reg         [               1:0] access_state_reg;
  reg                              access_write_reg;
  reg         [`KP_REG_ADDR_W-1:0] access_addr_reg;
  reg         [              31:0] access_wdata_reg;
  reg         [              31:0] access_rdata_reg;
  reg                              access_error_reg;
  reg                              access_window_reg;
  reg                              access_map_reg;
  reg                              do_snapshot_reg;
  reg                              do_clear_reg;
  reg                              do_swap_reg;
  reg                              do_shift_reg;
  reg                              do_boundary_reg;

  wire                             handover;
  wire        [   `KP_CLASS_W-1:0] record_class;
  wire        [          CH_W-1:0] record_channel;
  wire                             record_counted;
  wire        [         SEQ_W-1:0] record_next_sequence;
  wire        [         SEQ_W-1:0] sequence_now;
  wire signed [        FEAT_W-1:0] shifted_total;
  wire        [         BIN_W-1:0] bin;
  wire                             issue;

  assign handover = s_rec_valid && s_rec_ready;
  assign record_class = s_rec_data[`KP_REC_CLASS_LSB+:`KP_CLASS_W];
  assign record_channel = s_rec_data[`KP_REC_CH_LSB+:CH_W];
  assign record_counted = handover && (record_class != `KP_CLASS_REJECT) &&
      !s_rec_data[`KP_REC_VETO];
  assign record_next_sequence = s_rec_data[`KP_REC_SEQ_LSB+:SEQ_W] + 1'b1;

  // Sequence number of the next record, counting one handed over this cycle
  assign sequence_now = handover ? record_next_sequence : next_sequence_reg;

  // Capture
  always @(posedge clk) begin
    if (!rst_n) begin
      capture_valid_reg <= 1'b0;
      next_sequence_reg <= {SEQ_W{1'b0}};
    end else begin
      capture_valid_reg <= record_counted;
      if (handover) begin
        next_sequence_reg <= record_next_sequence;
      end
    end
  end

  always @(posedge clk) begin
    if (record_counted) begin
      capture_total_reg <= s_rec_data[`KP_REC_TOTAL_LSB+:FEAT_W];
      capture_tail_reg <= s_rec_data[`KP_REC_TAIL_LSB+:FEAT_W];
      capture_spectrum_reg <= {1'b0, record_channel, 1'b0} + {2'b00, record_channel} +
          {4'd0, record_class};
      capture_shift_reg <= shift_reg[record_channel];
      capture_bank_reg <= live_bank_reg;
      capture_psd_bank_reg <= psd_bank_reg;
    end
  end

  // Spectrum bin: shift, then clamp to the last bin
  assign shifted_total = $signed(capture_total_reg) >>> capture_shift_reg;
  assign bin = shifted_total[FEAT_W-1] ? {BIN_W{1'b0}} :
      (|shifted_total[FEAT_W-2:BIN_W]) ? BIN_LAST : shifted_total[BIN_W-1:0];

  // Issue on even cycles only; records are two cycles apart, so one waits at most a cycle
  assign issue = pending_valid_reg && !phase_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= 1'b0;
      pending_valid_reg <= 1'b0;
    end else begin
      phase_reg <= !phase_reg;
      pending_valid_reg <= capture_valid_reg || (pending_valid_reg && !issue);
    end
  end

  always @(posedge clk) begin
    if (capture_valid_reg) begin
      pending_total_reg <= capture_total_reg;
      pending_tail_reg <= capture_tail_reg;
      pending_spectrum_reg <= capture_spectrum_reg;
      pending_bin_reg <= bin;
      pending_bank_reg <= capture_bank_reg;
      pending_psd_bank_reg <= capture_psd_bank_reg;
    end
  end

  // Register decode
  wire [       11:0] access_page;
  wire [        5:0] access_word;
  wire               in_ctrl_region;
  wire               in_boundary_region;
  wire               in_ctrl_page;
  wire               in_psd_page;
  wire               in_boundary_table;
  wire               in_window;
  wire               in_map;
  wire               boundary_bank;
  wire [RATIO_W-1:0] boundary_index;
  wire               boundary_last;
  wire [        1:0] command;
  wire               clear_request;
  wire               boundary_write;
  wire               access_wait;
  wire               window_read_ok;
  wire               map_built;
  wire [        1:0] held;
  wire [BOUND_W-1:0] boundary_rdata;
  reg  [       31:0] decode_rdata;
  reg                decode_error;

  assign map_built = (ENABLE_PSD_MAP != 0);
  assign access_page = access_addr_reg[`KP_REG_ADDR_W-1:8];
  assign access_word = access_addr_reg[7:2];
  assign in_ctrl_region = (access_addr_reg >= CTRL_BASE) && (access_addr_reg < BOUNDARY_BASE);
  assign in_boundary_region = (access_addr_reg >= BOUNDARY_BASE) && (access_addr_reg < TREE_BASE);
  assign in_ctrl_page = (access_page == CTRL_PAGE);
  assign in_psd_page = (access_page == PSD_PAGE);
  assign in_boundary_table = (access_addr_reg[`KP_REG_ADDR_W-1:10] == BOUNDARY_TABLE);
  assign in_window = access_addr_reg[`KP_REG_ADDR_W-1];
  assign in_map = (access_addr_reg[`KP_REG_ADDR_W-1:17] == 3'b111);
  assign boundary_bank = access_addr_reg[9];
  assign boundary_index = access_addr_reg[8:2];
  assign boundary_last = (boundary_index == {RATIO_W{1'b1}});
  assign command = access_wdata_reg[1:0];

  assign clear_request = access_write_reg && in_ctrl_page && (access_word == WORD_HIST_CTRL) &&
      (command == `KP_HIST_CMD_CLEAR);
  assign boundary_write = map_built && access_write_reg && in_boundary_table && !boundary_last;

  // Window reads and clears wait for the old live bank to drain, and a
  // boundary write for the searches that still use its bank
  assign access_wait = (access_state_reg == ACCESS_DECODE) && (
      ((in_window || clear_request) && (drain_reg != {WAIT_W{1'b0}})) ||
      (boundary_write && (boundary_bank != psd_bank_reg) &&
       (hold_reg[boundary_bank] != {WAIT_W{1'b0}})));

  assign window_read_ok = in_window && !access_write_reg && (map_built || !in_map) && !clearing_reg;

  always @(*) begin
    decode_rdata = 32'd0;
    decode_error = 1'b0;
    if (in_window) begin
      decode_error = !window_read_ok;
    end else if (in_ctrl_region) begin
      if (!in_ctrl_page) begin
        decode_error = 1'b1;
      end else if (access_write_reg) begin
        if (access_word == WORD_HIST_CTRL) begin
          decode_error = (command == COMMAND_REFUSED) || ((command != 2'd0) && clearing_reg);
        end
      end else if (access_word == WORD_HIST_STATUS) begin
        decode_rdata = {30'd0, clearing_reg, live_bank_reg};
      end else if (access_word == WORD_SNAP_SEQUENCE) begin
        decode_rdata = {{(32 - SEQ_W) {1'b0}}, snap_sequence_reg};
      end else if (access_word[5:4] == 2'b01) begin
        decode_rdata = {{(32 - SHIFT_W) {1'b0}}, shift_reg[access_word[CH_W-1:0]]};
      end
    end else if (in_boundary_region) begin
      if (!map_built || !(in_boundary_table || in_psd_page)) begin
        decode_error = 1'b1;
      end else if (in_boundary_table) begin
        if (boundary_write) begin
          decode_error = (boundary_bank == psd_bank_reg);
        end else if (!access_write_reg && !boundary_last) begin
          decode_rdata = {{(32 - BOUND_W) {1'b0}}, boundary_rdata};
        end
      end else if (!access_write_reg) begin
        if (access_word == WORD_PSD_STATUS) begin
          decode_rdata = {29'd0, held, psd_bank_reg};
        end else if (access_word == WORD_SWAP_SEQUENCE) begin
          decode_rdata = {{(32 - SEQ_W) {1'b0}}, swap_sequence_reg};
        end
      end
    end else begin
      decode_error = 1'b1;
    end
  end

  // Register access: capture, decide, read the window, then complete
  wire decide;

  assign decide = (access_state_reg == ACCESS_DECODE) && !access_wait;

  always @(posedge clk) begin
    if (!rst_n) begin
      access_state_reg <= ACCESS_IDLE;
      access_write_reg <= 1'b0;
      access_addr_reg <= {`KP_REG_ADDR_W{1'b0}};
      access_wdata_reg <= 32'd0;
      access_rdata_reg <= 32'd0;
      access_error_reg <= 1'b0;
      access_window_reg <= 1'b0;
      access_map_reg <= 1'b0;
      do_snapshot_reg <= 1'b0;
      do_clear_reg <= 1'b0;
      do_swap_reg <= 1'b0;
      do_shift_reg <= 1'b0;
      do_boundary_reg <= 1'b0;
    end else begin
      do_snapshot_reg <= 1'b0;
      do_clear_reg <= 1'b0;
      do_swap_reg <= 1'b0;
      do_shift_reg <= 1'b0;
      do_boundary_reg <= 1'b0;
      case (access_state_reg)
        ACCESS_IDLE: begin
          if (s_reg_valid) begin
            access_state_reg <= ACCESS_DECODE;
            access_write_reg <= s_reg_write;
            access_addr_reg  <= s_reg_addr;
            access_wdata_reg <= s_reg_wdata;
          end
        end
        ACCESS_DECODE: begin
          if (decide) begin
            access_state_reg <= in_window ? ACCESS_LATCH : ACCESS_DONE;
            access_rdata_reg <= decode_rdata;
            access_error_reg <= decode_error;
            access_window_reg <= window_read_ok;
            access_map_reg <= in_map;
            if (!decode_error && access_write_reg) begin
              do_snapshot_reg <= in_ctrl_page && (access_word == WORD_HIST_CTRL) &&
                  (command == `KP_HIST_CMD_SNAPSHOT);
              do_clear_reg <= clear_request;
              do_swap_reg <= in_psd_page && (access_word == WORD_PSD_CTRL) && access_wdata_reg[0];
              do_shift_reg <= in_ctrl_page && (access_word[5:4] == 2'b01);
              do_boundary_reg <= boundary_write;
            end
          end
        end
        ACCESS_LATCH: access_state_reg <= ACCESS_DONE;
        default: access_state_reg <= ACCESS_IDLE;
      endcase
    end
  end

  // Commands and writes take effect at the edge that completes them
  wire complete;

  assign complete = (access_state_reg == ACCESS_DONE);

  always @(posedge clk) begin
    if (!rst_n) begin
      live_bank_reg <= 1'b0;
      psd_bank_reg <= 1'b0;
      snap_sequence_reg <= {SEQ_W{1'b0}};
      swap_sequence_reg <= {SEQ_W{1'b0}};
      for (c = 0; c < NUM_CH; c = c + 1) begin
        shift_reg[c] <= {SHIFT_W{1'b0}};
      end
    end else if (complete) begin
      if (do_snapshot_reg) begin
        live_bank_reg <= !live_bank_reg;
        snap_sequence_reg <= sequence_now;
      end
      if (do_swap_reg) begin
        psd_bank_reg <= !psd_bank_reg;
        swap_sequence_reg <= sequence_now;
      end
      if (do_shift_reg) begin
        shift_reg[access_word[CH_W-1:0]] <= access_wdata_reg[SHIFT_W-1:0];
      end
    end
  end

  // Drain after a snapshot, boundary bank holds, and the clear
  wire clear_last;

  assign clear_last = clearing_reg && (clear_addr_reg == BIN_LAST);

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_reg <= {WAIT_W{1'b0}};
      hold_reg[0] <= {WAIT_W{1'b0}};
      hold_reg[1] <= {WAIT_W{1'b0}};
      clearing_reg <= 1'b0;
      clear_addr_reg <= {BIN_W{1'b0}};
    end else begin
      if (complete && do_snapshot_reg) begin
        drain_reg <= DRAIN_CYCLES[WAIT_W-1:0];
      end else if (drain_reg != {WAIT_W{1'b0}}) begin
        drain_reg <= drain_reg - 1'b1;
      end
      if (map_built && capture_valid_reg && !capture_psd_bank_reg) begin
        hold_reg[0] <= HOLD_CYCLES[WAIT_W-1:0];
      end else if (hold_reg[0] != {WAIT_W{1'b0}}) begin
        hold_reg[0] <= hold_reg[0] - 1'b1;
      end
      if (map_built && capture_valid_reg && capture_psd_bank_reg) begin
        hold_reg[1] <= HOLD_CYCLES[WAIT_W-1:0];
      end else if (hold_reg[1] != {WAIT_W{1'b0}}) begin
        hold_reg[1] <= hold_reg[1] - 1'b1;
      end
      if (complete && do_clear_reg) begin
        clearing_reg   <= 1'b1;
        clear_addr_reg <= {BIN_W{1'b0}};
      end else if (clearing_reg) begin
        clearing_reg   <= !clear_last;
        clear_addr_reg <= clear_addr_reg + 1'b1;
      end
    end
  end

  assign held = {hold_reg[1] != {WAIT_W{1'b0}}, hold_reg[0] != {WAIT_W{1'b0}}};
  assign cleared = clear_last;

  // Frozen-bank side port
  wire             side_bank;
  wire             side_read;
  wire [BIN_W-1:0] side_addr;
  wire [     31:0] spectrum_rdata;
  wire [     31:0] map_rdata;

  assign side_bank = !live_bank_reg;
  assign side_read = decide && window_read_ok;
  assign side_addr = clearing_reg ? clear_addr_reg : access_addr_reg[BIN_W+1:2];

  // Spectra
  kp_hist_rmw #(
      .NUM_RAMS (`KP_HIST_SPECTRA),
      .RAM_IDX_W(SPECTRUM_W),
      .COUNT_W  (COUNT_W)
  ) u_spectra (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (issue),
      .in_bank   (pending_bank_reg),
      .in_ram    (pending_spectrum_reg),
      .in_addr   (pending_bin_reg),
      .side_bank (side_bank),
      .side_read (side_read && !in_map),
      .side_clear(clearing_reg),
      .side_ram  (access_addr_reg[BIN_W+2+:SPECTRUM_W]),
      .side_addr (side_addr),
      .side_rdata(spectrum_rdata)
  );

  // PSD map: ratio search, then the map pieces
  generate
    if (ENABLE_PSD_MAP != 0) begin : g_map
      wire                 found_valid;
      wire [  RATIO_W-1:0] found_ratio;
      wire [MAP_KEY_W-1:0] found_key;
      wire                 found_bank;
      wire [ ENERGY_W-1:0] found_energy;

      kp_hist_search #(
          .KEY_W(MAP_KEY_W)
      ) u_search (
          .clk        (clk),
          .rst_n      (rst_n),
          .in_valid   (issue),
          .in_bank    (pending_psd_bank_reg),
          .in_total   (pending_total_reg),
          .in_tail    (pending_tail_reg),
          .in_key     ({pending_bank_reg, pending_bin_reg[BIN_W-1:BIN_W-ENERGY_W]}),
          .out_valid  (found_valid),
          .out_ratio  (found_ratio),
          .out_key    (found_key),
          .write_en   (complete && do_boundary_reg),
          .write_bank (boundary_bank),
          .write_index(boundary_index),
          .write_data (access_wdata_reg[BOUND_W-1:0]),
          .read_bank  (boundary_bank),
          .read_index (boundary_index),
          .read_data  (boundary_rdata)
      );

      assign {found_bank, found_energy} = found_key;

      kp_hist_rmw #(
          .NUM_RAMS (`KP_PSD_PIECES),
          .RAM_IDX_W(PIECE_W),
          .COUNT_W  (COUNT_W)
      ) u_map (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_valid  (found_valid),
          .in_bank   (found_bank),
          .in_ram    (found_energy[ENERGY_W-1:ENERGY_W-PIECE_W]),
          .in_addr   ({found_energy[ENERGY_W-PIECE_W-1:0], found_ratio}),
          .side_bank (side_bank),
          .side_read (side_read && in_map),
          .side_clear(clearing_reg),
          .side_ram  (access_addr_reg[BIN_W+2+:PIECE_W]),
          .side_addr (side_addr),
          .side_rdata(map_rdata)
      );
    end else begin : g_no_map
      wire unused_search;

      assign unused_search = ^{pending_total_reg, pending_tail_reg, pending_psd_bank_reg,
          do_boundary_reg};
      assign boundary_rdata = {BOUND_W{1'b0}};
      assign map_rdata = 32'd0;
    end
  endgenerate

  // Fields of the record that no histogram uses, and the upper write data
  wire unused_fields;

  assign unused_fields = ^{s_rec_data, access_wdata_reg};

  // Response
  assign s_reg_ready = rst_n && complete;
  assign s_reg_rdata = !access_window_reg ? access_rdata_reg :
      access_map_reg ? map_rdata : spectrum_rdata;
  assign s_reg_error = rst_n && complete && access_error_reg;

endmodule
