module ery_overflow_sva #(
    parameter ery_pkg::ery_cfg_t CFG = ery_pkg::CFG_FULL
) (
    input logic                                                        clk,
    input logic                                                        rst_n,
    input ery_pkg::slot_t                                              admit_slot_i,
    input ery_pkg::slot_t                                              slot_i,
    input logic           [ ery_pkg::KEY_W-1:0]                        mask_i,
    input logic                                                        mask_pop,
    input logic           [CFG.ovf_entries-1:0][ery_pkg::OVF_CW_W-1:0] entries
);

  localparam int unsigned ENTRIES = CFG.ovf_entries;
  localparam int unsigned KEY_W = ery_pkg::KEY_W;
  localparam int unsigned ROW_W = ery_pkg::ROW_W;
  localparam int unsigned CW_W = ery_pkg::OVF_CW_W;
  localparam int unsigned TOKEN_PART_W = ery_pkg::OVF_TOKEN_W;

  ery_pkg::token_t                admit_token;
  ery_pkg::token_t                token;
  ery_pkg::scrub_rd_t             scrub;
  logic               [ROW_W-1:0] init_row;
  logic                           admit_ovf_write;
  logic                           ovf_write;
  logic                           is_key;

  assign admit_token = ery_pkg::slot_token(admit_slot_i);
  assign token = ery_pkg::slot_token(slot_i);
  assign scrub = ery_pkg::slot_scrub_rd(slot_i);
  assign init_row = ery_pkg::slot_init_row(slot_i);
  assign admit_ovf_write = admit_slot_i.kind == ery_pkg::SLOT_TOKEN
      && admit_token.op == ery_pkg::TOK_OVF_WR;
  assign ovf_write = slot_i.kind == ery_pkg::SLOT_TOKEN && token.op == ery_pkg::TOK_OVF_WR;
  assign is_key = slot_i.kind == ery_pkg::SLOT_KEY;

  // every entry as the slots wrote it, in slot order, with the mask half taken at admission.
  // A scrub read of an entry may correct it in place, so the entry is not followed again until the
  // next write, which also cancels the correction.
  logic [  KEY_W-1:0] mask_taken_q;
  logic [   CW_W-1:0] shadow_q       [ENTRIES];
  logic [ENTRIES-1:0] shadow_valid_q;
  logic [ENTRIES-1:0] seen;

  always_ff @(posedge clk) begin
    if (admit_ovf_write) begin
      mask_taken_q <= mask_i;
    end
  end

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_shadow
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow_valid_q[entry] <= 1'b0;
      end else if (ovf_write && token.row == ROW_W'(entry)) begin
        shadow_q[entry]       <= {token.data[TOKEN_PART_W-1:0], mask_taken_q};
        shadow_valid_q[entry] <= 1'b1;
      end else if (slot_i.kind == ery_pkg::SLOT_INIT && init_row == ROW_W'(entry)) begin
        shadow_q[entry]       <= '0;
        shadow_valid_q[entry] <= 1'b1;
      end else if (slot_i.kind == ery_pkg::SLOT_SCRUB_RD && scrub.row == ROW_W'(entry)) begin
        shadow_valid_q[entry] <= 1'b0;
      end
    end

    assign seen[entry] = !shadow_valid_q[entry] || entries[entry] == shadow_q[entry];
  end

  // each overflow write takes one mask from the side FIFO as admission issues it
  mask_taken_at_admission :
  assert property (@(posedge clk) disable iff (!rst_n) mask_pop == admit_ovf_write);

  // a key's compare takes every entry as the slots ahead of it wrote it, value and mask half alike,
  // and nothing of the slots behind it
  compare_in_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n) is_key |-> &seen);

endmodule

bind ery_overflow ery_overflow_sva #(
    .CFG(CFG)
) u_overflow_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .admit_slot_i(admit_slot_i),
    .slot_i      (slot_i),
    .mask_i      (mask_i),
    .mask_pop    (mask_pop),
    .entries     (entries)
);
