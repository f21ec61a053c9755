module ery_admit_tb #(
    parameter int unsigned SIZE = 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          key_valid,
    output logic                          key_ready,
    input  logic [  ery_pkg::TUSER_W-1:0] key_tuser,
    input  logic                          tok_valid,
    input  logic [                   2:0] tok_op,
    input  logic [                   7:0] tok_tag,
    input  logic [                   6:0] tok_batch_len,
    output logic                          tok_pop,
    input  logic [                   7:0] token_share,
    input  logic [                   7:0] maint_share,
    input  logic                          tables_init_done,
    output logic                          init_done,
    input  logic                          scrub_valid,
    input  logic                          scrub_urgent,
    input  logic                          scrub_write,
    input  logic [    ery_pkg::ROW_W-1:0] scrub_row,
    output logic                          scrub_ready,
    input  logic                          gap_req,
    input  logic                          gap_bank,
    output logic                          gap_grant,
    output logic                          phase_o,
    output logic [                   2:0] slot_kind,
    output logic [                   2:0] slot_op,
    output logic [    ery_pkg::ROW_W-1:0] slot_row,
    output logic [                   7:0] slot_tag,
    output logic [  ery_pkg::STAMP_W-1:0] slot_stamp,
    output logic [ery_pkg::PROFILE_W-1:0] slot_profile,
    output logic [    ery_pkg::LEN_W-1:0] slot_length,
    output logic [    ery_pkg::TAG_W-1:0] slot_key_tag
);

  localparam ery_pkg::ery_cfg_t CFG = ery_pkg::cfg_of(SIZE);
  localparam int unsigned LAT = ery_pkg::lane_latency(CFG);

  ery_pkg::token_t token;
  ery_pkg::token_t scrub_token;
  ery_pkg::token_t token_out;
  ery_pkg::scrub_rd_t scrub_read;
  ery_pkg::slot_t scrub_slot;
  ery_pkg::slot_t slot_out;
  ery_pkg::key_slot_t key_out;
  logic [LAT-2:0] credit_line;

  always_comb begin
    token = '0;
    token.op = ery_pkg::token_op_e'(tok_op);
    token.row = ery_pkg::ROW_W'(tok_tag);
    token.batch_len = tok_batch_len;
    token.last = 1'b1;
    scrub_read = '0;
    scrub_read.row = scrub_row;
    scrub_slot = ery_pkg::make_scrub_rd_slot(scrub_read);
    scrub_token = token;
    scrub_token.op = ery_pkg::TOK_NODE_WR;
    scrub_token.row = scrub_row;
    if (scrub_write) begin
      scrub_slot = ery_pkg::make_scrub_wr_slot(scrub_token);
    end
  end

  // every result is taken as soon as it is presented, so a credit comes back LAT cycles after its key
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_line <= '0;
    end else begin
      credit_line <= {credit_line[LAT-3:0], key_valid && key_ready};
    end
  end

  ery_admit #(
      .CFG(CFG)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_key_tvalid     (key_valid),
      .s_key_tready     (key_ready),
      .s_key_tdata      ('0),
      .s_key_tuser      (key_tuser),
      .tok_valid        (tok_valid),
      .tok_head         (token),
      .tok_pop          (tok_pop),
      .res_credit_return(credit_line[LAT-2]),
      .token_share      (token_share),
      .maint_share      (maint_share),
      .tables_init_done (tables_init_done),
      .init_done        (init_done),
      .scrub_valid      (scrub_valid),
      .scrub_urgent     (scrub_urgent),
      .scrub_slot       (scrub_slot),
      .scrub_ready      (scrub_ready),
      .gap_req          (gap_req),
      .gap_bank         (gap_bank),
      .gap_grant        (gap_grant),
      .phase_o          (phase_o),
      .slot_out         (slot_out)
  );

  assign token_out = ery_pkg::slot_token(slot_out);
  assign key_out = ery_pkg::slot_key(slot_out);
  assign slot_kind = slot_out.kind;
  assign slot_op = token_out.op;
  assign slot_row = (slot_out.kind == ery_pkg::SLOT_SCRUB_RD) ? ery_pkg::slot_scrub_rd(
      slot_out
  ).row : token_out.row;
  assign slot_tag = token_out.row[7:0];
  assign slot_stamp = key_out.stamp;
  assign slot_profile = key_out.profile;
  assign slot_length = key_out.length;
  assign slot_key_tag = key_out.tag;

endmodule
