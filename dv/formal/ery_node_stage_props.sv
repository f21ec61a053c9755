module ery_node_stage_props #(
    parameter int unsigned SIZE  = ery_pkg::SIZE_FORMAL,
    parameter int unsigned LEVEL = 1
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input ery_pkg::slot_t                       slot_i,
    input ery_pkg::walk_t                       walk_i,
    input ery_pkg::key_t                        key_i,
    input logic           [ery_pkg::PROFILE_W-1:0] profile_i,
    input logic           [ery_pkg::ROW_W-1:0] watch_row
);

  localparam ery_pkg::ery_cfg_t CFG = ery_pkg::cfg_of(SIZE);
  localparam int unsigned DEPTH = ery_pkg::level_rows(CFG, LEVEL);
  localparam int unsigned ADDR_W = ery_pkg::clog2_min1(DEPTH);
  localparam int unsigned NODE_CW_W = ery_pkg::NODE_CW_W;
  localparam int unsigned ROW_W = ery_pkg::ROW_W;

  ery_pkg::walk_t           walk_o;
  ery_pkg::scrub_check_t    scrub_check_o;
  ery_pkg::read_capture_t   read_capture_o;

  ery_node_stage #(
      .CFG  (CFG),
      .LANE (0),
      .TREE (0),
      .LEVEL(LEVEL)
  ) u_stage (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_i        (slot_i),
      .walk_i        (walk_i),
      .key_i         (key_i),
      .profile_i     (profile_i),
      .walk_o        (walk_o),
      .scrub_check_o (scrub_check_o),
      .read_capture_o(read_capture_o)
  );

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // environment: the lane walks a key beside its own slot, and every row named is in the level
  ery_pkg::token_t   token;
  ery_pkg::scrub_rd_t scrub;
  ery_pkg::read_arg_t read_arg;
  logic [ROW_W-1:0] init_row;
  logic             row_write;
  logic             row_init;
  logic             row_read;
  logic [ROW_W-1:0] watch_row_q;

  assign token = ery_pkg::slot_token(slot_i);
  assign scrub = ery_pkg::slot_scrub_rd(slot_i);
  assign read_arg = ery_pkg::token_read_arg(token);
  assign init_row = ery_pkg::slot_init_row(slot_i);

  always_ff @(posedge clk) begin
    watch_row_q <= watch_row;
  end

  always_comb begin
    assume (watch_row < ROW_W'(DEPTH));
    if (started_q) begin
      assume (watch_row == watch_row_q);
    end
    assume (!walk_i.walking || slot_i.kind == ery_pkg::SLOT_KEY);
    assume (!walk_i.walking || walk_i.row < ROW_W'(DEPTH));
    assume (!(ery_pkg::slot_writes(slot_i) && token.op == ery_pkg::TOK_NODE_WR
        && token.tree == '0 && token.level == ery_pkg::LEVEL_W'(LEVEL))
        || token.row < ROW_W'(DEPTH));
    assume (!(slot_i.kind == ery_pkg::SLOT_TOKEN && token.op == ery_pkg::TOK_READ)
        || token.row < ROW_W'(DEPTH));
  end

  // shadow of the watched row, written in slot order
  assign row_write = ery_pkg::slot_writes(slot_i) && token.op == ery_pkg::TOK_NODE_WR
      && token.tree == '0 && token.level == ery_pkg::LEVEL_W'(LEVEL) && token.row == watch_row;
  assign row_init = slot_i.kind == ery_pkg::SLOT_INIT && init_row == watch_row;
  assign row_read = walk_i.walking && walk_i.row == watch_row;

  logic [NODE_CW_W-1:0] shadow_q;
  logic [NODE_CW_W-1:0] expect_q;
  logic                 read_q;
  logic                 shadow_valid_q;
  ery_pkg::node_t       expect_node;
  logic                 profile_split_q;
  logic [ery_pkg::PROFILE_W-1:0] profile_q;

  assign expect_node = ery_pkg::node_t'(expect_q[ery_pkg::NODE_W-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid_q <= 1'b0;
      read_q         <= 1'b0;
    end else begin
      if (row_write) begin
        shadow_q       <= token.data[NODE_CW_W-1:0];
        shadow_valid_q <= 1'b1;
      end else if (row_init) begin
        shadow_q       <= '0;
        shadow_valid_q <= 1'b1;
      end
      read_q   <= row_read && shadow_valid_q;
      expect_q <= shadow_q;
    end
    profile_split_q <= rst_n && read_q && expect_node.dim == ery_pkg::DIM_PROFILE;
    profile_q       <= profile_i;
  end

  // reachability, for the cover run: a key reads the row that the token in the slot before it wrote
  logic wrote_q;

  always_ff @(posedge clk) begin
    wrote_q <= rst_n && row_write;
  end

  always_comb begin
    if (rst_n) begin
      read_after_write : cover (row_read && wrote_q && shadow_valid_q);
    end
  end

  always_comb begin
    if (rst_n) begin
      // a key's read of the row returns what every slot ahead of it wrote, and nothing of the slots
      // behind it, so it sees all or none of a batch that admission kept together
      read_in_slot_order : assert (!read_q || u_stage.ram_rdata == expect_q);

      // a split on the profile compares the profile of the key beside the select, zero-extended
      profile_split :
      assert (!profile_split_q || u_stage.value_q == ery_pkg::THRESH_W'(profile_q));

      // invariant for the induction
      row_matches_shadow :
      assert (!shadow_valid_q || u_stage.u_nodes.g_flops.mem[ADDR_W'(watch_row)] == shadow_q);
    end
  end

endmodule
