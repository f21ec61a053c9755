module ery_root_stage_sva #(
    parameter int unsigned TREE = 0
) (
    input logic                          clk,
    input logic                          rst_n,
    input ery_pkg::slot_t                slot_i,
    input ery_pkg::node_kind_e           kind_q,
    input logic [ery_pkg::THRESH_W-1:0]  threshold_q,
    input logic [   ery_pkg::ROW_W-1:0]  child_q,
    input logic [ery_pkg::THRESH_W-1:0]  value_q,
    input logic [ery_pkg::PROFILE_W-1:0] profile_i
);

  localparam int unsigned NODE_W = ery_pkg::NODE_W;
  localparam int unsigned NODE_CW_W = ery_pkg::NODE_CW_W;

  // the root node as the slots wrote it, in slot order
  ery_pkg::token_t      token;
  logic                 root_write;
  logic [NODE_CW_W-1:0] shadow_q;
  logic [NODE_CW_W-1:0] expect_q;
  ery_pkg::node_t       expect_node;
  logic                 key_q;
  logic [ery_pkg::PROFILE_W-1:0] profile_q;

  assign token = ery_pkg::slot_token(slot_i);
  assign root_write = ery_pkg::slot_writes(slot_i) && token.op == ery_pkg::TOK_NODE_WR
      && token.tree == ery_pkg::TREE_W'(TREE) && token.level == '0;
  assign expect_node = ery_pkg::node_t'(expect_q[NODE_W-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= '0;
      key_q    <= 1'b0;
    end else begin
      if (root_write) begin
        shadow_q <= token.data[NODE_CW_W-1:0];
      end
      key_q    <= slot_i.kind == ery_pkg::SLOT_KEY;
      expect_q <= shadow_q;
    end
  end

  always_ff @(posedge clk) begin
    profile_q <= profile_i;
  end

  // a key takes the root node that every slot ahead of it wrote and nothing of the slots behind it
  read_in_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      key_q |-> kind_q == expect_node.kind && threshold_q == expect_node.threshold
          && child_q == expect_node.child);

  // a split on the profile compares the key's profile, zero-extended
  profile_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      key_q && expect_node.dim == ery_pkg::DIM_PROFILE
          |-> value_q == ery_pkg::THRESH_W'(profile_q));

endmodule

bind ery_root_stage ery_root_stage_sva #(
    .TREE(TREE)
) u_root_stage_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .slot_i     (slot_i),
    .kind_q     (kind_q),
    .threshold_q(threshold_q),
    .child_q    (child_q),
    .value_q    (value_q),
    .profile_i  (profile_i)
);
