module ery_cmd_parse #(
    parameter ery_pkg::ery_cfg_t CFG = ery_pkg::CFG_FULL
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    inject_en,
    input  logic                                    cmd_valid,
    output logic                                    cmd_ready,
    input  logic               [ery_pkg::CMD_W-1:0] cmd_data,
    input  logic               [              15:0] cmd_index,
    input  logic                                    cmd_bus_error,
    input  logic                                    barrier_done,
    output logic                                    tok_push,
    output ery_pkg::token_t                         tok_token,
    input  logic                                    tok_space,
    output logic                                    tok_commit,
    output logic                                    tok_rollback,
    output logic                                    mask_push,
    output logic               [ery_pkg::KEY_W-1:0] mask_data,
    input  logic                                    mask_space,
    output logic                                    read_req_valid,
    input  logic                                    read_req_ready,
    output ery_pkg::read_req_t                      read_req,
    output logic                                    cpl_valid,
    input  logic                                    cpl_ready,
    output ery_pkg::cpl_t                           cpl_data,
    output logic                                    idle
);

  localparam int unsigned CMD_W = ery_pkg::CMD_W;
  localparam int unsigned INDEX_W = 16;
  localparam int unsigned LIMIT_W = 17;
  localparam int unsigned POS_W = 10;
  localparam int unsigned KEY_W = ery_pkg::KEY_W;
  localparam int unsigned CW_W = ery_pkg::OVF_CW_W;
  localparam int unsigned PAYLOAD_W = ery_pkg::OVF_W;
  localparam int unsigned CHECK_W = ery_pkg::OVF_CW_W - ery_pkg::OVF_W;
  localparam int unsigned LEVELS = 1 << ery_pkg::LEVEL_W;
  localparam int unsigned VALUE_LSB = 128;
  localparam int unsigned LENS_LSB = VALUE_LSB + KEY_W;
  localparam int unsigned MASK_W = ery_pkg::MAX_TREES_C;
  localparam int unsigned BATCH_W = ery_pkg::BATCH_LEN_W;
  localparam int unsigned TAG_W = ery_pkg::CPL_TAG_W;
  localparam int unsigned READ_ADDR_LSB = 6;
  localparam int unsigned READ_ADDR_W = ery_pkg::AXI_ADDR_W - READ_ADDR_LSB;

  // the overflow codeword is too deep for one cycle, so it is encoded in parts, each over a slice of
  // the data with the rest forced to zero, and the parts' check bits are summed a cycle later, which
  // is exact because the code is linear
  localparam int unsigned OVF_PARTS = 4;
  localparam int unsigned OVF_PART_W = (PAYLOAD_W + OVF_PARTS - 1) / OVF_PARTS;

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
             field(2, 31, 30) | field(3, 16, 0) | value_field());
  endfunction

  function automatic cmd_bits_t mask_reserved();
    return ~(field(0, 7, 0) | value_field());
  endfunction

  function automatic cmd_bits_t read_reserved();
    return ~(common_field() | field(1, 27, 0) | field(4, 31, READ_ADDR_LSB) | field(5, 31, 0));
  endfunction

  localparam cmd_bits_t NOP_RESERVED = ~common_field();
  localparam cmd_bits_t NODE_RESERVED = node_reserved();
  localparam cmd_bits_t SLOT_RESERVED = slot_reserved();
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
  localparam logic [BATCH_W-1:0] BATCH_FULL = BATCH_W'(CFG.max_batch);
  localparam logic [TAG_W-1:0] TAG_LAST = TAG_W'(CFG.cpl_entries - 1);

  // data bits of each overflow encoder part
  typedef logic [OVF_PARTS-1:0][PAYLOAD_W-1:0] part_masks_t;

  function automatic part_masks_t part_masks();
    part_masks_t masks;
    masks = '0;
    for (int unsigned j = 0; j < PAYLOAD_W; j++) begin
      masks[j/OVF_PART_W][j] = 1'b1;
    end
    return masks;
  endfunction

  localparam part_masks_t PART_MASK = part_masks();

  typedef struct packed {
    logic bus_error;
    logic bad_opcode;
    logic reserved;
    logic bad_tree;
    logic bad_level;
    logic bad_row;
    logic bad_slot;
    logic bad_node;
    logic bad_child;
    logic bad_prefix;
    logic bad_flow;
    logic bad_inject;
    logic batch_too_long;
    logic bad_batch;
  } checks_t;

  typedef struct packed {
    logic [INDEX_W-1:0]          index;
    logic [15:0]                 cmd_id;
    logic [7:0]                  opcode;
    logic                        chain;
    logic                        issues_token;
    logic                        barrier;
    logic                        pair;
    logic                        read;
    ery_pkg::token_op_e          token_op;
    logic                        node_write;
    logic                        slot_write;
    logic [ery_pkg::TREE_W-1:0]  tree;
    logic [ery_pkg::LEVEL_W-1:0] level;
    logic [15:0]                 row;
    logic [ery_pkg::SLOT_W-1:0]  slot;
    logic                        lane;
    logic [READ_ADDR_W-1:0]      read_addr;
    logic [1:0]                  inject_count;
    logic [POS_W-1:0]            inject_pos0;
    logic [POS_W-1:0]            inject_pos1;
    logic [PAYLOAD_W-1:0]        payload;
  } checked_t;

  typedef struct packed {
    logic [INDEX_W-1:0]          index;
    logic [15:0]                 cmd_id;
    logic [6:0]                  opcode;
    ery_pkg::cpl_status_e        status;
    logic                        push;
    logic                        commit;
    logic                        rollback;
    logic                        barrier;
    logic                        held;
    logic                        pair;
    logic                        read;
    ery_pkg::token_op_e          token_op;
    logic [ery_pkg::TREE_W-1:0]  tree;
    logic [ery_pkg::LEVEL_W-1:0] level;
    logic [15:0]                 row;
    logic [ery_pkg::SLOT_W-1:0]  slot;
    logic                        lane;
    logic [READ_ADDR_W-1:0]      read_addr;
    logic [1:0]                  inject_count;
    logic [POS_W-1:0]            inject_pos0;
    logic [POS_W-1:0]            inject_pos1;
    logic [CW_W-1:0]             codeword;
  } encoded_t;

  // stage handshakes
  logic s1_valid_q;
  logic s2_valid_q;
  logic s3_valid_q;
  logic s4_valid_q;
  logic s5_valid_q;
  logic s1_ready;
  logic s2_ready;
  logic s3_ready;
  logic s4_ready;
  logic s5_ready;
  logic s1_load;
  logic s1_first;
  logic s1_advance;
  logic s2_load;
  logic s3_load;
  logic s4_load;
  logic s4_done;
  logic s4_wait;
  logic s4_space;

  // input stage
  logic [CMD_W-1:0] s1_cmd_q;
  logic [INDEX_W-1:0] s1_index_q;
  logic s1_bus_error_q;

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
  ery_pkg::node_t node;
  ery_pkg::rule_t rule;
  ery_pkg::ovf_entry_t ovf_entry;
  ery_pkg::read_arg_t read_arg;
  logic [MASK_W-1:0] live_mask;
  logic [KEY_W-1:0] mask_field;
  logic is_nop;
  logic is_node;
  logic is_slot;
  logic is_ovf;
  logic is_mask;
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
  checks_t checks;
  checked_t checked;

  // first half of an overflow write
  logic first_valid_q;
  checks_t first_checks_q;
  checked_t first_q;
  checks_t pair_checks;
  checked_t pair;
  logic [PAYLOAD_W-1:0] pair_payload;
  logic [OVF_PARTS-1:0][CW_W-1:0] part_codeword;

  // check stage
  checks_t s2_checks_q;
  checked_t s2_q;
  logic [OVF_PARTS-1:0][CHECK_W-1:0] s2_part_check_q;
  checks_t s2_checks;
  ery_pkg::cpl_status_e check_status;
  ery_pkg::cpl_status_e status;
  logic batch_open;
  logic chain_kept;
  logic passed;
  logic issues;
  logic held;
  logic [BATCH_W-1:0] batch_tokens_q;
  logic batch_failed_q;
  logic [ery_pkg::NODE_CW_W-1:0] node_codeword;
  logic [ery_pkg::RULE_CW_W-1:0] rule_codeword;
  logic [CHECK_W-1:0] ovf_check;
  logic [CW_W-1:0] s2_codeword;

  // encode stage
  encoded_t s3_q;
  logic [CW_W-1:0] flip;
  logic [CW_W-1:0] flipped;

  // token stage
  logic s4_push_q;
  logic s4_commit_q;
  logic s4_rollback_q;
  logic s4_barrier_q;
  logic s4_pair_q;
  logic s4_read_q;
  logic barrier_open_q;
  ery_pkg::token_t s4_token_q;
  logic [KEY_W-1:0] s4_mask_q;
  ery_pkg::read_req_t s4_read_req_q;
  ery_pkg::cpl_t s4_cpl_q;
  logic [INDEX_W-1:0] s4_index_q;
  logic [TAG_W-1:0] cpl_tag_q;

  // completion stage
  logic [INDEX_W-1:0] s5_index_q;

  // stage flow
  // an overflow write's first entry leaves the input stage for the first-half register without
  // waiting for the check stage, so its OVF_MASK can follow it in the next cycle
  assign s5_ready = !s5_valid_q || cpl_ready;
  assign s4_wait = s4_barrier_q && barrier_open_q;
  assign s4_space = tok_space && (!s4_pair_q || mask_space) && (!s4_read_q || read_req_ready);
  assign s4_done = s4_valid_q && s5_ready && (!s4_push_q || s4_space) && !s4_wait;
  assign s4_ready = !s4_valid_q || s4_done;
  assign s3_ready = !s3_valid_q || s4_ready;
  assign s2_ready = !s2_valid_q || s3_ready;
  assign s1_first = s1_valid_q && !first_valid_q && is_ovf && !s1_bus_error_q;
  assign s2_load = s1_valid_q && !s1_first && s2_ready;
  assign s1_advance = s1_first || s2_load;
  assign s1_ready = !s1_valid_q || s1_advance;
  assign s1_load = cmd_valid && s1_ready;
  assign s3_load = s2_valid_q && s3_ready;
  assign s4_load = s3_valid_q && s4_ready;
  assign cmd_ready = s1_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q    <= 1'b0;
      first_valid_q <= 1'b0;
      s2_valid_q    <= 1'b0;
      s3_valid_q    <= 1'b0;
      s4_valid_q    <= 1'b0;
      s5_valid_q    <= 1'b0;
    end else begin
      if (s1_ready) begin
        s1_valid_q <= cmd_valid;
      end
      if (s1_first) begin
        first_valid_q <= 1'b1;
      end else if (s2_load) begin
        first_valid_q <= 1'b0;
      end
      if (s2_ready) begin
        s2_valid_q <= s1_valid_q && !s1_first;
      end
      if (s3_ready) begin
        s3_valid_q <= s2_valid_q;
      end
      if (s4_ready) begin
        s4_valid_q <= s3_valid_q;
      end
      if (s5_ready) begin
        s5_valid_q <= s4_done;
      end
    end
  end

  // input register
  always_ff @(posedge clk) begin
    if (s1_load) begin
      s1_cmd_q       <= cmd_data;
      s1_index_q     <= cmd_index;
      s1_bus_error_q <= cmd_bus_error;
    end
  end

  // field decode
  assign dw = s1_cmd_q[191:0];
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

  assign node.kind = ery_pkg::node_kind_e'(dw[5][1:0]);
  assign node.dim = dw[5][7:4];
  assign node.threshold = dw[4];
  assign node.child = dw[5][26:16];

  assign rule.valid = flow_valid;
  assign rule.flow = flow;
  assign rule.value = s1_cmd_q[VALUE_LSB+:KEY_W];
  assign rule.lens = s1_cmd_q[LENS_LSB+:ery_pkg::LENS_W];

  assign mask_field = s1_cmd_q[VALUE_LSB+:KEY_W];
  assign ovf_entry.valid = flow_valid;
  assign ovf_entry.flow = flow;
  assign ovf_entry.value = s1_cmd_q[VALUE_LSB+:KEY_W];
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
      default: threshold_wide = 1'b0;
    endcase
  end

  // field checks
  always_comb begin
    checks = '0;
    checks.bus_error = s1_bus_error_q;
    checks.bad_opcode = (opcode > ery_pkg::OP_FLUSH) || is_mask;

    unique case (1'b1)
      is_node:  checks.reserved = |(s1_cmd_q & NODE_RESERVED);
      is_slot:  checks.reserved = |(s1_cmd_q & SLOT_RESERVED);
      is_ovf:   checks.reserved = |(s1_cmd_q & OVF_RESERVED);
      is_map:   checks.reserved = |(s1_cmd_q & MAP_RESERVED);
      is_read:  checks.reserved = |(s1_cmd_q & READ_RESERVED);
      is_flush: checks.reserved = |(s1_cmd_q & FLUSH_RESERVED);
      default:  checks.reserved = |(s1_cmd_q & NOP_RESERVED);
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
          checks.bad_node = (node.dim > ery_pkg::DIM_TCLASS) || threshold_wide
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
          index: s1_index_q,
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

  // first half of an overflow write
  // the entry after an OVF_WR is always taken as its OVF_MASK, whatever it holds, and the pair
  // goes on as one command with the first entry's fields
  always_ff @(posedge clk) begin
    if (s1_first) begin
      first_checks_q <= checks;
      first_q        <= checked;
    end
  end

  assign pair_payload = {first_q.payload[PAYLOAD_W-1:KEY_W], mask_field};

  always_comb begin
    pair_checks            = first_checks_q;
    pair_checks.bus_error  = s1_bus_error_q;
    pair_checks.bad_opcode = !is_mask;
    pair_checks.reserved   = first_checks_q.reserved || |(s1_cmd_q & MASK_RESERVED);

    pair                   = first_q;
    pair.pair              = 1'b1;
    pair.payload           = pair_payload;
  end

  // overflow check bits, first half of the sum
  for (genvar part = 0; part < OVF_PARTS; part++) begin : g_ovf_part
    ery_secded_enc #(
        .DATA_W(PAYLOAD_W)
    ) u_enc (
        .data    (pair_payload & PART_MASK[part]),
        .codeword(part_codeword[part])
    );
  end

  always_ff @(posedge clk) begin
    if (s2_load) begin
      s2_checks_q <= first_valid_q ? pair_checks : checks;
      s2_q        <= first_valid_q ? pair : checked;
      for (int unsigned part = 0; part < OVF_PARTS; part++) begin
        s2_part_check_q[part] <= part_codeword[part][CW_W-1:PAYLOAD_W];
      end
    end
  end

  // status, first failing check wins
  // a read is never part of a batch, so it fails with BAD_BATCH behind an open batch and never
  // counts towards its length
  always_comb begin
    s2_checks = s2_checks_q;
    s2_checks.batch_too_long = s2_q.issues_token && !s2_q.read && (batch_tokens_q == BATCH_FULL);
    s2_checks.bad_batch = s2_checks_q.bad_batch || (s2_q.read && batch_open);
  end

  always_comb begin
    priority casez (s2_checks)
      14'b1?????????????: check_status = ery_pkg::ST_BUS_ERROR;
      14'b01????????????: check_status = ery_pkg::ST_BAD_OPCODE;
      14'b001???????????: check_status = ery_pkg::ST_RESERVED;
      14'b0001??????????: check_status = ery_pkg::ST_BAD_TREE;
      14'b00001?????????: check_status = ery_pkg::ST_BAD_LEVEL;
      14'b000001????????: check_status = ery_pkg::ST_BAD_ROW;
      14'b0000001???????: check_status = ery_pkg::ST_BAD_SLOT;
      14'b00000001??????: check_status = ery_pkg::ST_BAD_NODE;
      14'b000000001?????: check_status = ery_pkg::ST_BAD_CHILD;
      14'b0000000001????: check_status = ery_pkg::ST_BAD_PREFIX;
      14'b00000000001???: check_status = ery_pkg::ST_BAD_FLOW;
      14'b000000000001??: check_status = ery_pkg::ST_BAD_INJECT;
      14'b0000000000001?: check_status = ery_pkg::ST_BATCH_TOO_LONG;
      14'b00000000000001: check_status = ery_pkg::ST_BAD_BATCH;
      default: check_status = ery_pkg::ST_OK;
    endcase
  end

  // batch state
  // a failed fetch is taken as if its chain flag were set, so the rest of the host's batch is
  // aborted too and never lands on its own. The commands after a failing one are not checked
  // until the batch ends.
  assign chain_kept = s2_q.chain || s2_checks_q.bus_error;
  assign status = (batch_failed_q && !s2_checks_q.bus_error) ? ery_pkg::ST_BATCH_ABORTED
      : check_status;
  assign passed = (status == ery_pkg::ST_OK);
  assign issues = passed && s2_q.issues_token;
  assign held = passed && chain_kept;
  assign batch_open = (batch_tokens_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      batch_tokens_q <= '0;
      batch_failed_q <= 1'b0;
    end else if (s3_load) begin
      batch_tokens_q <= held ? batch_tokens_q + BATCH_W'(issues) : '0;
      batch_failed_q <= !passed && chain_kept;
    end
  end

  // codewords
  ery_secded_enc #(
      .DATA_W(ery_pkg::NODE_W)
  ) u_node_enc (
      .data    (s2_q.payload[ery_pkg::NODE_W-1:0]),
      .codeword(node_codeword)
  );

  ery_secded_enc #(
      .DATA_W(ery_pkg::RULE_W)
  ) u_rule_enc (
      .data    (s2_q.payload[ery_pkg::RULE_W-1:0]),
      .codeword(rule_codeword)
  );

  always_comb begin
    ovf_check = '0;
    for (int unsigned part = 0; part < OVF_PARTS; part++) begin
      ovf_check ^= s2_part_check_q[part];
    end
  end

  // map, fence, read and flush tokens carry their field as it is, with no check bits
  assign s2_codeword = s2_q.node_write ? CW_W'(node_codeword)
      : s2_q.slot_write ? CW_W'(rule_codeword)
      : s2_q.pair ? {ovf_check, s2_q.payload} : CW_W'(s2_q.payload);

  always_ff @(posedge clk) begin
    if (s3_load) begin
      s3_q <= '{
          index: s2_q.index,
          cmd_id: s2_checks_q.bus_error ? '0 : s2_q.cmd_id,
          opcode: s2_checks_q.bus_error ? '0 : s2_q.opcode[6:0],
          status: status,
          push: issues,
          commit: passed && !chain_kept && (issues || batch_open),
          rollback: !passed && batch_open,
          barrier: issues && s2_q.barrier,
          held: held,
          pair: s2_q.pair,
          read: s2_q.read,
          token_op: s2_q.token_op,
          tree: s2_q.tree,
          level: s2_q.level,
          row: s2_q.row,
          slot: s2_q.slot,
          lane: s2_q.lane,
          read_addr: s2_q.read_addr,
          inject_count: s2_q.inject_count,
          inject_pos0: s2_q.inject_pos0,
          inject_pos1: s2_q.inject_pos1,
          codeword: s2_codeword
      };
    end
  end

  // error injection
  always_comb begin
    flip = '0;
    if (s3_q.inject_count != 2'd0) begin
      flip = CW_W'(1) << s3_q.inject_pos0;
    end
    if (s3_q.inject_count == 2'd2) begin
      flip ^= CW_W'(1) << s3_q.inject_pos1;
    end
  end

  assign flipped = s3_q.codeword ^ flip;

  // token, mask, read request and completion record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_push_q     <= 1'b0;
      s4_commit_q   <= 1'b0;
      s4_rollback_q <= 1'b0;
      s4_barrier_q  <= 1'b0;
      s4_pair_q     <= 1'b0;
      s4_read_q     <= 1'b0;
    end else if (s4_load) begin
      s4_push_q     <= s3_q.push;
      s4_commit_q   <= s3_q.commit;
      s4_rollback_q <= s3_q.rollback;
      s4_barrier_q  <= s3_q.barrier;
      s4_pair_q     <= s3_q.push && s3_q.pair;
      s4_read_q     <= s3_q.push && s3_q.read;
    end
  end

  always_ff @(posedge clk) begin
    if (s4_load) begin
      s4_index_q <= s3_q.index;
      s4_token_q <= '{
          op: s3_q.token_op,
          tree: s3_q.tree,
          level: s3_q.level,
          row: s3_q.row[ery_pkg::ROW_W-1:0],
          slot: s3_q.slot,
          data:
          s3_q.pair
          ?
          ery_pkg::RULE_CW_W'(flipped[CW_W-1:KEY_W])
          :
          flipped[ery_pkg::RULE_CW_W-1:0],
          cpl_tag: '0,
          last: s3_q.commit,
          batch_len: ery_pkg::BATCH_LEN_W'(1)
      };
      s4_mask_q <= flipped[KEY_W-1:0];
      s4_read_req_q <= '{
          cpl_tag: '0,
          lane: s3_q.lane,
          tree: s3_q.tree,
          level: s3_q.level,
          row: s3_q.row,
          slot: s3_q.slot,
          addr: {s3_q.read_addr, READ_ADDR_LSB'(0)}
      };
      s4_cpl_q <= '{
          cmd_id: s3_q.cmd_id,
          status: s3_q.status,
          opcode: s3_q.opcode,
          packets: '0,
          bytes: '0,
          batch_held: s3_q.held,
          batch_abort: s3_q.rollback,
          ovf_pair: s3_q.pair
      };
    end
  end

  // completion tag
  // the completion writer places every record in the next entry of its buffer, so the count of
  // records modulo the buffer size names the entry of this command's completion
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_tag_q <= '0;
    end else if (s4_done) begin
      cpl_tag_q <= (cpl_tag_q == TAG_LAST) ? '0 : cpl_tag_q + 1'b1;
    end
  end

  // token push, commit and rollback
  // a batch ended by a NOP commits without a push, and a failing command rolls back without one
  always_comb begin
    tok_token = s4_token_q;
    tok_token.cpl_tag = cpl_tag_q;
    read_req = s4_read_req_q;
    read_req.cpl_tag = cpl_tag_q;
  end

  assign tok_push = s4_done && s4_push_q;
  assign tok_commit = s4_done && s4_commit_q;
  assign tok_rollback = s4_done && s4_rollback_q;
  assign mask_push = s4_done && s4_pair_q;
  assign mask_data = s4_mask_q;
  assign read_req_valid = s4_done && s4_read_q;

  // open fence or flush
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      barrier_open_q <= 1'b0;
    end else if (tok_push && s4_barrier_q) begin
      barrier_open_q <= 1'b1;
    end else if (barrier_done) begin
      barrier_open_q <= 1'b0;
    end
  end

  // completion register, loaded as the token is committed
  always_ff @(posedge clk) begin
    if (s4_done) begin
      cpl_data   <= s4_cpl_q;
      s5_index_q <= s4_index_q;
    end
  end

  assign cpl_valid = s5_valid_q;
  assign idle = !s1_valid_q && !first_valid_q && !s2_valid_q && !s3_valid_q && !s4_valid_q
      && !s5_valid_q;

  logic unused_codeword;
  assign unused_codeword = ^{part_codeword, s2_q.opcode[7]};

