module ery_cmd_check #(
    parameter ery_pkg::ery_cfg_t CFG = ery_pkg::CFG_FULL,
    parameter type checks_t = logic,
    parameter type checked_t = logic
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          load,
    input  logic     [ery_pkg::CMD_W-1:0] cmd_data,
    input  logic     [              15:0] cmd_index,
    input  logic                          cmd_bus_error,
    input  logic                          inject_en,
    output logic                          bus_error,
    output checks_t                       checks,
    output checked_t                      checked,
    output logic                          is_ovf,
    output logic                          is_mask,
    output logic                          mask_reserved_set,
    output logic     [ery_pkg::KEY_W-1:0] mask_field
);

  localparam int unsigned CMD_W = ery_pkg::CMD_W;
  localparam int unsigned INDEX_W = 16;
  localparam int unsigned LIMIT_W = 17;
  localparam int unsigned POS_W = 10;
  localparam int unsigned KEY_W = ery_pkg::KEY_W;
  localparam int unsigned PAYLOAD_W = ery_pkg::OVF_W;
  localparam int unsigned LEVELS = 1 << ery_pkg::LEVEL_W;
  localparam int unsigned VALUE_LSB = 128;
  localparam int unsigned LENS_LSB = VALUE_LSB + KEY_W;
  localparam int unsigned MASK_W = ery_pkg::MAX_TREES_C;
  localparam int unsigned READ_ADDR_LSB = 6;

  // reserved bits per opcode
  typedef logic [CMD_W-1:0] cmd_bits_t;
  typedef logic [LEVELS-1:0][LIMIT_W-1:0] limits_t;

  function automatic cmd_bits_t field(int unsigned dword, int unsigned msb, int unsigned lsb);
    cmd_bits_t bits;
    bits = '0;
    for (int unsigned i = lsb; i <= msb; i++) begin
      bits[32*dword+i] = 1'b1;
    end
    return bits;
  endfunction

  function automatic cmd_bits_t value_field();
    cmd_bits_t bits;
    bits = '0;
    for (int unsigned i = VALUE_LSB; i < VALUE_LSB + KEY_W; i++) begin
      bits[i] = 1'b1;
    end
    return bits;
  endfunction

  function automatic cmd_bits_t common_field();
    return field(0, 8, 0) | field(0, 31, 16);
  endfunction

  function automatic cmd_bits_t node_reserved();
    cmd_bits_t bits;
    bits = field(0, 15, 9) | field(1, 31, 24) | field(2, 15, 10) | field(2, 29, 26) |
        field(3, 31, 0) | field(5, 3, 2) | field(5, 15, 8) | field(5, 31, 27);
    for (int unsigned dword = 6; dword < 16; dword++) begin
      bits |= field(dword, 31, 0);
    end
    return bits;
  endfunction

  function automatic cmd_bits_t slot_reserved();
    return field(0, 15, 9) | field(1, 31, 27) | field(2, 15, 10) | field(2, 29, 26) |
        field(3, 31, 17) | field(15, 31, 24);
  endfunction

  function automatic cmd_bits_t ovf_reserved();
    return ~(common_field() | field(1, 23, 8) | field(2, 9, 0) | field(2, 25, 16) |
             field(2, 31, 30) | field(3, 18, 0) | value_field());
  endfunction

  function automatic cmd_bits_t mask_reserved();
    return ~(field(0, 7, 0) | value_field());
  endfunction

  function automatic cmd_bits_t read_reserved();
    return ~(common_field() | field(1, 27, 0) | field(4, 31, READ_ADDR_LSB) | field(5, 31, 0));
  endfunction

  localparam cmd_bits_t NOP_RESERVED = ~common_field();
  localparam cmd_bits_t NODE_RESERVED = node_reserved();
  localparam cmd_bits_t SLOT_RESERVED = slot_reserved() & ~field(3, 18, 17);
  localparam cmd_bits_t OVF_RESERVED = ovf_reserved();
  localparam cmd_bits_t MASK_RESERVED = mask_reserved();
  localparam cmd_bits_t MAP_RESERVED = ~(common_field() | field(4, MASK_W - 1, 0));
  localparam cmd_bits_t READ_RESERVED = read_reserved();
  localparam cmd_bits_t FLUSH_RESERVED = ~(common_field() | field(3, ery_pkg::FLOW_W - 1, 0));

  // rows per level, and the highest child base a split may name
  function automatic limits_t row_limits();
    limits_t limits;
    limits = '0;
    for (int unsigned k = 0; k <= CFG.levels; k++) begin
      limits[k] = LIMIT_W'(ery_pkg::level_rows(CFG, k));
    end
    return limits;
  endfunction

  function automatic limits_t split_limits();
    limits_t limits;
    limits = '0;
    for (int unsigned k = 0; k < CFG.levels; k++) begin
      limits[k] = LIMIT_W'(ery_pkg::level_rows(CFG, k + 1) - 1);
    end
    return limits;
  endfunction

  localparam limits_t ROW_LIMIT = row_limits();
  localparam limits_t SPLIT_LIMIT = split_limits();
  localparam logic [LIMIT_W-1:0] LEAF_LIMIT = LIMIT_W'(CFG.leaf_rows);
  localparam logic [LIMIT_W-1:0] SPLIT_LEAF_LIMIT = LIMIT_W'(CFG.leaf_rows - 1);
  localparam logic [LIMIT_W-1:0] FLOW_LIMIT = LIMIT_W'(CFG.flows);
  localparam logic [LIMIT_W-1:0] OVF_LIMIT = LIMIT_W'(CFG.ovf_entries);
  localparam logic [LIMIT_W-1:0] TREE_LIMIT = LIMIT_W'(CFG.trees);
  localparam logic [LIMIT_W-1:0] SLOT_LIMIT = LIMIT_W'(CFG.leaf_slots);
  localparam logic [ery_pkg::LEVEL_W-1:0] LAST_LEVEL = ery_pkg::LEVEL_W'(CFG.levels);
  localparam logic [MASK_W-1:0] TREE_MASK = MASK_W'((1 << CFG.trees) - 1);

  // input stage
  logic [CMD_W-1:0] cmd_q;
  logic [INDEX_W-1:0] index_q;
  logic bus_error_q;

  logic [5:0][31:0] dw;
  logic [7:0] opcode;
  logic chain;
  logic [ery_pkg::TREE_W-1:0] tree;
  logic [ery_pkg::LEVEL_W-1:0] level;
  logic [15:0] row;
  logic [ery_pkg::SLOT_W-1:0] slot;
  logic lane;
  logic [POS_W-1:0] inject_pos0;
  logic [POS_W-1:0] inject_pos1;
  logic [1:0] inject_count;
  logic [ery_pkg::FLOW_W-1:0] flow;
  logic flow_valid;
  logic [ery_pkg::PROFILE_W-1:0] profile;
  ery_pkg::node_t node;
  ery_pkg::rule_t rule;
  ery_pkg::ovf_entry_t ovf_entry;
  ery_pkg::read_arg_t read_arg;
  logic [MASK_W-1:0] live_mask;
  logic is_nop;
  logic is_node;
  logic is_slot;
  logic is_write;
  logic is_map;
  logic is_fence;
  logic is_read;
  logic is_flush;
  logic read_node;
  logic read_leaf;
  logic read_counter;
  logic read_map;
  logic read_ovf;
  ery_pkg::token_op_e token_op;
  logic [PAYLOAD_W-1:0] payload;
  logic [LIMIT_W-1:0] inject_limit;
  logic threshold_wide;

  // input register
  always_ff @(posedge clk) begin
    if (load) begin
      cmd_q       <= cmd_data;
      index_q     <= cmd_index;
      bus_error_q <= cmd_bus_error;
    end
  end

  assign bus_error = bus_error_q;

  // field decode
  assign dw = cmd_q[191:0];
  assign opcode = dw[0][7:0];
  assign chain = dw[0][8];
  assign tree = dw[1][3:0];
  assign level = dw[1][7:4];
  assign row = dw[1][23:8];
  assign slot = dw[1][26:24];
  assign lane = dw[1][27];
  assign inject_pos0 = dw[2][9:0];
  assign inject_pos1 = dw[2][25:16];
  assign inject_count = dw[2][31:30];
  assign flow = dw[3][15:0];
  assign flow_valid = dw[3][16];
  assign profile = dw[3][18:17];

  assign node.kind = ery_pkg::node_kind_e'(dw[5][1:0]);
  assign node.dim = dw[5][7:4];
  assign node.threshold = dw[4];
  assign node.child = dw[5][26:16];

  assign rule.profile = profile;
  assign rule.valid = flow_valid;
  assign rule.flow = flow;
  assign rule.value = cmd_q[VALUE_LSB+:KEY_W];
  assign rule.lens = cmd_q[LENS_LSB+:ery_pkg::LENS_W];

  assign mask_field = cmd_q[VALUE_LSB+:KEY_W];
  assign ovf_entry.profile = profile;
  assign ovf_entry.valid = flow_valid;
  assign ovf_entry.flow = flow;
  assign ovf_entry.value = cmd_q[VALUE_LSB+:KEY_W];
  assign ovf_entry.mask = '0;

  assign live_mask = dw[4][MASK_W-1:0];

  assign is_nop = (opcode == ery_pkg::OP_NOP);
  assign is_node = (opcode == ery_pkg::OP_NODE_WR);
  assign is_slot = (opcode == ery_pkg::OP_SLOT_WR);
  assign is_ovf = (opcode == ery_pkg::OP_OVF_WR);
  assign is_mask = (opcode == ery_pkg::OP_OVF_MASK);
  assign is_write = is_node || is_slot;
  assign is_map = (opcode == ery_pkg::OP_MAP_WR);
  assign is_fence = (opcode == ery_pkg::OP_FENCE);
  assign is_read = (opcode == ery_pkg::OP_READ);
  assign is_flush = (opcode == ery_pkg::OP_FLUSH);

  assign read_node = (level <= LAST_LEVEL);
  assign read_leaf = (level == ery_pkg::READ_LEVEL_LEAF);
  assign read_counter = (level == ery_pkg::READ_LEVEL_COUNTER);
  assign read_map = (level == ery_pkg::READ_LEVEL_MAP);
  assign read_ovf = (level == ery_pkg::READ_LEVEL_OVERFLOW);

  assign read_arg.lane = lane;
  assign read_arg.flow = read_counter ? row : '0;

  always_comb begin
    unique case (1'b1)
      is_node: inject_limit = LIMIT_W'(ery_pkg::NODE_CW_W);
      is_ovf:  inject_limit = LIMIT_W'(ery_pkg::OVF_CW_W);
      default: inject_limit = LIMIT_W'(ery_pkg::RULE_CW_W);
    endcase
  end

  always_comb begin
    unique case (node.dim)
      ery_pkg::DIM_SRC_PORT, ery_pkg::DIM_DST_PORT: threshold_wide = |node.threshold[31:16];
      ery_pkg::DIM_PROTO, ery_pkg::DIM_TCLASS: threshold_wide = |node.threshold[31:8];
      ery_pkg::DIM_PROFILE: threshold_wide = (node.threshold > ery_pkg::PROFILE_THRESH_MAX);
      default: threshold_wide = 1'b0;
    endcase
  end

  // field checks
  always_comb begin
    checks = '0;
    checks.bus_error = bus_error_q;
    checks.bad_opcode = (opcode > ery_pkg::OP_FLUSH) || is_mask;

    unique case (1'b1)
      is_node:  checks.reserved = |(cmd_q & NODE_RESERVED);
      is_slot:  checks.reserved = |(cmd_q & SLOT_RESERVED);
      is_ovf:   checks.reserved = |(cmd_q & OVF_RESERVED);
      is_map:   checks.reserved = |(cmd_q & MAP_RESERVED);
      is_read:  checks.reserved = |(cmd_q & READ_RESERVED);
      is_flush: checks.reserved = |(cmd_q & FLUSH_RESERVED);
      default:  checks.reserved = |(cmd_q & NOP_RESERVED);
    endcase

    checks.bad_batch = chain && (is_nop || is_fence || is_flush || is_read);

    if (is_write || is_ovf) begin
      checks.bad_inject = (inject_count == 2'd3)
          || (inject_count != 2'd0 && !inject_en)
          || (inject_count != 2'd0 && LIMIT_W'(inject_pos0) >= inject_limit)
          || (inject_count == 2'd2 && LIMIT_W'(inject_pos1) >= inject_limit);
    end

    if (is_write) begin
      checks.bad_tree = (LIMIT_W'(tree) >= TREE_LIMIT);
    end

    if (is_node) begin
      checks.bad_level = (level > LAST_LEVEL);
      checks.bad_row   = (LIMIT_W'(row) >= ROW_LIMIT[level]);
      unique case (node.kind)
        ery_pkg::NODE_EMPTY: checks.bad_node = |{node.dim, node.threshold, node.child};
        ery_pkg::NODE_LEAF:  checks.bad_node = |{node.dim, node.threshold};
        default: begin
          checks.bad_node = (node.dim > ery_pkg::DIM_PROFILE) || threshold_wide
              || (node.kind == ery_pkg::NODE_SPLIT_NODE && level == LAST_LEVEL);
        end
      endcase
      unique case (node.kind)
        ery_pkg::NODE_LEAF: checks.bad_child = (LIMIT_W'(node.child) >= LEAF_LIMIT);
        ery_pkg::NODE_SPLIT_LEAF: checks.bad_child = (LIMIT_W'(node.child) >= SPLIT_LEAF_LIMIT);
        ery_pkg::NODE_SPLIT_NODE: checks.bad_child = (LIMIT_W'(node.child) >= SPLIT_LIMIT[level]);
        default: checks.bad_child = 1'b0;
      endcase
    end

    if (is_slot) begin
      checks.bad_level = (level != '0);
      checks.bad_row = (LIMIT_W'(row) >= LEAF_LIMIT);
      checks.bad_slot = (LIMIT_W'(slot) >= SLOT_LIMIT);
      checks.bad_prefix = (rule.lens.ctx_len > 6'd32) || (rule.lens.src_len > 8'd128)
          || (rule.lens.dst_len > 8'd128) || (rule.lens.sport_len > 5'd16)
          || (rule.lens.dport_len > 5'd16) || (rule.lens.proto_len > 4'd8)
          || (rule.lens.tclass_len > 4'd8);
      checks.bad_flow = flow_valid && (LIMIT_W'(flow) >= FLOW_LIMIT);
    end

    if (is_ovf) begin
      checks.bad_row  = (LIMIT_W'(row) >= OVF_LIMIT);
      checks.bad_flow = flow_valid && (LIMIT_W'(flow) >= FLOW_LIMIT);
    end

    if (is_map) begin
      checks.bad_tree = |(live_mask & ~TREE_MASK);
    end

    // the tree field of a counter, tree-map or overflow read is ignored
    if (is_read) begin
      checks.bad_tree  = !(read_counter || read_map || read_ovf) && (LIMIT_W'(tree) >= TREE_LIMIT);
      checks.bad_level = !(read_node || read_leaf || read_counter || read_map || read_ovf);
      unique case (1'b1)
        read_node: checks.bad_row = (LIMIT_W'(row) >= ROW_LIMIT[level]);
        read_leaf: checks.bad_row = (LIMIT_W'(row) >= LEAF_LIMIT);
        read_map:  checks.bad_row = (row != '0);
        read_ovf:  checks.bad_row = (LIMIT_W'(row) >= OVF_LIMIT);
        default:   checks.bad_row = 1'b0;
      endcase
      checks.bad_slot = read_leaf && (LIMIT_W'(slot) >= SLOT_LIMIT);
      checks.bad_flow = read_counter && (LIMIT_W'(row) >= FLOW_LIMIT);
    end

    if (is_flush) begin
      checks.bad_flow = (LIMIT_W'(flow) >= FLOW_LIMIT);
    end
  end

  // token kind and payload
  always_comb begin
    token_op = ery_pkg::TOK_NODE_WR;
    payload  = '0;
    unique case (1'b1)
      is_node:  payload = PAYLOAD_W'(node);
      is_slot: begin
        token_op = ery_pkg::TOK_SLOT_WR;
        payload  = PAYLOAD_W'(rule);
      end
      is_ovf: begin
        token_op = ery_pkg::TOK_OVF_WR;
        payload  = ovf_entry;
      end
      is_map: begin
        token_op = ery_pkg::TOK_MAP_WR;
        payload  = PAYLOAD_W'(live_mask);
      end
      is_fence: token_op = ery_pkg::TOK_FENCE;
      is_read: begin
        token_op = ery_pkg::TOK_READ;
        payload  = PAYLOAD_W'(read_arg);
      end
      is_flush: begin
        token_op = ery_pkg::TOK_FLUSH;
        payload  = PAYLOAD_W'(flow);
      end
      default:  ;
    endcase
  end

  assign checked = '{
          index: index_q,
          cmd_id: dw[0][31:16],
          opcode: opcode,
          chain: chain,
          issues_token: is_write || is_ovf || is_map || is_fence || is_read || is_flush,
          barrier: is_fence || is_flush,
          pair: 1'b0,
          read: is_read,
          token_op: token_op,
          node_write: is_node,
          slot_write: is_slot,
          tree: (is_read && !(read_node || read_leaf)) ? '0 : tree,
          level: level,
          row: row,
          slot: (is_slot || (is_read && read_leaf)) ? slot : '0,
          lane: lane,
          read_addr: {dw[5], dw[4][31:READ_ADDR_LSB]},
          inject_count: inject_count,
          inject_pos0: inject_pos0,
          inject_pos1: inject_pos1,
          payload: payload
      };

  assign mask_reserved_set = |(cmd_q & MASK_RESERVED);

`ifndef SYNTHESIS
  logic loaded_q;

  // the input register holds no command before its first load
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
    end else if (load) begin
      loaded_q <= 1'b1;
    end
  end

  input_held :
  assert property (@(posedge clk) disable iff (!rst_n) loaded_q && !load |=> $stable(
      {cmd_q, index_q, bus_error_q}
  ));

  one_opcode :
  assert property (@(posedge clk) disable iff (!rst_n) loaded_q |-> $onehot0(
      {is_nop, is_node, is_slot, is_ovf, is_mask, is_map, is_fence, is_read, is_flush}
  ));

  bad_opcode_issues_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      loaded_q && checks.bad_opcode |-> !checked.issues_token);

  barrier_is_token :
  assert property (@(posedge clk) disable iff (!rst_n)
      loaded_q && checked.barrier |-> checked.issues_token && !checked.read);

  read_is_read_token :
  assert property (@(posedge clk) disable iff (!rst_n)
      loaded_q && checked.read |-> checked.token_op == ery_pkg::TOK_READ);

  profile_only_in_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      loaded_q && (dw[3][18:17] != '0) && !is_slot && !is_ovf |-> checks.reserved);

  profile_split_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      loaded_q && is_node && !checks.bad_node && node.dim == ery_pkg::DIM_PROFILE
      |-> node.threshold <= ery_pkg::PROFILE_THRESH_MAX);
`endif

endmodule
