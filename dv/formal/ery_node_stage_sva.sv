module ery_node_stage_sva #(
    parameter ery_pkg::ery_cfg_t CFG = ery_pkg::CFG_FULL,
    parameter int unsigned TREE = 0,
    parameter int unsigned LEVEL = 1
) (
    input logic                          clk,
    input logic                          rst_n,
    input ery_pkg::slot_t                slot_i,
    input ery_pkg::walk_t                walk_i,
    input logic [ery_pkg::NODE_CW_W-1:0] ram_rdata,
    input logic [ery_pkg::THRESH_W-1:0]  value_q,
    input logic [ery_pkg::PROFILE_W-1:0] profile_i
);

  localparam int unsigned DEPTH = ery_pkg::level_rows(CFG, LEVEL);
  localparam int unsigned ADDR_W = ery_pkg::clog2_min1(DEPTH);
  localparam int unsigned NODE_CW_W = ery_pkg::NODE_CW_W;

  // every row of the level as the slots wrote it, in slot order
  logic [NODE_CW_W-1:0] shadow      [DEPTH];
  logic [    DEPTH-1:0] shadow_valid;
  logic [NODE_CW_W-1:0] expect_q;
  logic                 read_q;
  ery_pkg::node_t       expect_node;
  logic [ery_pkg::PROFILE_W-1:0] profile_q;

  assign expect_node = ery_pkg::node_t'(expect_q[ery_pkg::NODE_W-1:0]);

  ery_pkg::token_t token;
  logic [ery_pkg::ROW_W-1:0] init_row;
  logic row_write;
  logic row_init;

  assign token = ery_pkg::slot_token(slot_i);
  assign init_row = ery_pkg::slot_init_row(slot_i);
  assign row_write = ery_pkg::slot_writes(slot_i) && token.op == ery_pkg::TOK_NODE_WR
      && token.tree == ery_pkg::TREE_W'(TREE) && token.level == ery_pkg::LEVEL_W'(LEVEL)
      && token.row < ery_pkg::ROW_W'(DEPTH);
  assign row_init = slot_i.kind == ery_pkg::SLOT_INIT && init_row < ery_pkg::ROW_W'(DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid <= '0;
      read_q       <= 1'b0;
    end else begin
      if (row_write) begin
        shadow[ADDR_W'(token.row)]       <= token.data[NODE_CW_W-1:0];
        shadow_valid[ADDR_W'(token.row)] <= 1'b1;
      end else if (row_init) begin
        shadow[ADDR_W'(init_row)]       <= '0;
        shadow_valid[ADDR_W'(init_row)] <= 1'b1;
      end
      read_q <= walk_i.walking && walk_i.row < ery_pkg::ROW_W'(DEPTH)
          && shadow_valid[ADDR_W'(walk_i.row)];
      expect_q <= shadow[ADDR_W'(walk_i.row)];
    end
  end

  // a key's row read returns what every slot ahead of it wrote and nothing of the slots behind it
  read_in_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n) read_q |-> ram_rdata == expect_q);

  always_ff @(posedge clk) begin
    profile_q <= profile_i;
  end

  // a split on the profile compares the profile of the key beside the select, zero-extended
  profile_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_q && expect_node.dim == ery_pkg::DIM_PROFILE
          |=> value_q == ery_pkg::THRESH_W'(profile_q));

endmodule

bind ery_node_stage ery_node_stage_sva #(
    .CFG   (CFG),
    .TREE  (TREE),
    .LEVEL (LEVEL)
) u_node_stage_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .slot_i   (slot_i),
    .walk_i   (walk_i),
    .ram_rdata(ram_rdata),
    .value_q  (value_q),
    .profile_i(profile_i)
);