`ifndef SYNTHESIS
  logic [INDEX_W-1:0] last_cpl_index_q;
  logic last_cpl_pair_q;
  logic cpl_seen_q;
  logic [3:0] in_flight_q;
  logic [3:0] stage_entries;
  logic [BATCH_W-1:0] uncommitted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_seen_q <= 1'b0;
      last_cpl_index_q <= '0;
      last_cpl_pair_q <= 1'b0;
    end else if (cpl_valid && cpl_ready) begin
      cpl_seen_q <= 1'b1;
      last_cpl_index_q <= s5_index_q;
      last_cpl_pair_q <= cpl_data.ovf_pair;
    end
  end

  // ring entries held in the stages, two for a stage that holds an overflow write
  assign stage_entries = 4'(s1_valid_q) + 4'(first_valid_q)
      + (s2_valid_q ? 4'd1 + 4'(s2_q.pair) : 4'd0)
      + (s3_valid_q ? 4'd1 + 4'(s3_q.pair) : 4'd0)
      + (s4_valid_q ? 4'd1 + 4'(s4_cpl_q.ovf_pair) : 4'd0)
      + (s5_valid_q ? 4'd1 + 4'(cpl_data.ovf_pair) : 4'd0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + 4'(cmd_valid && cmd_ready)
          - ((cpl_valid && cpl_ready) ? 4'd1 + 4'(cpl_data.ovf_pair) : 4'd0);
    end
  end

  // every accepted entry is counted in a stage until its completion is taken
  nothing_lost :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight_q == stage_entries);

  s1_held :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid_q && !s1_advance |=> $stable(
      {s1_valid_q, s1_cmd_q, s1_index_q}
  ));

  first_held :
  assert property (@(posedge clk) disable iff (!rst_n) first_valid_q && !s2_load |=> $stable(
      {first_valid_q, first_q, first_checks_q}
  ));

  first_is_overflow_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_valid_q |-> first_q.opcode == ery_pkg::OP_OVF_WR && !first_checks_q.bus_error);

  s2_held :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid_q && !s3_ready |=> $stable(
      {s2_valid_q, s2_q, s2_checks_q, s2_part_check_q}
  ));

  s3_held :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid_q && !s4_ready |=> $stable(
      {s3_valid_q, s3_q}
  ));

  s4_held :
  assert property (@(posedge clk) disable iff (!rst_n) s4_valid_q && !s4_done |=> $stable(
      {s4_valid_q, s4_push_q, s4_token_q, s4_mask_q, s4_read_req_q, s4_cpl_q}
  ));

  cpl_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && !cpl_ready |=> cpl_valid && $stable(
      cpl_data
  ));

  push_with_space :
  assert property (@(posedge clk) disable iff (!rst_n) tok_push |-> tok_space);

  mask_push_with_token :
  assert property (@(posedge clk) disable iff (!rst_n)
      mask_push |-> tok_push && mask_space && tok_token.op == ery_pkg::TOK_OVF_WR);

  overflow_token_with_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      tok_push && tok_token.op == ery_pkg::TOK_OVF_WR |-> mask_push);

  read_request_with_token :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_req_valid |-> read_req_ready && tok_push && tok_commit
      && tok_token.op == ery_pkg::TOK_READ);

  read_token_with_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      tok_push && tok_token.op == ery_pkg::TOK_READ |-> read_req_valid);

  read_alone :
  assert property (@(posedge clk) disable iff (!rst_n) read_req_valid |-> uncommitted_q == '0);

  push_only_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      tok_push |-> s4_cpl_q.status == ery_pkg::ST_OK);

  // a batch holds its uncommitted tokens until one command commits or rolls back all of them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uncommitted_q <= '0;
    end else if (tok_commit || tok_rollback) begin
      uncommitted_q <= '0;
    end else if (tok_push) begin
      uncommitted_q <= uncommitted_q + 1'b1;
    end
  end

  batch_within_largest :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(uncommitted_q) + 32'(tok_push) <= CFG.max_batch && batch_tokens_q <= BATCH_FULL);

  commit_or_rollback :
  assert property (@(posedge clk) disable iff (!rst_n) !(tok_commit && tok_rollback));

  rollback_without_push :
  assert property (@(posedge clk) disable iff (!rst_n) tok_rollback |-> !tok_push);

  commit_has_tokens :
  assert property (@(posedge clk) disable iff (!rst_n)
      tok_commit |-> tok_push || uncommitted_q != '0);

  held_only_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && cpl_data.batch_held |-> cpl_data.status == ery_pkg::ST_OK
      && !cpl_data.batch_abort);

  one_barrier_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      tok_push && s4_barrier_q |-> !barrier_open_q);

  barrier_done_when_open :
  assert property (@(posedge clk) disable iff (!rst_n) barrier_done |-> barrier_open_q);

  cpl_in_ring_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && cpl_ready && cpl_seen_q
      |-> s5_index_q == last_cpl_index_q + 16'd1 + 16'(last_cpl_pair_q)
      || s5_index_q <= 16'(last_cpl_pair_q));
`endif

endmodule
