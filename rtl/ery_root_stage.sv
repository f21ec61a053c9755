module ery_root_stage #(
    parameter ery_pkg::ery_cfg_t CFG = ery_pkg::CFG_FULL,
    parameter int unsigned LANE = 0,
    parameter int unsigned TREE = 0,
    parameter type slot_t = ery_pkg::slot_t,
    parameter type walk_t = ery_pkg::walk_t,
    parameter type scrub_check_t = ery_pkg::scrub_check_t,
    parameter type read_capture_t = ery_pkg::read_capture_t
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  slot_t                                  slot_i,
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
  localparam int unsigned LEVEL1_ROWS = ery_pkg::level_rows(CFG, 1);

  if (TREE >= CFG.trees) begin : g_bad_tree
    $error("ery_root_stage: tree %0d outside the configured %0d trees", TREE, CFG.trees);
  end

  ery_pkg::token_t token;
  ery_pkg::scrub_rd_t scrub;
  ery_pkg::read_arg_t read_arg;
  logic is_key;
  logic read_here;
  logic root_write;
  logic root_scrub;
  logic root_capture;

  logic [NODE_CW_W-1:0] root_q;
  ery_pkg::node_t root;
  logic [NODE_W-1:0] checked_data;
  logic [SYNDROME_W-1:0] syndrome;
  logic root_err;
  logic err_single;
  logic err_double;

  logic key_q;
  logic read_here_q;
  logic err_q;
  logic err_uncorrectable_q;
  ery_pkg::node_kind_e kind_q;
  logic [ery_pkg::THRESH_W-1:0] value_q;
  logic [ery_pkg::THRESH_W-1:0] threshold_q;
  logic [ROW_W-1:0] child_q;
  logic [ROW_W-1:0] child_next_q;

  logic go_right;
  walk_t walk_next;

  logic scrub_valid_q;
  logic scrub_single_q;
  logic scrub_uncorrectable_q;
  logic [NODE_CW_W-1:0] scrub_codeword_q;
  logic capture_valid_q;

  // slot decode
  assign token = ery_pkg::slot_token(slot_i);
  assign scrub = ery_pkg::slot_scrub_rd(slot_i);
  assign read_arg = ery_pkg::token_read_arg(token);
  assign is_key = (slot_i.kind == ery_pkg::SLOT_KEY);
  assign read_here = (slot_i.kind == ery_pkg::SLOT_TOKEN) && (token.op == ery_pkg::TOK_READ) &&
      (read_arg.lane == 1'(LANE));
  assign root_capture = read_here && (token.tree == ery_pkg::TREE_W'(TREE)) && (token.level == '0);
  assign root_write = ery_pkg::slot_writes(
      slot_i
  ) && (token.op == ery_pkg::TOK_NODE_WR) && (token.tree == ery_pkg::TREE_W'(TREE)) &&
      (token.level == '0);
  assign root_scrub = (slot_i.kind == ery_pkg::SLOT_SCRUB_RD) && (scrub.row == '0);

  // root node register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_q <= '0;
    end else if (root_write) begin
      root_q <= token.data[NODE_CW_W-1:0];
    end
  end

  assign root = ery_pkg::node_t'(root_q[NODE_W-1:0]);

  ery_secded_dec #(
      .DATA_W(NODE_W)
  ) u_check (
      .codeword  (root_q),
      .data      (checked_data),
      .syndrome  (syndrome),
      .err_any   (root_err),
      .err_single(err_single),
      .err_double(err_double)
  );

  // field select
  // take the whole node with the key, because a root write one slot behind must not change
  // the threshold or child under its compare
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_q <= 1'b0;
      read_here_q <= 1'b0;
    end else begin
      key_q <= is_key;
      read_here_q <= read_here;
    end
  end

  always_ff @(posedge clk) begin
    if (is_key) begin
      err_q <= root_err;
      err_uncorrectable_q <= err_double;
      kind_q <= root.kind;
      value_q <= ery_pkg::key_dim(key_i, profile_i, root.dim);
      threshold_q <= root.threshold;
      child_q <= root.child;
      child_next_q <= root.child + 1'b1;
    end
  end

  // compare and next address
  assign go_right = (value_q > threshold_q);

  always_comb begin
    walk_next = '0;
    walk_next.read_here = read_here_q;
    if (key_q) begin
      if (err_q) begin
        walk_next.ecc_err = 1'b1;
        walk_next.err_uncorrectable = err_uncorrectable_q;
      end else begin
        unique case (kind_q)
          ery_pkg::NODE_LEAF: begin
            walk_next.at_leaf = 1'b1;
            walk_next.row = child_q;
          end
          ery_pkg::NODE_SPLIT_NODE: begin
            walk_next.walking = 1'b1;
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
      scrub_valid_q <= 1'b0;
      scrub_single_q <= 1'b0;
      scrub_uncorrectable_q <= 1'b0;
      capture_valid_q <= 1'b0;
    end else begin
      scrub_valid_q <= root_scrub;
      scrub_single_q <= root_scrub && err_single;
      scrub_uncorrectable_q <= root_scrub && err_double;
      capture_valid_q <= root_capture;
    end
  end

  always_ff @(posedge clk) begin
    if (root_scrub || root_capture) begin
      scrub_codeword_q <= root_q;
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

  logic unused_root;
  assign unused_root = ^{
    scrub.found,
    scrub.tree,
    scrub.level,
    scrub.slot,
    scrub.codeword,
    token.row,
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
  only_keys_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      (walk_next.walking || walk_next.at_leaf || walk_next.ecc_err) |-> key_q);

  never_write_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) root_capture |-> !root_write);

  capture_beside_nothing_else :
  assert property (@(posedge clk) disable iff (!rst_n) root_capture |-> !root_scrub && !is_key);

  walk_one_state :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {walk_o.walking, walk_o.at_leaf, walk_o.ecc_err}
  ));

  root_child_in_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_o.walking |-> walk_o.row < ROW_W'(LEVEL1_ROWS));

  leaf_row_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_o.at_leaf |-> walk_o.row < ROW_W'(CFG.leaf_rows));
`endif

endmodule
