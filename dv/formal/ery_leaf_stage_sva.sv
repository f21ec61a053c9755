module ery_leaf_stage_sva #(
    parameter ery_pkg::ery_cfg_t CFG = ery_pkg::CFG_FULL,
    parameter int unsigned TREE = 0
) (
    input logic                          clk,
    input logic                          rst_n,
    input ery_pkg::slot_t                slot_i,
    input ery_pkg::walk_t                walk_i,
    input logic [ery_pkg::RULE_CW_W-1:0] ram_rdata[CFG.leaf_slots]
);

  localparam int unsigned SLOTS = CFG.leaf_slots;
  localparam int unsigned DEPTH = CFG.leaf_rows;
  localparam int unsigned ADDR_W = ery_pkg::clog2_min1(DEPTH);
  localparam int unsigned RULE_CW_W = ery_pkg::RULE_CW_W;

  // every rule slot of the leaf table as the slots wrote it, in slot order
  logic [RULE_CW_W-1:0] shadow      [DEPTH][SLOTS];
  logic [    SLOTS-1:0] shadow_valid[DEPTH];
  logic [RULE_CW_W-1:0] expect_q    [SLOTS];
  logic [    SLOTS-1:0] read_q;

  ery_pkg::token_t token;
  logic [ery_pkg::ROW_W-1:0] init_row;
  logic slot_write;
  logic row_init;
  logic row_read;

  assign token = ery_pkg::slot_token(slot_i);
  assign init_row = ery_pkg::slot_init_row(slot_i);
  assign slot_write = ery_pkg::slot_writes(slot_i) && token.op == ery_pkg::TOK_SLOT_WR
      && token.tree == ery_pkg::TREE_W'(TREE) && token.row < ery_pkg::ROW_W'(DEPTH)
      && 32'(token.slot) < SLOTS;
  assign row_init = slot_i.kind == ery_pkg::SLOT_INIT && init_row < ery_pkg::ROW_W'(DEPTH);
  assign row_read = walk_i.at_leaf && walk_i.row < ery_pkg::ROW_W'(DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned r = 0; r < DEPTH; r++) begin
        shadow_valid[r] <= '0;
      end
      read_q <= '0;
    end else begin
      if (slot_write) begin
        shadow[ADDR_W'(token.row)][token.slot]       <= token.data[RULE_CW_W-1:0];
        shadow_valid[ADDR_W'(token.row)][token.slot] <= 1'b1;
      end else if (row_init) begin
        for (int unsigned s = 0; s < SLOTS; s++) begin
          shadow[ADDR_W'(init_row)][s] <= '0;
        end
        shadow_valid[ADDR_W'(init_row)] <= '1;
      end
      read_q <= row_read ? shadow_valid[ADDR_W'(walk_i.row)] : '0;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        expect_q[s] <= shadow[ADDR_W'(walk_i.row)][s];
      end
    end
  end

  // a key's leaf read returns what every slot ahead of it wrote and nothing of the slots behind it
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    read_in_slot_order :
    assert property (@(posedge clk) disable iff (!rst_n) read_q[s] |-> ram_rdata[s] == expect_q[s]);
  end

endmodule

bind ery_leaf_stage ery_leaf_stage_sva #(
    .CFG   (CFG),
    .TREE  (TREE)
) u_leaf_stage_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .slot_i   (slot_i),
    .walk_i   (walk_i),
    .ram_rdata(ram_rdata)
);
