module ery_admit_sva #(
    parameter type token_t = ery_pkg::token_t,
    parameter type slot_t  = ery_pkg::slot_t
) (
    input logic  clk,
    input logic  rst_n,
    input slot_t slot_out
);

  localparam int unsigned BATCH_LEN_W = ery_pkg::BATCH_LEN_W;

  logic                     token_out;
  token_t                   token;
  logic   [BATCH_LEN_W-1:0] left_q;

  assign token_out = (slot_out.kind == ery_pkg::SLOT_TOKEN);
  assign token = token_t'(slot_out.payload[$bits(token_t)-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_q <= '0;
    end else if (left_q != '0) begin
      left_q <= left_q - 1'b1;
    end else if (token_out && token.batch_len > BATCH_LEN_W'(1)) begin
      left_q <= token.batch_len - 1'b1;
    end
  end

  // after the first token of a batch, every slot up to its last token is a token of that batch
  batch_enters_lane_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      left_q != '0 |-> token_out && token.batch_len == '0);

endmodule

bind ery_admit ery_admit_sva #(
    .token_t(token_t),
    .slot_t (slot_t)
) u_admit_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .slot_out(slot_out)
);
