module ery_token_fifo_sva #(
    parameter type token_t = ery_pkg::token_t
) (
    input logic   clk,
    input logic   rst_n,
    input logic   push,
    input token_t push_token,
    input logic   commit,
    input logic   rollback,
    input logic   head_valid,
    input token_t head,
    input logic   pop
);

  localparam int unsigned BATCH_LEN_W = ery_pkg::BATCH_LEN_W;

  // committed tokens in commit order, with the batch length on the first token of each batch
  token_t pending   [$];
  token_t committed [$];
  token_t expected;
  logic   expected_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending.delete();
      committed.delete();
    end else begin
      if (pop && committed.size() != 0) begin
        void'(committed.pop_front());
      end
      if (push && !rollback) begin
        pending.push_back(push_token);
      end
      if (rollback) begin
        pending.delete();
      end
      if (commit) begin
        foreach (pending[i]) begin
          token_t entry;
          entry = pending[i];
          entry.batch_len = (i == 0) ? BATCH_LEN_W'(pending.size()) : '0;
          committed.push_back(entry);
        end
        pending.delete();
      end
    end
  end

  always_comb begin
    expected_valid = committed.size() != 0;
    expected = expected_valid ? committed[0] : '0;
  end

  tokens_leave_in_commit_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> expected_valid && head == expected);

  head_only_committed :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> expected_valid);

endmodule

bind ery_token_fifo ery_token_fifo_sva #(
    .token_t(token_t)
) u_token_fifo_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (push),
    .push_token(push_token),
    .commit    (commit),
    .rollback  (rollback),
    .head_valid(head_valid),
    .head      (head),
    .pop       (pop)
);
