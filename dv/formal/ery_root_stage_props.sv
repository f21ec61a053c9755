module ery_root_stage_props #(
    parameter int unsigned SIZE = ery_pkg::SIZE_FORMAL
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input ery_pkg::slot_t                          slot_i,
    input ery_pkg::key_t                           key_i,
    input logic           [ery_pkg::PROFILE_W-1:0] profile_i
);

  localparam ery_pkg::ery_cfg_t CFG = ery_pkg::cfg_of(SIZE);
  localparam int unsigned NODE_W = ery_pkg::NODE_W;
  localparam int unsigned NODE_CW_W = ery_pkg::NODE_CW_W;

  ery_pkg::walk_t         walk_o;
  ery_pkg::scrub_check_t  scrub_check_o;
  ery_pkg::read_capture_t read_capture_o;

  ery_root_stage #(
      .CFG (CFG),
      .LANE(0),
      .TREE(0)
  ) u_stage (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_i        (slot_i),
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

  // shadow of the root node, written in slot order
  ery_pkg::token_t      token;
  logic                 root_write;
  logic                 is_key;
  logic [NODE_CW_W-1:0] shadow_q;
  logic [NODE_CW_W-1:0] expect_q;
  ery_pkg::node_t       expect_node;
  logic                 key_q;
  logic [ery_pkg::PROFILE_W-1:0] profile_q;

  assign token = ery_pkg::slot_token(slot_i);
  assign root_write = ery_pkg::slot_writes(slot_i) && token.op == ery_pkg::TOK_NODE_WR
      && token.tree == '0 && token.level == '0;
  assign is_key = slot_i.kind == ery_pkg::SLOT_KEY;
  assign expect_node = ery_pkg::node_t'(expect_q[NODE_W-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_q <= '0;
      key_q    <= 1'b0;
    end else begin
      if (root_write) begin
        shadow_q <= token.data[NODE_CW_W-1:0];
      end
      key_q    <= is_key;
      expect_q <= shadow_q;
    end
    profile_q <= profile_i;
  end

  // reachability, for the cover run: a key right behind a root write
  logic wrote_q;

  always_ff @(posedge clk) begin
    wrote_q <= rst_n && root_write;
  end

  always_comb begin
    if (rst_n) begin
      key_after_write : cover (is_key && wrote_q && shadow_q != '0);
    end
  end

  always_comb begin
    if (rst_n) begin
      // a key takes the root node that every slot ahead of it wrote and nothing of the slots behind
      // it, including a root write in the very next slot
      read_in_slot_order :
      assert (!key_q || (u_stage.kind_q == expect_node.kind
          && u_stage.threshold_q == expect_node.threshold && u_stage.child_q == expect_node.child));

      // a split on the profile compares the key's profile, zero-extended
      profile_split :
      assert (!key_q || expect_node.dim != ery_pkg::DIM_PROFILE
          || u_stage.value_q == ery_pkg::THRESH_W'(profile_q));

      // invariant for the induction
      root_matches_shadow : assert (u_stage.root_q == shadow_q);
    end
  end

endmodule
