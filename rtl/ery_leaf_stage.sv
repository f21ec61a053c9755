module ery_leaf_stage #(
    parameter ery_pkg::ery_cfg_t CFG = ery_pkg::CFG_FULL,
    parameter int unsigned LANE = 0,
    parameter int unsigned TREE = 0,
    parameter type slot_t = ery_pkg::slot_t,
    parameter type walk_t = ery_pkg::walk_t,
    parameter type tree_res_t = ery_pkg::tree_res_t,
    parameter type scrub_check_t = ery_pkg::scrub_check_t,
    parameter type read_capture_t = ery_pkg::read_capture_t
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  slot_t                                  slot_i,
    input  walk_t                                  walk_i,
    input  ery_pkg::key_t                          key_i,
    input  logic          [ery_pkg::PROFILE_W-1:0] profile_i,
    output tree_res_t                              tree_res_o,
    output scrub_check_t                           scrub_check_o,
    output read_capture_t                          read_capture_o
);

  localparam int unsigned SLOTS = CFG.leaf_slots;
  localparam int unsigned RULE_W = ery_pkg::RULE_W;
  localparam int unsigned RULE_CW_W = ery_pkg::RULE_CW_W;
  localparam int unsigned ROW_W = ery_pkg::ROW_W;
  localparam int unsigned FLOW_W = ery_pkg::FLOW_W;
  localparam int unsigned FIELDS = 7;
  localparam int unsigned SYNDROME_W = ery_pkg::RULE_R + 1;
  localparam int unsigned CHECK_GROUPS = 4;
  localparam int unsigned GROUP_W = (RULE_CW_W + CHECK_GROUPS - 1) / CHECK_GROUPS;
  localparam int unsigned DEPTH = CFG.leaf_rows;
  localparam int unsigned ADDR_W = ery_pkg::clog2_min1(DEPTH);

  // a single error gives odd parity and a syndrome no larger than the highest column in use, which
  // covers the parity bit (zero), the check bits (powers of two) and every data column
  localparam logic [SYNDROME_W-2:0] COLUMN_MAX = (SYNDROME_W - 1)'(RULE_W + ery_pkg::RULE_R);

  // leaf errors report level 12, one past the deepest node level of the format
  localparam logic [ery_pkg::LEVEL_W-1:0] LEAF_LEVEL = ery_pkg::LEVEL_W'(ery_pkg::MAX_LEVELS_C + 1);

  if (TREE >= CFG.trees || SLOTS != 8) begin : g_bad_config
    $error("ery_leaf_stage: tree %0d or %0d slots outside the configuration", TREE, SLOTS);
  end

  localparam int unsigned FIELD_MAX_W = 128;
  localparam int unsigned PREFIX_LEN_W = 8;
  localparam int unsigned CTX_W = $bits(key_i.ctx);
  localparam int unsigned IP_W = $bits(key_i.src_addr);
  localparam int unsigned PORT_W = $bits(key_i.src_port);
  localparam int unsigned PROTO_W = $bits(key_i.proto);
  localparam int unsigned TCLASS_W = $bits(key_i.tclass);

  function automatic logic prefix_match(logic [FIELD_MAX_W-1:0] key_field,
                                        logic [FIELD_MAX_W-1:0] rule_field,
                                        logic [PREFIX_LEN_W-1:0] len, int unsigned width);
    logic [FIELD_MAX_W-1:0] mask;
    mask = ~({FIELD_MAX_W{1'b1}} >> len);
    mask = mask >> (FIELD_MAX_W - width);
    return ((key_field ^ rule_field) & mask) == '0;
  endfunction

  ery_pkg::token_t token;
  ery_pkg::scrub_rd_t scrub;
  ery_pkg::read_arg_t read_arg;
  logic [ROW_W-1:0] init_row;
  logic slot_write;
  logic row_init;
  logic row_read;
  logic row_scrub;
  logic row_capture;

  logic [SLOTS-1:0] ram_en;
  logic [SLOTS-1:0] ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [RULE_CW_W-1:0] ram_wdata;
  logic [RULE_CW_W-1:0] ram_rdata[SLOTS];

  logic read_q;
  walk_t walk_read_q;
  ery_pkg::rule_t rule[SLOTS];
  logic [SYNDROME_W-1:0] partial_syndrome[SLOTS][CHECK_GROUPS];
  logic [FIELDS-1:0] field_match[SLOTS];
  logic [SLOTS-1:0] profile_match;

  walk_t walk_compare_q;
  logic check_q;
  logic [SLOTS-1:0] valid_q;
  logic [SYNDROME_W-1:0] partial_syndrome_q[SLOTS][CHECK_GROUPS];
  logic [FIELDS-1:0] field_match_q[SLOTS];
  logic [SLOTS-1:0] profile_match_q;
  logic [FLOW_W-1:0] flow_q[SLOTS];
  logic [SLOTS-1:0] slot_hit;

  walk_t walk_reduce_q;
  logic [SLOTS-1:0] slot_hit_q;
  logic [SLOTS-1:0] slot_err_q;
  logic [FLOW_W-1:0] flow_reduce_q[SLOTS];
  logic [FLOW_W-1:0] hit_flow_q;
  logic [FLOW_W-1:0] hit_flow;
  logic [SYNDROME_W-1:0] syndrome[SLOTS];
  logic [SLOTS-1:0] slot_err;
  logic [SLOTS-1:0] slot_single;
  logic [SLOTS-1:0] slot_uncorrectable;
  logic [SLOTS-1:0] slot_uncorrectable_q;

  logic scrub_read_q;
  logic scrub_reduce_q;
  logic [RULE_CW_W-1:0] scrub_codeword_q[SLOTS];
  logic [ery_pkg::SLOT_W-1:0] fix_slot;
  logic scrub_valid_q;
  logic [SLOTS-1:0] scrub_single_q;
  logic [SLOTS-1:0] scrub_uncorrectable_q;
  logic [ery_pkg::SLOT_W-1:0] scrub_fix_slot_q;
  logic [RULE_CW_W-1:0] scrub_fix_codeword_q;

  logic capture_read_q;
  logic capture_reduce_q;
  logic capture_valid_q;
  logic [ery_pkg::SLOT_W-1:0] capture_read_slot_q;
  logic [ery_pkg::SLOT_W-1:0] capture_reduce_slot_q;
  logic [RULE_CW_W-1:0] capture_codeword_q;

  logic any_err;
  logic any_hit;
  logic conflict;
  logic [ery_pkg::SLOT_W-1:0] err_slot;
  tree_res_t tree_res_next;

  // slot decode
  assign token = ery_pkg::slot_token(slot_i);
  assign init_row = ery_pkg::slot_init_row(slot_i);
  assign scrub = ery_pkg::slot_scrub_rd(slot_i);
  assign read_arg = ery_pkg::token_read_arg(token);
  assign slot_write = ery_pkg::slot_writes(
      slot_i
  ) && (token.op == ery_pkg::TOK_SLOT_WR) && (token.tree == ery_pkg::TREE_W'(TREE));
  assign row_init = (slot_i.kind == ery_pkg::SLOT_INIT) && (init_row < ROW_W'(DEPTH));
  assign row_read = walk_i.at_leaf;
  assign row_scrub = (slot_i.kind == ery_pkg::SLOT_SCRUB_RD) && (scrub.row < ROW_W'(DEPTH));
  assign row_capture = (slot_i.kind == ery_pkg::SLOT_TOKEN) && (token.op == ery_pkg::TOK_READ) &&
      (read_arg.lane == 1'(LANE)) && (token.tree == ery_pkg::TREE_W'(TREE)) &&
      (token.level == LEAF_LEVEL);

  // rule-slot reads
  // writes and reads share the first cycle, as in the node stages
  always_comb begin
    if (row_init) begin
      ram_addr = ADDR_W'(init_row);
    end else if (slot_write || row_capture) begin
      ram_addr = ADDR_W'(token.row);
    end else if (row_scrub) begin
      ram_addr = ADDR_W'(scrub.row);
    end else begin
      ram_addr = ADDR_W'(walk_i.row);
    end
  end

  assign ram_wdata = row_init ? '0 : token.data;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_ram
    // idle during reset, as in the node stages
    assign ram_we[s] = rst_n && (row_init || (slot_write && token.slot == ery_pkg::SLOT_W'(s)));
    assign ram_en[s] = rst_n && (row_read || row_scrub || ram_we[s] ||
        (row_capture && token.slot == ery_pkg::SLOT_W'(s)));

    ery_ram_sp #(
        .WIDTH(RULE_CW_W),
        .DEPTH(DEPTH),
        .FLOP_MAX_BITS(CFG.flop_ram_max_bits)
    ) u_rules (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (ram_en[s]),
        .we   (ram_we[s]),
        .addr (ram_addr),
        .wdata(ram_wdata),
        .rdata(ram_rdata[s])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
      scrub_read_q <= 1'b0;
      walk_read_q <= '0;
    end else begin
      read_q <= row_read;
      scrub_read_q <= row_scrub;
      walk_read_q <= walk_i;
    end
  end

  // prefix compare and partial check
  // the syndrome is linear in the codeword, so each group decodes only its own bits and the
  // reduce cycle XORs the groups together, which keeps the full check out of the read cycle
  for (genvar s = 0; s < SLOTS; s++) begin : g_compare
    assign rule[s] = ery_pkg::rule_t'(ram_rdata[s][RULE_W-1:0]);

    for (genvar g = 0; g < CHECK_GROUPS; g++) begin : g_group
      localparam int unsigned LOW = g * GROUP_W;
      localparam int unsigned SPAN = (RULE_CW_W - LOW < GROUP_W) ? RULE_CW_W - LOW : GROUP_W;
      localparam logic [RULE_CW_W-1:0] MASK = (((RULE_CW_W)'(1) << SPAN) - 1'b1) << LOW;

      logic [RULE_W-1:0] checked_data;
      logic err_any;
      logic err_single;
      logic err_double;
      logic unused_check;

      ery_secded_dec #(
          .DATA_W(RULE_W)
      ) u_check (
          .codeword  (ram_rdata[s] & MASK),
          .data      (checked_data),
          .syndrome  (partial_syndrome[s][g]),
          .err_any   (err_any),
          .err_single(err_single),
          .err_double(err_double)
      );

      assign unused_check = ^{checked_data, err_any, err_single, err_double};
    end

    assign field_match[s][6] = prefix_match(
        FIELD_MAX_W'(key_i.ctx),
        FIELD_MAX_W'(rule[s].value.ctx),
        PREFIX_LEN_W'(rule[s].lens.ctx_len),
        CTX_W
    );
    assign field_match[s][5] = prefix_match(
        FIELD_MAX_W'(key_i.src_addr),
        FIELD_MAX_W'(rule[s].value.src_addr),
        PREFIX_LEN_W'(rule[s].lens.src_len),
        IP_W
    );
    assign field_match[s][4] = prefix_match(
        FIELD_MAX_W'(key_i.dst_addr),
        FIELD_MAX_W'(rule[s].value.dst_addr),
        PREFIX_LEN_W'(rule[s].lens.dst_len),
        IP_W
    );
    assign field_match[s][3] = prefix_match(
        FIELD_MAX_W'(key_i.src_port),
        FIELD_MAX_W'(rule[s].value.src_port),
        PREFIX_LEN_W'(rule[s].lens.sport_len),
        PORT_W
    );
    assign field_match[s][2] = prefix_match(
        FIELD_MAX_W'(key_i.dst_port),
        FIELD_MAX_W'(rule[s].value.dst_port),
        PREFIX_LEN_W'(rule[s].lens.dport_len),
        PORT_W
    );
    assign field_match[s][1] = prefix_match(
        FIELD_MAX_W'(key_i.proto),
        FIELD_MAX_W'(rule[s].value.proto),
        PREFIX_LEN_W'(rule[s].lens.proto_len),
        PROTO_W
    );
    assign field_match[s][0] = prefix_match(
        FIELD_MAX_W'(key_i.tclass),
        FIELD_MAX_W'(rule[s].value.tclass),
        PREFIX_LEN_W'(rule[s].lens.tclass_len),
        TCLASS_W
    );

    assign profile_match[s] = rule[s].profile == profile_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_compare_q <= '0;
      check_q <= 1'b0;
      valid_q <= '0;
    end else begin
      walk_compare_q <= walk_read_q;
      check_q <= read_q;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        valid_q[s] <= read_q && rule[s].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_q) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        field_match_q[s] <= field_match[s];
        profile_match_q[s] <= profile_match[s];
        flow_q[s] <= rule[s].flow;
      end
    end
    if (read_q || scrub_read_q) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        partial_syndrome_q[s] <= partial_syndrome[s];
      end
    end
  end

  // a scrub read keeps every slot's codeword until its check is known, because the one to correct
  // cannot be chosen in the read cycle without lengthening the worst path of the stage. A read token
  // parks its slot's codeword in the same register for the same reason, and is selected a cycle later.
  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (scrub_read_q || (capture_read_q && capture_read_slot_q == ery_pkg::SLOT_W'(s))) begin
        scrub_codeword_q[s] <= ram_rdata[s];
      end
    end
  end

  // per-slot reduce
  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      syndrome[s] = '0;
      for (int unsigned g = 0; g < CHECK_GROUPS; g++) begin
        syndrome[s] ^= partial_syndrome_q[s][g];
      end
      slot_err[s] = check_q && (|syndrome[s]);
      slot_single[s] = syndrome[s][SYNDROME_W-1] && (syndrome[s][SYNDROME_W-2:0] <= COLUMN_MAX);
      slot_uncorrectable[s] = (|syndrome[s]) && !slot_single[s];
    end
  end

  always_comb begin
    hit_flow = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      slot_hit[s] = valid_q[s] && profile_match_q[s] && (&field_match_q[s]);
      if (slot_hit[s]) begin
        hit_flow = hit_flow | flow_q[s];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_reduce_q <= '0;
      slot_hit_q <= '0;
      slot_err_q <= '0;
      slot_uncorrectable_q <= '0;
    end else begin
      walk_reduce_q <= walk_compare_q;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        slot_hit_q[s] <= slot_hit[s];
      end
      slot_err_q <= slot_err;
      slot_uncorrectable_q <= {SLOTS{check_q}} & slot_uncorrectable;
    end
  end

  always_ff @(posedge clk) begin
    hit_flow_q <= hit_flow;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      flow_reduce_q[s] <= flow_q[s];
    end
  end

  // tree result
  // a hitting slot whose flow differs from the OR of all hitting flows marks a conflict, which
  // takes eight comparators instead of 28
  always_comb begin
    any_hit  = |slot_hit_q;
    any_err  = walk_reduce_q.ecc_err || (|slot_err_q);
    conflict = 1'b0;
    err_slot = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (slot_hit_q[s] && flow_reduce_q[s] != hit_flow_q) begin
        conflict = 1'b1;
      end
    end
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (slot_err_q[s]) begin
        err_slot = ery_pkg::SLOT_W'(s);
      end
    end

    tree_res_next = '0;
    tree_res_next.read_here = walk_reduce_q.read_here;
    if (any_err) begin
      tree_res_next.ecc_err = 1'b1;
      if (walk_reduce_q.ecc_err) begin
        tree_res_next.err_level = walk_reduce_q.err_level;
        tree_res_next.err_row = walk_reduce_q.err_row;
        tree_res_next.err_uncorrectable = walk_reduce_q.err_uncorrectable;
      end else begin
        tree_res_next.err_level = LEAF_LEVEL;
        tree_res_next.err_row = walk_reduce_q.row;
        tree_res_next.err_slot = err_slot;
        tree_res_next.err_uncorrectable = slot_uncorrectable_q[err_slot];
      end
    end else if (any_hit) begin
      tree_res_next.hit = 1'b1;
      tree_res_next.conflict = conflict;
      tree_res_next.flow = hit_flow_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_res_o <= '0;
    end else begin
      tree_res_o <= tree_res_next;
    end
  end

  // scrub check
  always_comb begin
    fix_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (slot_single[s]) begin
        fix_slot = ery_pkg::SLOT_W'(s);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_reduce_q <= 1'b0;
      scrub_valid_q <= 1'b0;
      scrub_single_q <= '0;
      scrub_uncorrectable_q <= '0;
    end else begin
      scrub_reduce_q <= scrub_read_q;
      scrub_valid_q <= scrub_reduce_q;
      scrub_single_q <= scrub_reduce_q ? slot_single : '0;
      scrub_uncorrectable_q <= scrub_reduce_q ? slot_uncorrectable : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (scrub_reduce_q) begin
      scrub_fix_slot_q <= fix_slot;
      scrub_fix_codeword_q <= scrub_codeword_q[fix_slot];
    end
  end

  // read capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_read_q   <= 1'b0;
      capture_reduce_q <= 1'b0;
      capture_valid_q  <= 1'b0;
    end else begin
      capture_read_q   <= row_capture;
      capture_reduce_q <= capture_read_q;
      capture_valid_q  <= capture_reduce_q;
    end
  end

  always_ff @(posedge clk) begin
    if (row_capture) begin
      capture_read_slot_q <= token.slot;
    end
    if (capture_read_q) begin
      capture_reduce_slot_q <= capture_read_slot_q;
    end
    if (capture_reduce_q) begin
      capture_codeword_q <= scrub_codeword_q[capture_reduce_slot_q];
    end
  end

  // the lane ORs the captures of all trees, so an idle one drives zero
  assign read_capture_o.valid = capture_valid_q;
  assign read_capture_o.codeword = capture_valid_q ? capture_codeword_q : '0;

  always_comb begin
    scrub_check_o = '0;
    scrub_check_o.valid = scrub_valid_q;
    scrub_check_o.single = ery_pkg::LEAF_SLOTS_C'(scrub_single_q);
    scrub_check_o.uncorrectable = ery_pkg::LEAF_SLOTS_C'(scrub_uncorrectable_q);
    scrub_check_o.fix = |scrub_single_q;
    scrub_check_o.fix_slot = scrub_fix_slot_q;
    scrub_check_o.fix_codeword = scrub_fix_codeword_q;
  end

  logic unused_leaf;
  assign unused_leaf = ^{
    scrub.found,
    scrub.tree,
    scrub.level,
    scrub.slot,
    scrub.codeword,
    read_arg.flow,
    token.cpl_tag,
    token.last,
    token.batch_len,
    walk_reduce_q.walking,
    walk_reduce_q.at_leaf
  };

`ifndef SYNTHESIS
  bubble_never_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|(ram_en & ~ram_we)) |-> walk_i.at_leaf || row_scrub || row_capture);

  never_write_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) row_capture |-> ram_we == '0);

  capture_row_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) row_capture |-> token.row < ROW_W'(DEPTH));

  capture_beside_nothing_else :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_capture |-> !row_scrub && !row_read && !row_init);

  scrub_never_beside_key :
  assert property (@(posedge clk) disable iff (!rst_n) !(row_scrub && walk_i.at_leaf));

  only_keys_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      (walk_i.at_leaf || walk_i.walking || walk_i.ecc_err) |-> slot_i.kind == ery_pkg::SLOT_KEY);

  no_walk_past_last_level :
  assert property (@(posedge clk) disable iff (!rst_n) !walk_i.walking);

  write_own_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|ram_we) |-> row_init || (ery_pkg::slot_writes(
      slot_i
  ) && token.op == ery_pkg::TOK_SLOT_WR && token.tree == ery_pkg::TREE_W'(TREE)));

  token_writes_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n) slot_write |-> $onehot(ram_we));

  write_row_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) slot_write |-> token.row < ROW_W'(DEPTH));

  read_row_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) row_read |-> walk_i.row < ROW_W'(DEPTH));

  hit_never_with_error :
  assert property (@(posedge clk) disable iff (!rst_n) !(tree_res_o.hit && tree_res_o.ecc_err));

  conflict_only_with_hit :
  assert property (@(posedge clk) disable iff (!rst_n) tree_res_o.conflict |-> tree_res_o.hit);

  flow_zero_unless_hit :
  assert property (@(posedge clk) disable iff (!rst_n) !tree_res_o.hit |-> tree_res_o.flow == '0);

  for (genvar s = 0; s < SLOTS; s++) begin : g_profile_checks
    hit_only_in_own_profile :
    assert property (@(posedge clk) disable iff (!rst_n) slot_hit_q[s] |-> $past(
        profile_match[s], 2
    ));
  end
`endif

endmodule
