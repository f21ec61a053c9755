module ery_node_stage #(
    parameter ery_pkg::ery_cfg_t CFG = ery_pkg::CFG_FULL,
    parameter int unsigned LANE = 0,
    parameter int unsigned TREE = 0,
    parameter int unsigned LEVEL = 1,
    parameter type slot_t = ery_pkg::slot_t,
    parameter type walk_t = ery_pkg::walk_t,
    parameter type scrub_check_t = ery_pkg::scrub_check_t,
    parameter type read_capture_t = ery_pkg::read_capture_t
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  slot_t                                  slot_i,
    input  walk_t                                  walk_i,
    input  ery_pkg::key_t                          key_i,
    input  logic          [ery_pkg::PROFILE_W-1:0] profile_i,
    output walk_t                                  walk_o,
    output scrub_check_t                           scrub_check_o,
    output read_capture_t                          read_capture_o
);

  localparam int unsigned NODE_W = ery_pkg::NODE_W;
  localparam int unsigned NODE_CW_W = ery_pkg::NODE_CW_W;
  localparam int unsigned ROW_W = ery_pkg::ROW_W;
  localparam int unsigned SYNDROME_W = ery_pkg::NODE_R + 1;
  localparam int unsigned DEPTH = ery_pkg::level_rows(CFG, LEVEL);
  localparam int unsigned ADDR_W = ery_pkg::clog2_min1(DEPTH);
  localparam bit LAST = (LEVEL == CFG.levels);

  if (TREE >= CFG.trees || LEVEL < 1 || LEVEL > CFG.levels) begin : g_bad_position
    $error("ery_node_stage: tree %0d level %0d outside the configuration", TREE, LEVEL);
  end

  ery_pkg::token_t token;
  ery_pkg::scrub_rd_t scrub;
  ery_pkg::read_arg_t read_arg;
  logic [ROW_W-1:0] init_row;
  logic node_write;
  logic node_init;
  logic node_read;
  logic node_scrub;
  logic node_capture;

  logic ram_en;
  logic ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [NODE_CW_W-1:0] ram_wdata;
  logic [NODE_CW_W-1:0] ram_rdata;

  walk_t walk_read_q;
  ery_pkg::node_t node;
  logic [NODE_W-1:0] checked_data;
  logic [SYNDROME_W-1:0] syndrome;
  logic node_err;
  logic err_single;
  logic err_double;

  walk_t walk_select_q;
  logic err_q;
  logic err_uncorrectable_q;
  ery_pkg::node_kind_e kind_q;
  logic [ery_pkg::THRESH_W-1:0] value_q;
  logic [ery_pkg::THRESH_W-1:0] threshold_q;
  logic [ROW_W-1:0] child_q;
  logic [ROW_W-1:0] child_next_q;

  logic go_right;
  walk_t walk_next;

  logic scrub_read_q;
  logic scrub_valid_q;
  logic scrub_single_q;
  logic scrub_uncorrectable_q;
  logic [NODE_CW_W-1:0] scrub_codeword_q;
  logic capture_read_q;
  logic capture_valid_q;

  // slot decode
  assign token = ery_pkg::slot_token(slot_i);
  assign scrub = ery_pkg::slot_scrub_rd(slot_i);
  assign read_arg = ery_pkg::token_read_arg(token);
  assign init_row = ery_pkg::slot_init_row(slot_i);
  assign node_write = ery_pkg::slot_writes(
      slot_i
  ) && (token.op == ery_pkg::TOK_NODE_WR) && (token.tree == ery_pkg::TREE_W'(TREE)) &&
      (token.level == ery_pkg::LEVEL_W'(LEVEL));
  assign node_init = (slot_i.kind == ery_pkg::SLOT_INIT) && (init_row < ROW_W'(DEPTH));
  assign node_read = walk_i.walking;
  assign node_scrub = (slot_i.kind == ery_pkg::SLOT_SCRUB_RD) && (scrub.row < ROW_W'(DEPTH));
  assign node_capture = (slot_i.kind == ery_pkg::SLOT_TOKEN) && (token.op == ery_pkg::TOK_READ) &&
      (read_arg.lane == 1'(LANE)) && (token.tree == ery_pkg::TREE_W'(TREE)) &&
      (token.level == ery_pkg::LEVEL_W'(LEVEL));

  // node read
  // tokens write in the stage cycle in which keys read, which keeps the port's accesses in slot
  // order without a bypass. the read data of a key one slot ahead of a write is captured at
  // the write's own clock edge, before the row changes
  always_comb begin
    if (node_init) begin
      ram_addr = ADDR_W'(init_row);
    end else if (node_write || node_capture) begin
      ram_addr = ADDR_W'(token.row);
    end else if (node_scrub) begin
      ram_addr = ADDR_W'(scrub.row);
    end else begin
      ram_addr = ADDR_W'(walk_i.row);
    end
  end

  // the port is held idle during reset, because the walk and slot registers may still hold
  // their power-up values until the first clock edge of reset clears them
  assign ram_en = rst_n && (node_read || node_scrub || node_capture || node_write || node_init);
  assign ram_we = rst_n && (node_write || node_init);
  assign ram_wdata = node_init ? '0 : token.data[NODE_CW_W-1:0];

  ery_ram_sp #(
      .WIDTH(NODE_CW_W),
      .DEPTH(DEPTH),
      .FLOP_MAX_BITS(CFG.flop_ram_max_bits)
  ) u_nodes (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_read_q <= '0;
    end else begin
      walk_read_q <= walk_i;
    end
  end

  // field select and check
  assign node = ery_pkg::node_t'(ram_rdata[NODE_W-1:0]);

  ery_secded_dec #(
      .DATA_W(NODE_W)
  ) u_check (
      .codeword  (ram_rdata),
      .data      (checked_data),
      .syndrome  (syndrome),
      .err_any   (node_err),
      .err_single(err_single),
      .err_double(err_double)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_select_q <= '0;
    end else begin
      walk_select_q <= walk_read_q;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_read_q.walking) begin
      err_q <= node_err;
      err_uncorrectable_q <= err_double;
      kind_q <= node.kind;
      value_q <= ery_pkg::key_dim(key_i, profile_i, node.dim);
      threshold_q <= node.threshold;
      child_q <= node.child;
      child_next_q <= node.child + 1'b1;
    end
  end

  // compare and next address
  assign go_right = (value_q > threshold_q);

  always_comb begin
    walk_next = walk_select_q;
    if (walk_select_q.walking) begin
      walk_next.walking = 1'b0;
      if (err_q) begin
        walk_next.ecc_err = 1'b1;
        walk_next.err_level = ery_pkg::LEVEL_W'(LEVEL);
        walk_next.err_row = walk_select_q.row;
        walk_next.err_uncorrectable = err_uncorrectable_q;
      end else begin
        unique case (kind_q)
          ery_pkg::NODE_LEAF: begin
            walk_next.at_leaf = 1'b1;
            walk_next.row = child_q;
          end
          ery_pkg::NODE_SPLIT_NODE: begin
            walk_next.walking = !LAST;
            walk_next.row = go_right ? child_next_q : child_q;
          end
          ery_pkg::NODE_SPLIT_LEAF: begin
            walk_next.at_leaf = 1'b1;
            walk_next.row = go_right ? child_next_q : child_q;
          end
          default: begin
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_o <= '0;
    end else begin
      walk_o <= walk_next;
    end
  end

  // scrub check and read capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_read_q <= 1'b0;
      scrub_valid_q <= 1'b0;
      scrub_single_q <= 1'b0;
      scrub_uncorrectable_q <= 1'b0;
      capture_read_q <= 1'b0;
      capture_valid_q <= 1'b0;
    end else begin
      scrub_read_q <= node_scrub;
      scrub_valid_q <= scrub_read_q;
      scrub_single_q <= scrub_read_q && err_single;
      scrub_uncorrectable_q <= scrub_read_q && err_double;
      capture_read_q <= node_capture;
      capture_valid_q <= capture_read_q;
    end
  end

  // a read token shares the scrub's codeword register, which adds no load on the RAM output
  always_ff @(posedge clk) begin
    if (scrub_read_q || capture_read_q) begin
      scrub_codeword_q <= ram_rdata;
    end
  end

  always_comb begin
    scrub_check_o = '0;
    scrub_check_o.valid = scrub_valid_q;
    scrub_check_o.single[0] = scrub_single_q;
    scrub_check_o.uncorrectable[0] = scrub_uncorrectable_q;
    scrub_check_o.fix = scrub_single_q;
    scrub_check_o.fix_codeword = ery_pkg::RULE_CW_W'(scrub_codeword_q);
  end

  // the lane ORs the captures of all trees, so an idle one drives zero
  assign read_capture_o.valid = capture_valid_q;
  assign read_capture_o.codeword = capture_valid_q ? ery_pkg::RULE_CW_W'(scrub_codeword_q) : '0;

  logic unused_node;
  assign unused_node = ^{
    scrub.found,
    scrub.tree,
    scrub.level,
    scrub.slot,
    scrub.codeword,
    token.slot,
    token.data[ery_pkg::RULE_CW_W-1:NODE_CW_W],
    read_arg.flow,
    token.cpl_tag,
    token.last,
    token.batch_len,
    checked_data,
    syndrome
  };

`ifndef SYNTHESIS
  bubble_never_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ram_en && !ram_we) |-> walk_i.walking || node_scrub || node_capture);

  never_write_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) node_capture |-> !ram_we);

  capture_row_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) node_capture |-> token.row < ROW_W'(DEPTH));

  scrub_never_beside_key :
  assert property (@(posedge clk) disable iff (!rst_n) !(node_scrub && walk_i.walking));

  only_keys_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_i.walking |-> slot_i.kind == ery_pkg::SLOT_KEY);

  write_own_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_we |-> node_init || (ery_pkg::slot_writes(
      slot_i
  ) && token.op == ery_pkg::TOK_NODE_WR && token.tree == ery_pkg::TREE_W'(TREE) &&
      token.level == ery_pkg::LEVEL_W'(LEVEL)));

  write_row_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) node_write |-> token.row < ROW_W'(DEPTH));

  read_row_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) node_read |-> walk_i.row < ROW_W'(DEPTH));

  walk_one_state :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {walk_o.walking, walk_o.at_leaf, walk_o.ecc_err}
  ));

  if (LAST) begin : g_last_checks
    no_split_node_at_last_level :
    assert property (@(posedge clk) disable iff (!rst_n)
        (walk_select_q.walking && !err_q) |-> kind_q != ery_pkg::NODE_SPLIT_NODE);
  end

  leaf_row_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (walk_o.at_leaf && !walk_select_q.at_leaf) |-> walk_o.row < ROW_W'(CFG.leaf_rows));
`endif

endmodule
