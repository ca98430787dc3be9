// Tree table banks: register port, load rules and bank state
//
// Every access takes at least one wait state. The access is captured first,
// node reads then wait for a free read cycle of the evaluator that holds the
// tree, and the response cycle returns a read as held before the edge that
// completes it and applies a write at that edge.
// Refusals that depend on the held banks are decided in that response cycle,
// so that a slot released meanwhile no longer blocks the write. With the fit,
// fit accesses, VALIDATE and CLEAR first wait out a CLEAR walk, and weight
// reads then wait for the channel.
`include "kp_defs.vh"

module kp_tree_table #(
    parameter NUM_EVAL     = 4,
    parameter TABLE_ADDR_W = 7,
    parameter TREE_COUNT_W = 4,
    parameter ENABLE_FIT   = 1,
    parameter NUM_CH       = `KP_NUM_CH
) (
    input wire clk,
    input wire rst_n,

    // Register port
    input  wire                      s_reg_valid,
    input  wire                      s_reg_write,
    input  wire [`KP_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [              31:0] s_reg_wdata,
    output wire                      s_reg_ready,
    output wire [              31:0] s_reg_rdata,
    output wire                      s_reg_error,

    // Bank state
    input  wire [               1:0] bank_held,
    output wire                      active_bank,
    output wire [               1:0] bank_valid,
    output wire [2*TREE_COUNT_W-1:0] bank_trees,
    output wire [              31:0] bank_neutron_thr,
    output wire [              31:0] bank_gamma_thr,
    input  wire [               2:0] fault_count,

    // Table memories of the evaluators
    output wire [           NUM_EVAL-1:0] table_wr_en,
    output wire [       TABLE_ADDR_W-1:0] table_wr_addr,
    output wire [         `KP_NODE_W-1:0] table_wr_data,
    output wire [           NUM_EVAL-1:0] host_rd_req,
    output wire [       TABLE_ADDR_W-1:0] host_rd_addr,
    input  wire [           NUM_EVAL-1:0] host_rd_grant,
    input  wire [NUM_EVAL*`KP_NODE_W-1:0] table_rd_data,

    // Fit settings and weight memories of the channels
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

  localparam NUM_TREES = 2 * NUM_EVAL;
  localparam EVAL_W = $clog2(NUM_EVAL);
  localparam NODE_W = `KP_TREE_NODE_IDX_W;
  localparam NODES = 1 << NODE_W;
  localparam MASK_W = NUM_TREES * NODES;
  localparam CHILD_W = `KP_NODE_CHILD_W;
  localparam [NODE_W-1:0] LAST_NODE = `KP_TREE_NODES - 1;
  localparam [TREE_COUNT_W-1:0] MAX_TREES = NUM_TREES;
  localparam [`KP_FEAT_IDX_W-1:0] LAST_FEATURE = `KP_NUM_FEAT - 1;

  // Port states
  localparam [2:0] PORT_IDLE = 3'd0;
  localparam [2:0] PORT_READ = 3'd1;
  localparam [2:0] PORT_DATA = 3'd2;
  localparam [2:0] PORT_RESPOND = 3'd3;
  localparam [2:0] PORT_WALK = 3'd4;
  localparam [2:0] PORT_WEIGHT = 3'd5;

  // Register kinds
  localparam [3:0] REG_NONE = 4'd0;
  localparam [3:0] REG_BAD = 4'd1;
  localparam [3:0] REG_NODE_LOW = 4'd2;
  localparam [3:0] REG_NODE_HIGH = 4'd3;
  localparam [3:0] REG_CTRL = 4'd4;
  localparam [3:0] REG_STATUS = 4'd5;
  localparam [3:0] REG_FAULTS = 4'd6;
  localparam [3:0] REG_TREES = 4'd7;
  localparam [3:0] REG_NEUTRON = 4'd8;
  localparam [3:0] REG_GAMMA = 4'd9;
  localparam [3:0] REG_WEIGHT = 4'd10;
  localparam [3:0] REG_WEIGHT_ALL = 4'd11;
  localparam [3:0] REG_SETTING = 4'd12;
  localparam [3:0] REG_SETTING_ALL = 4'd13;

  // Commands
  localparam [1:0] CMD_SWAP = 2'd1;
  localparam [1:0] CMD_VALIDATE = 2'd2;
  localparam [1:0] CMD_CLEAR = 2'd3;

  integer t;

  reg [2:0] port_state_reg;
  reg [3:0] access_kind_reg;
  reg access_write_reg;
  reg access_bank_reg;
  reg [2:0] access_tree_reg;
  reg [NODE_W-1:0] access_node_reg;
  reg [31:0] access_wdata_reg;
  reg [31:0] rdata_reg;
  reg read_error_reg;

  reg active_reg;
  reg [1:0] valid_reg;
  reg [1:0] failed_reg;
  reg [2*MASK_W-1:0] written_reg;
  reg [2*MASK_W-1:0] referenced_reg;
  reg [2*TREE_COUNT_W-1:0] trees_reg;
  reg [31:0] neutron_reg;
  reg [31:0] gamma_reg;
  reg [31:0] faults_reg;
  reg [31:0] low_word_reg;

  // Address decode
  wire [11:0] offset;
  wire [3:0] page;
  reg [3:0] decoded_kind;
  reg decoded_bank;
  wire fit_region;

  assign offset = s_reg_addr[11:0];
  assign page = s_reg_addr[15:12];
  assign fit_region = (ENABLE_FIT != 0) && (s_reg_addr[19:17] == 3'b001);

  always @(*) begin
    decoded_kind = REG_BAD;
    decoded_bank = 1'b0;
    if (s_reg_addr[19:16] == 4'h1 && (page == 4'h0 || page == 4'h1)) begin
      decoded_bank = page[0];
      if (offset[11]) begin
        decoded_kind = REG_NONE;
      end else begin
        decoded_kind = offset[2] ? REG_NODE_HIGH : REG_NODE_LOW;
      end
    end else if (s_reg_addr[19:16] == 4'h1 && page == 4'h2) begin
      decoded_bank = offset[5];
      case (offset)
        12'h000: decoded_kind = REG_CTRL;
        12'h004: decoded_kind = REG_STATUS;
        12'h008: decoded_kind = REG_FAULTS;
        12'h010, 12'h020: decoded_kind = REG_TREES;
        12'h014, 12'h024: decoded_kind = REG_NEUTRON;
        12'h018, 12'h028: decoded_kind = REG_GAMMA;
        default: decoded_kind = REG_NONE;
      endcase
    end else if (fit_region && !s_reg_addr[16]) begin
      decoded_kind = REG_WEIGHT;
      decoded_bank = s_reg_addr[15];
    end else if (fit_region && page[3:1] == 3'd0 && !offset[11]) begin
      decoded_kind = REG_WEIGHT_ALL;
      decoded_bank = page[0];
    end else if (fit_region && page == 4'h2 && offset[11:9] == 3'd0) begin
      decoded_bank = offset[8];
      if (offset[7:6] == 2'd0) begin
        decoded_kind = REG_SETTING;
      end else if (offset[7:2] == 6'h10) begin
        decoded_kind = REG_SETTING_ALL;
      end
    end
  end

  // Node word checks
  wire [`KP_NODE_W-1:0] node_word;
  wire [CHILD_W-1:0] child_true;
  wire [CHILD_W-1:0] child_false;
  wire [1:0] node_type;
  wire node_is_leaf;
  wire true_is_node;
  wire false_is_node;
  wire node_refused;
  wire [`KP_FEAT_IDX_W-1:0] feature_x;
  wire [`KP_FEAT_IDX_W-1:0] feature_y;
  wire feature_refused;
  wire [NODES-1:0] node_children;
  wire unused_child_bits;

  assign node_word = {access_wdata_reg, low_word_reg};
  assign child_true = node_word[`KP_NODE_TRUE_LSB+:CHILD_W];
  assign child_false = node_word[`KP_NODE_FALSE_LSB+:CHILD_W];
  // A LEAF word has no node children and its FALSE field is not checked
  assign node_type = node_word[`KP_NODE_TYPE_LSB+:2];
  assign node_is_leaf = node_type == `KP_NODE_LEAF;
  assign true_is_node = child_true[CHILD_W-1:CHILD_W-2] == `KP_CHILD_NODE;
  assign false_is_node = ~node_is_leaf & (child_false[CHILD_W-1:CHILD_W-2] == `KP_CHILD_NODE);

  // A test names features up to the last one, and Y counts only for RATIO
  assign feature_x = {node_word[`KP_NODE_X3], node_word[`KP_NODE_X_LSB+:`KP_FEAT_IDX_W-1]};
  assign feature_y = {node_word[`KP_NODE_Y3], node_word[`KP_NODE_Y_LSB+:`KP_FEAT_IDX_W-1]};
  assign feature_refused = (((node_type == `KP_NODE_THRESHOLD) | (node_type == `KP_NODE_RATIO))
      & (feature_x > LAST_FEATURE)) | ((node_type == `KP_NODE_RATIO) & (feature_y > LAST_FEATURE));

  assign node_refused = (node_type == 2'd3) | feature_refused
      | (child_true[CHILD_W-1:CHILD_W-2] == 2'd3)
      | (~node_is_leaf & (child_false[CHILD_W-1:CHILD_W-2] == 2'd3))
      | (node_is_leaf & true_is_node)
      | (true_is_node & ((child_true[NODE_W-1:0] <= access_node_reg)
                       | (child_true[NODE_W-1:0] > LAST_NODE)))
      | (false_is_node & ((child_false[NODE_W-1:0] <= access_node_reg)
                        | (child_false[NODE_W-1:0] > LAST_NODE)));

  // Payload bits above a node index are ignored
  assign unused_child_bits = ^{child_true[7:NODE_W], child_false[7:NODE_W]};

  assign node_children = ({{(NODES - 1) {1'b0}}, true_is_node} << child_true[NODE_W-1:0])
      | ({{(NODES - 1) {1'b0}}, false_is_node} << child_false[NODE_W-1:0]);

  // Outcome of the access in the response cycle
  wire responding;
  wire completing;
  wire target_active;
  wire target_held;
  wire table_write;
  wire [TREE_COUNT_W-1:0] new_trees;
  reg table_refused;
  wire [1:0] command;
  wire command_bank;
  wire [TREE_COUNT_W-1:0] command_trees;
  wire [MASK_W-1:0] command_written;
  wire [MASK_W-1:0] command_referenced;
  reg tables_complete;
  reg command_refused;
  wire write_error;
  wire setting_kind;
  wire weight_kind;

  // Fit state
  wire setting_bad;
  wire [31:0] setting_rdata;
  wire [31:0] weight_rdata;
  wire weight_taken;
  wire [1:0] bank_fit;
  wire [1:0] bank_cleared;
  wire walk;
  wire walk_busy;

  assign setting_kind = (access_kind_reg == REG_SETTING) | (access_kind_reg == REG_SETTING_ALL);
  assign weight_kind = (access_kind_reg == REG_WEIGHT) | (access_kind_reg == REG_WEIGHT_ALL);

  assign responding = port_state_reg == PORT_RESPOND;
  assign completing = responding & s_reg_valid;
  assign target_active = access_bank_reg == active_reg;
  assign target_held = bank_held[access_bank_reg];
  assign table_write = access_write_reg & ((access_kind_reg == REG_NODE_LOW)
      | (access_kind_reg == REG_NODE_HIGH) | (access_kind_reg == REG_TREES)
      | (access_kind_reg == REG_NEUTRON) | (access_kind_reg == REG_GAMMA)
      | setting_kind | weight_kind);
  assign new_trees = access_wdata_reg[TREE_COUNT_W-1:0];

  always @(*) begin
    table_refused = target_active | target_held;
    case (access_kind_reg)
      REG_NODE_LOW: table_refused = table_refused | (access_node_reg == LAST_NODE + 1'b1);
      REG_NODE_HIGH:
      table_refused = table_refused | (access_node_reg == LAST_NODE + 1'b1) | node_refused;
      REG_TREES: table_refused = table_refused | (new_trees == 0) | (new_trees > MAX_TREES);
      REG_SETTING, REG_SETTING_ALL: table_refused = table_refused | setting_bad;
      default: ;
    endcase
  end

  assign command = access_wdata_reg[1:0];
  assign command_bank = command == CMD_SWAP ? ~active_reg : access_wdata_reg[4];
  assign command_trees = trees_reg[command_bank*TREE_COUNT_W+:TREE_COUNT_W];
  assign command_written = written_reg[command_bank*MASK_W+:MASK_W];
  assign command_referenced = referenced_reg[command_bank*MASK_W+:MASK_W];

  always @(*) begin
    tables_complete = (command_trees != 0) & ~failed_reg[command_bank];
    for (t = 0; t < NUM_TREES; t = t + 1) begin
      if (t < command_trees) begin
        tables_complete = tables_complete & command_written[t*NODES]
            & ~(|(command_referenced[t*NODES+:NODES] & ~command_written[t*NODES+:NODES]));
      end
    end
    case (command)
      CMD_SWAP: command_refused = ~valid_reg[command_bank];
      CMD_VALIDATE:
      command_refused = (command_bank == active_reg) | bank_held[command_bank] | ~tables_complete
          | (bank_fit[command_bank] & ~bank_cleared[command_bank]);
      CMD_CLEAR: command_refused = (command_bank == active_reg) | bank_held[command_bank];
      default: command_refused = 1'b0;
    endcase
  end

  assign write_error = (table_write & table_refused)
      | ((access_kind_reg == REG_CTRL) & command_refused) | (access_kind_reg == REG_BAD);

  // Port sequence
  wire [EVAL_W-1:0] access_eval;
  wire [TABLE_ADDR_W-1:0] access_table_addr;
  wire node_page;
  wire node_locked;
  wire node_read;
  wire decoded_fit;
  wire walk_wait;
  wire weight_read;

  assign access_eval = access_tree_reg[EVAL_W-1:0];
  assign access_table_addr = {access_bank_reg, access_tree_reg[EVAL_W], access_node_reg};
  assign node_page = decoded_kind == REG_NODE_LOW || decoded_kind == REG_NODE_HIGH;
  assign node_locked = decoded_bank == active_reg || bank_held[decoded_bank];
  assign node_read = !s_reg_write && node_page && !node_locked
      && s_reg_addr[7:3] != LAST_NODE + 1'b1;

  // VALIDATE and CLEAR wait for the walk like fit accesses, SWAP does not
  assign decoded_fit = (decoded_kind == REG_WEIGHT) || (decoded_kind == REG_WEIGHT_ALL)
      || (decoded_kind == REG_SETTING) || (decoded_kind == REG_SETTING_ALL);
  assign walk_wait = walk_busy && (decoded_fit || (decoded_kind == REG_CTRL && s_reg_write
      && s_reg_wdata[1]));
  assign weight_read = !access_write_reg && (access_kind_reg == REG_WEIGHT);

  always @(posedge clk) begin
    if (!rst_n) begin
      port_state_reg <= PORT_IDLE;
    end else begin
      case (port_state_reg)
        PORT_IDLE:
        if (s_reg_valid) begin
          if (node_read) begin
            port_state_reg <= PORT_READ;
          end else if (walk_wait) begin
            port_state_reg <= PORT_WALK;
          end else if (!s_reg_write && decoded_kind == REG_WEIGHT) begin
            port_state_reg <= PORT_WEIGHT;
          end else begin
            port_state_reg <= PORT_RESPOND;
          end
        end
        PORT_READ: if (|host_rd_grant) port_state_reg <= PORT_DATA;
        PORT_DATA: port_state_reg <= PORT_RESPOND;
        PORT_WALK:
        if (!walk_busy) begin
          port_state_reg <= weight_read ? PORT_WEIGHT : PORT_RESPOND;
        end
        PORT_WEIGHT: if (weight_taken) port_state_reg <= PORT_RESPOND;
        default: port_state_reg <= PORT_IDLE;
      endcase
    end
  end

  // Capture and read data. Registers are read in the response cycle, so a
  // read returns the value held before the completing edge.
  wire read_refused;
  reg [31:0] read_value;

  assign read_refused = (decoded_kind == REG_BAD) | (node_page & node_locked);

  always @(*) begin
    read_value = 32'd0;
    case (access_kind_reg)
      REG_NODE_LOW, REG_NODE_HIGH: read_value = rdata_reg;
      REG_STATUS:
      read_value = {22'd0, walk, bank_cleared, failed_reg, bank_held, valid_reg, active_reg};
      REG_FAULTS: read_value = faults_reg;
      REG_TREES:
      read_value = {
        {(32 - TREE_COUNT_W) {1'b0}}, trees_reg[access_bank_reg*TREE_COUNT_W+:TREE_COUNT_W]
      };
      REG_NEUTRON: read_value = {16'd0, neutron_reg[access_bank_reg*16+:16]};
      REG_GAMMA: read_value = {16'd0, gamma_reg[access_bank_reg*16+:16]};
      REG_WEIGHT: read_value = weight_rdata;
      REG_SETTING: read_value = setting_rdata;
      default: ;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      access_kind_reg  <= REG_NONE;
      access_write_reg <= 1'b0;
      access_bank_reg  <= 1'b0;
      access_tree_reg  <= 3'd0;
      access_node_reg  <= {NODE_W{1'b0}};
      access_wdata_reg <= 32'd0;
      rdata_reg        <= 32'd0;
      read_error_reg   <= 1'b0;
    end else if (port_state_reg == PORT_IDLE && s_reg_valid) begin
      access_kind_reg  <= decoded_kind;
      access_write_reg <= s_reg_write;
      access_bank_reg  <= decoded_bank;
      access_tree_reg  <= s_reg_addr[10:8];
      access_node_reg  <= s_reg_addr[7:3];
      access_wdata_reg <= s_reg_wdata;
      rdata_reg        <= 32'd0;
      read_error_reg   <= ~s_reg_write & read_refused;
    end else if (port_state_reg == PORT_DATA) begin
      rdata_reg <= access_kind_reg == REG_NODE_HIGH ?
          table_rd_data[access_eval*`KP_NODE_W+32+:32] : table_rd_data[access_eval*`KP_NODE_W+:32];
    end
  end

  // Bank state
  wire table_accept;
  wire table_fail;
  wire command_accept;

  assign table_accept = completing & table_write & ~table_refused;
  assign table_fail = completing & table_write & table_refused & ~target_active & ~target_held;
  assign command_accept = completing & access_write_reg & (access_kind_reg == REG_CTRL)
      & ~command_refused;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg     <= 1'b0;
      valid_reg      <= 2'b00;
      failed_reg     <= 2'b00;
      written_reg    <= {2 * MASK_W{1'b0}};
      referenced_reg <= {2 * MASK_W{1'b0}};
      trees_reg      <= {2 * TREE_COUNT_W{1'b0}};
      neutron_reg    <= 32'd0;
      gamma_reg      <= 32'd0;
      low_word_reg   <= 32'd0;
    end else begin
      if (table_accept) begin
        valid_reg[access_bank_reg] <= 1'b0;
        case (access_kind_reg)
          REG_NODE_LOW: low_word_reg <= access_wdata_reg;
          REG_NODE_HIGH: begin
            written_reg[access_bank_reg*MASK_W+access_tree_reg*NODES+access_node_reg] <= 1'b1;
            referenced_reg[access_bank_reg*MASK_W+access_tree_reg*NODES+:NODES] <=
                referenced_reg[access_bank_reg*MASK_W+access_tree_reg*NODES+:NODES]
                | node_children;
          end
          REG_TREES: trees_reg[access_bank_reg*TREE_COUNT_W+:TREE_COUNT_W] <= new_trees;
          REG_NEUTRON: neutron_reg[access_bank_reg*16+:16] <= access_wdata_reg[15:0];
          REG_GAMMA: gamma_reg[access_bank_reg*16+:16] <= access_wdata_reg[15:0];
          default: ;
        endcase
      end
      if (table_fail) begin
        failed_reg[access_bank_reg] <= 1'b1;
      end
      if (command_accept) begin
        case (command)
          CMD_SWAP:     active_reg <= ~active_reg;
          CMD_VALIDATE: valid_reg[command_bank] <= 1'b1;
          CMD_CLEAR: begin
            valid_reg[command_bank]                     <= 1'b0;
            failed_reg[command_bank]                    <= 1'b0;
            written_reg[command_bank*MASK_W+:MASK_W]    <= {MASK_W{1'b0}};
            referenced_reg[command_bank*MASK_W+:MASK_W] <= {MASK_W{1'b0}};
          end
          default:      ;
        endcase
      end
    end
  end

  // Fit tables
  generate
    if (ENABLE_FIT != 0) begin : g_fit
      kp_tree_fit #(
          .NUM_CH(NUM_CH)
      ) u_fit (
          .clk(clk),
          .rst_n(rst_n),
          .capture(port_state_reg == PORT_IDLE && s_reg_valid),
          .capture_weight(!s_reg_addr[16]),
          .capture_addr(s_reg_addr[14:2]),
          .access_bank(access_bank_reg),
          .access_all((access_kind_reg == REG_SETTING_ALL) | (access_kind_reg == REG_WEIGHT_ALL)),
          .access_wdata(access_wdata_reg),
          .setting_bad(setting_bad),
          .setting_rdata(setting_rdata),
          .setting_write(table_accept & setting_kind),
          .weight_write(table_accept & weight_kind),
          .weight_read(port_state_reg == PORT_WEIGHT),
          .weight_taken(weight_taken),
          .weight_rdata(weight_rdata),
          .clear(command_accept & (command == CMD_CLEAR)),
          .clear_bank(command_bank),
          .bank_valid(valid_reg),
          .bank_fit(bank_fit),
          .bank_cleared(bank_cleared),
          .walk(walk),
          .walk_busy(walk_busy),
          .fit_setting(fit_setting),
          .fit_host_valid(fit_host_valid),
          .fit_host_write(fit_host_write),
          .fit_host_clear(fit_host_clear),
          .fit_host_bank(fit_host_bank),
          .fit_host_addr(fit_host_addr),
          .fit_host_wdata(fit_host_wdata),
          .fit_host_ready(fit_host_ready),
          .fit_host_rdata(fit_host_rdata)
      );
    end else begin : g_no_fit
      // The fit region decodes as a bad address, so none of these is asked
      wire unused_fit = &{1'b0, fit_host_ready, fit_host_rdata};

      assign setting_bad    = 1'b0;
      assign setting_rdata  = 32'd0;
      assign weight_rdata   = 32'd0;
      assign weight_taken   = 1'b0;
      assign bank_fit       = 2'b00;
      assign bank_cleared   = 2'b00;
      assign walk           = 1'b0;
      assign walk_busy      = 1'b0;
      assign fit_setting    = {NUM_CH * 2 * `KP_FIT_SET_W{1'b0}};
      assign fit_host_valid = {NUM_CH{1'b0}};
      assign fit_host_write = 1'b0;
      assign fit_host_clear = 1'b0;
      assign fit_host_bank  = 1'b0;
      assign fit_host_addr  = {`KP_FIT_ADDR_W{1'b0}};
      assign fit_host_wdata = {`KP_FIT_WORD_W{1'b0}};
    end
  endgenerate

  // Table faults, saturating
  wire [32:0] faults_sum;

  assign faults_sum = {1'b0, faults_reg} + {30'd0, fault_count};

  always @(posedge clk) begin
    if (!rst_n) begin
      faults_reg <= 32'd0;
    end else begin
      faults_reg <= faults_sum[32] ? 32'hFFFF_FFFF : faults_sum[31:0];
    end
  end

  // Outputs
  genvar e;
  generate
    for (e = 0; e < NUM_EVAL; e = e + 1) begin : g_eval
      assign table_wr_en[e] = table_accept & (access_kind_reg == REG_NODE_HIGH)
          & (access_eval == e);
      assign host_rd_req[e] = (port_state_reg == PORT_READ) & (access_eval == e);
    end
  endgenerate

  assign table_wr_addr    = access_table_addr;
  assign table_wr_data    = node_word;
  assign host_rd_addr     = access_table_addr;

  assign s_reg_ready      = responding;
  assign s_reg_rdata      = access_write_reg ? 32'd0 : read_value;
  assign s_reg_error      = access_write_reg ? write_error : read_error_reg;

  assign active_bank      = active_reg;
  assign bank_valid       = valid_reg;
  assign bank_trees       = trees_reg;
  assign bank_neutron_thr = neutron_reg;
  assign bank_gamma_thr   = gamma_reg;

endmodule
