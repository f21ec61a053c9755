module ery_leaf_stage_props #(
    parameter int unsigned SIZE = ery_pkg::SIZE_FORMAL
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input ery_pkg::slot_t                          slot_i,
    input ery_pkg::walk_t                          walk_i,
    input ery_pkg::key_t                           key_i,
    input logic           [ery_pkg::PROFILE_W-1:0] profile_i,
    input logic           [    ery_pkg::ROW_W-1:0] watch_row,
    input logic           [   ery_pkg::SLOT_W-1:0] watch_slot
);

  localparam ery_pkg::ery_cfg_t CFG = ery_pkg::cfg_of(SIZE);
  localparam int unsigned SLOTS = CFG.leaf_slots;
  localparam int unsigned DEPTH = CFG.leaf_rows;
  localparam int unsigned ADDR_W = ery_pkg::clog2_min1(DEPTH);
  localparam int unsigned RULE_CW_W = ery_pkg::RULE_CW_W;
  localparam int unsigned ROW_W = ery_pkg::ROW_W;
  localparam int unsigned SLOT_W = ery_pkg::SLOT_W;

  ery_pkg::tree_res_t     tree_res_o;
  ery_pkg::scrub_check_t  scrub_check_o;
  ery_pkg::read_capture_t read_capture_o;

  ery_leaf_stage #(
      .CFG (CFG),
      .LANE(0),
      .TREE(0)
  ) u_stage (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_i        (slot_i),
      .walk_i        (walk_i),
      .key_i         (key_i),
      .profile_i     (profile_i),
      .tree_res_o    (tree_res_o),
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

  // environment: the lane reads a leaf row beside the key's own slot, and every row named is in
  // the leaf table
  ery_pkg::token_t    token;
  ery_pkg::scrub_rd_t scrub;
  logic [ROW_W-1:0]   init_row;
  logic               slot_write;
  logic               row_write;
  logic               row_init;
  logic               row_read;
  logic [ROW_W-1:0]   watch_row_q;
  logic [SLOT_W-1:0]  watch_slot_q;

  assign token = ery_pkg::slot_token(slot_i);
  assign scrub = ery_pkg::slot_scrub_rd(slot_i);
  assign init_row = ery_pkg::slot_init_row(slot_i);
  assign slot_write = ery_pkg::slot_writes(slot_i) && token.op == ery_pkg::TOK_SLOT_WR
      && token.tree == '0;

  always_ff @(posedge clk) begin
    watch_row_q  <= watch_row;
    watch_slot_q <= watch_slot;
  end

  always_comb begin
    assume (watch_row < ROW_W'(DEPTH) && 32'(watch_slot) < SLOTS);
    if (started_q) begin
      assume (watch_row == watch_row_q && watch_slot == watch_slot_q);
    end
    assume (!(walk_i.at_leaf || walk_i.walking || walk_i.ecc_err)
        || slot_i.kind == ery_pkg::SLOT_KEY);
    assume (!walk_i.walking);
    assume (!walk_i.at_leaf || walk_i.row < ROW_W'(DEPTH));
    assume (!slot_write || token.row < ROW_W'(DEPTH));
    assume (!(slot_i.kind == ery_pkg::SLOT_TOKEN && token.op == ery_pkg::TOK_READ)
        || token.row < ROW_W'(DEPTH));
  end

  // shadow of the watched rule slot, written in slot order
  assign row_write = slot_write && token.row == watch_row && token.slot == watch_slot;
  assign row_init = slot_i.kind == ery_pkg::SLOT_INIT && init_row == watch_row;
  assign row_read = walk_i.at_leaf && walk_i.row == watch_row;

  logic [RULE_CW_W-1:0] shadow_q;
  logic [RULE_CW_W-1:0] expect_q;
  logic                 read_q;
  logic                 shadow_valid_q;
  logic [RULE_CW_W-1:0] read_word;
  logic [RULE_CW_W-1:0] stored_word;
  logic [RULE_CW_W-1:0] stored      [SLOTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid_q <= 1'b0;
      read_q         <= 1'b0;
    end else begin
      if (row_write) begin
        shadow_q       <= token.data[RULE_CW_W-1:0];
        shadow_valid_q <= 1'b1;
      end else if (row_init) begin
        shadow_q       <= '0;
        shadow_valid_q <= 1'b1;
      end
      read_q   <= row_read && shadow_valid_q;
      expect_q <= shadow_q;
    end
  end

  always_comb begin
    read_word   = '0;
    stored_word = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (watch_slot == SLOT_W'(s)) begin
        read_word   = u_stage.ram_rdata[s];
        stored_word = stored[s];
      end
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_stored
    assign stored[s] = u_stage.g_slot_ram[s].u_rules.g_flops.mem[ADDR_W'(watch_row)];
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
      // a key's read of the rule slot returns what every slot ahead of it wrote, and nothing of the
      // slots behind it
      read_in_slot_order : assert (!read_q || read_word == expect_q);

      // invariant for the induction
      slot_matches_shadow : assert (!shadow_valid_q || stored_word == shadow_q);
    end
  end

endmodule
