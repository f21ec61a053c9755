module ery_cmd_parse #(
    parameter ery_pkg::ery_cfg_t CFG = ery_pkg::CFG_FULL
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 inject_en,
    input  logic                                 cmd_valid,
    output logic                                 cmd_ready,
    input  logic            [ery_pkg::CMD_W-1:0] cmd_data,
    input  logic            [              15:0] cmd_index,
    input  logic                                 cmd_bus_error,
    input  logic                                 barrier_done,
    output logic                                 tok_push,
    output ery_pkg::token_t                      tok_token,
    input  logic                                 tok_space,
    output logic                                 tok_commit,
    output logic                                 tok_rollback,
    output logic                                 cpl_valid,
    input  logic                                 cpl_ready,
    output ery_pkg::cpl_t                        cpl_data,
    output logic                                 idle
);

  localparam int unsigned CMD_W = ery_pkg::CMD_W;
  localparam int unsigned INDEX_W = 16;
  localparam int unsigned LIMIT_W = 17;
  localparam int unsigned POS_W = 10;
  localparam int unsigned CW_W = ery_pkg::RULE_CW_W;
  localparam int unsigned LEVELS = 1 << ery_pkg::LEVEL_W;
  localparam int unsigned VALUE_LSB = 128;
  localparam int unsigned LENS_LSB = VALUE_LSB + ery_pkg::KEY_W;
  localparam int unsigned MASK_W = ery_pkg::MAX_TREES_C;
  localparam int unsigned BATCH_W = ery_pkg::BATCH_LEN_W;

  typedef logic [CMD_W-1:0] cmd_bits_t;
  typedef logic [LEVELS-1:0][LIMIT_W-1:0] limits_t;

  // reserved bits per opcode
  function automatic cmd_bits_t field(int unsigned dword, int unsigned msb, int unsigned lsb);
    cmd_bits_t bits;
    bits = '0;
    for (int unsigned i = lsb; i <= msb; i++) begin
      bits[32*dword+i] = 1'b1;
    end
    return bits;
  endfunction

  function automatic cmd_bits_t nop_reserved();
    return ~(field(0, 8, 0) | field(0, 31, 16));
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

  function automatic cmd_bits_t map_reserved();
    return ~(field(0, 8, 0) | field(0, 31, 16) | field(4, MASK_W - 1, 0));
  endfunction

  function automatic cmd_bits_t flush_reserved();
    return ~(field(0, 8, 0) | field(0, 31, 16) | field(3, ery_pkg::FLOW_W - 1, 0));
  endfunction

  localparam cmd_bits_t NOP_RESERVED = nop_reserved();
  localparam cmd_bits_t NODE_RESERVED = node_reserved();
  localparam cmd_bits_t SLOT_RESERVED = slot_reserved();
  localparam cmd_bits_t MAP_RESERVED = map_reserved();
  localparam cmd_bits_t FLUSH_RESERVED = flush_reserved();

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
  localparam logic [LIMIT_W-1:0] TREE_LIMIT = LIMIT_W'(CFG.trees);
  localparam logic [LIMIT_W-1:0] SLOT_LIMIT = LIMIT_W'(CFG.leaf_slots);
  localparam logic [ery_pkg::LEVEL_W-1:0] LAST_LEVEL = ery_pkg::LEVEL_W'(CFG.levels);
  localparam logic [MASK_W-1:0] TREE_MASK = MASK_W'((1 << CFG.trees) - 1);
  localparam logic [BATCH_W-1:0] BATCH_FULL = BATCH_W'(CFG.max_batch);

  typedef struct packed {
    logic bus_error;
    logic bad_opcode;
    logic not_supported;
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
    ery_pkg::token_op_e          token_op;
    logic                        node_write;
    logic                        slot_write;
    logic [ery_pkg::TREE_W-1:0]  tree;
    logic [ery_pkg::LEVEL_W-1:0] level;
    logic [ery_pkg::ROW_W-1:0]   row;
    logic [ery_pkg::SLOT_W-1:0]  slot;
    logic [1:0]                  inject_count;
    logic [POS_W-1:0]            inject_pos0;
    logic [POS_W-1:0]            inject_pos1;
    logic [ery_pkg::RULE_W-1:0]  payload;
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
    ery_pkg::token_op_e          token_op;
    logic                        node_write;
    logic [ery_pkg::TREE_W-1:0]  tree;
    logic [ery_pkg::LEVEL_W-1:0] level;
    logic [ery_pkg::ROW_W-1:0]   row;
    logic [ery_pkg::SLOT_W-1:0]  slot;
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
  logic s2_load;
  logic s3_load;
  logic s4_load;
  logic s4_done;
  logic s4_wait;

  // input stage
  logic [CMD_W-1:0] s1_cmd_q;
  logic [INDEX_W-1:0] s1_index_q;
  logic s1_bus_error_q;
  logic prev_ovf_wr_q;

  logic [5:0][31:0] dw;
  logic [7:0] opcode;
  logic chain;
  logic [ery_pkg::TREE_W-1:0] tree;
  logic [ery_pkg::LEVEL_W-1:0] level;
  logic [15:0] row;
  logic [ery_pkg::SLOT_W-1:0] slot;
  logic [POS_W-1:0] inject_pos0;
  logic [POS_W-1:0] inject_pos1;
  logic [1:0] inject_count;
  logic [ery_pkg::FLOW_W-1:0] flow;
  logic flow_valid;
  ery_pkg::node_t node;
  ery_pkg::rule_t rule;
  logic [MASK_W-1:0] live_mask;
  logic is_nop;
  logic is_node;
  logic is_slot;
  logic is_write;
  logic is_map;
  logic is_fence;
  logic is_flush;
  logic is_read;
  ery_pkg::token_op_e token_op;
  logic [ery_pkg::RULE_W-1:0] payload;
  logic [LIMIT_W-1:0] inject_limit;
  logic threshold_wide;
  checks_t checks;
  checked_t checked;

  // check stage
  checks_t s2_checks_q;
  checked_t s2_q;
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
  logic [CW_W-1:0] s2_codeword;

  // encode stage
  encoded_t s3_q;
  logic [CW_W-1:0] flip;

  // token stage
  logic s4_push_q;
  logic s4_commit_q;
  logic s4_rollback_q;
  logic s4_barrier_q;
  logic barrier_open_q;
  ery_pkg::token_t s4_token_q;
  ery_pkg::cpl_t s4_cpl_q;
  logic [INDEX_W-1:0] s4_index_q;

  // completion stage
  logic [INDEX_W-1:0] s5_index_q;

  // stage flow
  assign s5_ready  = !s5_valid_q || cpl_ready;
  assign s4_wait   = s4_barrier_q && barrier_open_q;
  assign s4_done   = s4_valid_q && s5_ready && (!s4_push_q || tok_space) && !s4_wait;
  assign s4_ready  = !s4_valid_q || s4_done;
  assign s3_ready  = !s3_valid_q || s4_ready;
  assign s2_ready  = !s2_valid_q || s3_ready;
  assign s1_ready  = !s1_valid_q || s2_ready;
  assign s1_load   = cmd_valid && s1_ready;
  assign s2_load   = s1_valid_q && s2_ready;
  assign s3_load   = s2_valid_q && s3_ready;
  assign s4_load   = s3_valid_q && s4_ready;
  assign cmd_ready = s1_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
    end else begin
      if (s1_ready) begin
        s1_valid_q <= cmd_valid;
      end
      if (s2_ready) begin
        s2_valid_q <= s1_valid_q;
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
  assign rule.value = s1_cmd_q[VALUE_LSB+:ery_pkg::KEY_W];
  assign rule.lens = s1_cmd_q[LENS_LSB+:ery_pkg::LENS_W];

  assign live_mask = dw[4][MASK_W-1:0];

  assign is_nop = (opcode == ery_pkg::OP_NOP);
  assign is_node = (opcode == ery_pkg::OP_NODE_WR);
  assign is_slot = (opcode == ery_pkg::OP_SLOT_WR);
  assign is_write = is_node || is_slot;
  assign is_map = (opcode == ery_pkg::OP_MAP_WR);
  assign is_fence = (opcode == ery_pkg::OP_FENCE);
  assign is_flush = (opcode == ery_pkg::OP_FLUSH);
  assign is_read = (opcode == ery_pkg::OP_READ);
  assign inject_limit = is_node ? LIMIT_W'(ery_pkg::NODE_CW_W) : LIMIT_W'(ery_pkg::RULE_CW_W);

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
    checks.bad_opcode = (opcode > ery_pkg::OP_FLUSH)
        || (opcode == ery_pkg::OP_OVF_MASK && !prev_ovf_wr_q);
    checks.not_supported = !(is_nop || is_write || is_map || is_fence || is_flush);

    unique case (1'b1)
      is_node:  checks.reserved = |(s1_cmd_q & NODE_RESERVED);
      is_slot:  checks.reserved = |(s1_cmd_q & SLOT_RESERVED);
      is_map:   checks.reserved = |(s1_cmd_q & MAP_RESERVED);
      is_flush: checks.reserved = |(s1_cmd_q & FLUSH_RESERVED);
      default:  checks.reserved = |(s1_cmd_q & NOP_RESERVED);
    endcase

    checks.bad_batch = chain && (is_nop || is_fence || is_flush || is_read);

    if (is_write) begin
      checks.bad_tree = (LIMIT_W'(tree) >= TREE_LIMIT);
      checks.bad_inject = (inject_count == 2'd3)
          || (inject_count != 2'd0 && !inject_en)
          || (inject_count != 2'd0 && LIMIT_W'(inject_pos0) >= inject_limit)
          || (inject_count == 2'd2 && LIMIT_W'(inject_pos1) >= inject_limit);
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

    if (is_map) begin
      checks.bad_tree = |(live_mask & ~TREE_MASK);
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
      is_node:  payload = ery_pkg::RULE_W'(node);
      is_slot: begin
        token_op = ery_pkg::TOK_SLOT_WR;
        payload  = rule;
      end
      is_map: begin
        token_op = ery_pkg::TOK_MAP_WR;
        payload  = ery_pkg::RULE_W'(live_mask);
      end
      is_fence: token_op = ery_pkg::TOK_FENCE;
      is_flush: begin
        token_op = ery_pkg::TOK_FLUSH;
        payload  = ery_pkg::RULE_W'(flow);
      end
      default:  ;
    endcase
  end

  assign checked = '{
          index: s1_index_q,
          cmd_id: dw[0][31:16],
          opcode: opcode,
          chain: chain,
          issues_token: is_write || is_map || is_fence || is_flush,
          barrier: is_fence || is_flush,
          token_op: token_op,
          node_write: is_node,
          slot_write: is_slot,
          tree: tree,
          level: level,
          row: row[ery_pkg::ROW_W-1:0],
          slot: is_node ? '0 : slot,
          inject_count: inject_count,
          inject_pos0: inject_pos0,
          inject_pos1: inject_pos1,
          payload: payload
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_ovf_wr_q <= 1'b0;
    end else if (s2_load) begin
      prev_ovf_wr_q <= !s1_bus_error_q && (opcode == ery_pkg::OP_OVF_WR);
    end
  end

  always_ff @(posedge clk) begin
    if (s2_load) begin
      s2_checks_q <= checks;
      s2_q        <= checked;
    end
  end

  // status, first failing check wins
  always_comb begin
    s2_checks = s2_checks_q;
    s2_checks.batch_too_long = s2_q.issues_token && (batch_tokens_q == BATCH_FULL);
  end

  always_comb begin
    priority casez (s2_checks)
      15'b1??????????????: check_status = ery_pkg::ST_BUS_ERROR;
      15'b01?????????????: check_status = ery_pkg::ST_BAD_OPCODE;
      15'b001????????????: check_status = ery_pkg::ST_NOT_SUPPORTED;
      15'b0001???????????: check_status = ery_pkg::ST_RESERVED;
      15'b00001??????????: check_status = ery_pkg::ST_BAD_TREE;
      15'b000001?????????: check_status = ery_pkg::ST_BAD_LEVEL;
      15'b0000001????????: check_status = ery_pkg::ST_BAD_ROW;
      15'b00000001???????: check_status = ery_pkg::ST_BAD_SLOT;
      15'b000000001??????: check_status = ery_pkg::ST_BAD_NODE;
      15'b0000000001?????: check_status = ery_pkg::ST_BAD_CHILD;
      15'b00000000001????: check_status = ery_pkg::ST_BAD_PREFIX;
      15'b000000000001???: check_status = ery_pkg::ST_BAD_FLOW;
      15'b0000000000001??: check_status = ery_pkg::ST_BAD_INJECT;
      15'b00000000000001?: check_status = ery_pkg::ST_BATCH_TOO_LONG;
      15'b000000000000001: check_status = ery_pkg::ST_BAD_BATCH;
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
      .data    (s2_q.payload),
      .codeword(rule_codeword)
  );

  // map, fence and flush tokens carry their field as it is, with no check bits
  assign s2_codeword = s2_q.node_write ? CW_W'(node_codeword)
      : s2_q.slot_write ? rule_codeword : CW_W'(s2_q.payload);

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
          token_op: s2_q.token_op,
          node_write: s2_q.node_write,
          tree: s2_q.tree,
          level: s2_q.level,
          row: s2_q.row,
          slot: s2_q.slot,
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

  // token and completion record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_push_q     <= 1'b0;
      s4_commit_q   <= 1'b0;
      s4_rollback_q <= 1'b0;
      s4_barrier_q  <= 1'b0;
    end else if (s4_load) begin
      s4_push_q     <= s3_q.push;
      s4_commit_q   <= s3_q.commit;
      s4_rollback_q <= s3_q.rollback;
      s4_barrier_q  <= s3_q.barrier;
    end
  end

  always_ff @(posedge clk) begin
    if (s4_load) begin
      s4_index_q <= s3_q.index;
      s4_token_q <= '{
          op: s3_q.token_op,
          tree: s3_q.tree,
          level: s3_q.level,
          row: s3_q.row,
          slot: s3_q.slot,
          data: s3_q.codeword ^ flip,
          cpl_tag: s3_q.index[ery_pkg::CPL_TAG_W-1:0],
          last: s3_q.commit,
          batch_len: ery_pkg::BATCH_LEN_W'(1)
      };
      s4_cpl_q <= '{
          cmd_id: s3_q.cmd_id,
          status: s3_q.status,
          opcode: s3_q.opcode,
          packets: '0,
          bytes: '0,
          batch_held: s3_q.held,
          batch_abort: s3_q.rollback
      };
    end
  end

  // token push, commit and rollback
  // a batch ended by a NOP commits without a push, and a failing command rolls back without one
  assign tok_push = s4_done && s4_push_q;
  assign tok_token = s4_token_q;
  assign tok_commit = s4_done && s4_commit_q;
  assign tok_rollback = s4_done && s4_rollback_q;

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
  assign idle = !s1_valid_q && !s2_valid_q && !s3_valid_q && !s4_valid_q && !s5_valid_q;

`ifndef SYNTHESIS
  logic [INDEX_W-1:0] last_cpl_index_q;
  logic cpl_seen_q;
  logic [2:0] in_flight_q;
  logic [BATCH_W-1:0] uncommitted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_seen_q <= 1'b0;
      last_cpl_index_q <= '0;
    end else if (cpl_valid && cpl_ready) begin
      cpl_seen_q <= 1'b1;
      last_cpl_index_q <= s5_index_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + 3'(cmd_valid && cmd_ready) - 3'(cpl_valid && cpl_ready);
    end
  end

  // every accepted command holds exactly one stage until its completion is taken
  nothing_lost :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight_q == 3'($countones(
      {s1_valid_q, s2_valid_q, s3_valid_q, s4_valid_q, s5_valid_q}
  )));

  s1_held :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid_q && !s2_ready |=> $stable(
      {s1_valid_q, s1_cmd_q, s1_index_q}
  ));

  s2_held :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid_q && !s3_ready |=> $stable(
      {s2_valid_q, s2_q, s2_checks_q}
  ));

  s3_held :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid_q && !s4_ready |=> $stable(
      {s3_valid_q, s3_q}
  ));

  s4_held :
  assert property (@(posedge clk) disable iff (!rst_n) s4_valid_q && !s4_done |=> $stable(
      {s4_valid_q, s4_push_q, s4_token_q, s4_cpl_q}
  ));

  cpl_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && !cpl_ready |=> cpl_valid && $stable(
      cpl_data
  ));

  push_with_space :
  assert property (@(posedge clk) disable iff (!rst_n) tok_push |-> tok_space);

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
      |-> s5_index_q == last_cpl_index_q + 1'b1 || s5_index_q == '0);
`endif

endmodule
