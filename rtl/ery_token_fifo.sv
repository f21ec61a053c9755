module ery_token_fifo #(
    parameter ery_pkg::ery_cfg_t CFG = ery_pkg::CFG_FULL,
    parameter type token_t = ery_pkg::token_t,
    localparam int unsigned DEPTH = CFG.token_fifo_depth
) (
    input  logic   clk,
    input  logic   rst_n,
    input  logic   push_valid,
    input  token_t push_token,
    output logic   push_ready,
    input  logic   commit,
    input  logic   rollback,
    output logic   head_valid,
    output token_t head,
    input  logic   pop
);

  localparam int unsigned ADDR_W = ery_pkg::clog2_min1(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned TOKEN_W = $bits(token_t);
  localparam int unsigned BATCH_LEN_W = ery_pkg::BATCH_LEN_W;
  localparam logic [ADDR_W-1:0] LAST = ADDR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] COUNT_FULL = COUNT_W'(DEPTH);

  if (DEPTH < 2 || DEPTH <= CFG.max_batch) begin : g_bad_config
    $error("ery_token_fifo: depth %0d must exceed the largest batch %0d", DEPTH, CFG.max_batch);
  end

  function automatic logic [ADDR_W-1:0] next_addr(logic [ADDR_W-1:0] addr);
    return (addr == LAST) ? '0 : addr + 1'b1;
  endfunction

  logic                     push;
  logic   [     ADDR_W-1:0] write_ptr_q;
  logic   [     ADDR_W-1:0] write_ptr_pushed;
  logic   [     ADDR_W-1:0] commit_ptr_q;
  logic   [     ADDR_W-1:0] fetch_ptr_q;
  logic   [    COUNT_W-1:0] pending_q;
  logic   [    COUNT_W-1:0] committed_q;
  logic   [    COUNT_W-1:0] unread_q;
  logic   [    COUNT_W-1:0] newly_committed;
  logic   [    COUNT_W-1:0] used_q;
  logic   [    COUNT_W-1:0] used_next;
  logic                     room_q;
  logic                     length_write;

  logic   [BATCH_LEN_W-1:0] read_length;
  logic   [BATCH_LEN_W-1:0] group_left_q;
  logic                     group_start;
  token_t                   read_token;

  logic                     read;
  logic                     read_busy_q;
  logic   [    TOKEN_W-1:0] read_data;
  logic   [            1:0] out_count;
  logic                     head_valid_q;
  token_t                   head_q;
  logic                     skid_valid_q;
  token_t                   skid_q;

  // space and commit
  // room is a register, so the parser's push does not wait for an add and compare in every lane
  assign push_ready = room_q;
  assign push = push_valid && push_ready;
  assign write_ptr_pushed = push ? next_addr(write_ptr_q) : write_ptr_q;
  assign newly_committed = commit ? pending_q + COUNT_W'(push) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q  <= '0;
      commit_ptr_q <= '0;
      pending_q    <= '0;
      committed_q  <= '0;
    end else begin
      write_ptr_q <= rollback ? commit_ptr_q : write_ptr_pushed;
      if (commit) begin
        commit_ptr_q <= write_ptr_pushed;
      end
      pending_q   <= (commit || rollback) ? '0 : pending_q + COUNT_W'(push);
      committed_q <= committed_q + newly_committed - COUNT_W'(pop);
    end
  end

  // occupancy, committed and pending, after this cycle
  // a rollback takes no push and leaves only the committed entries
  assign used_next = rollback ? committed_q - COUNT_W'(pop)
      : used_q + COUNT_W'(push) - COUNT_W'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
      room_q <= 1'b1;
    end else begin
      used_q <= used_next;
      room_q <= (used_next != COUNT_FULL);
    end
  end

  // storage
  // only committed entries are read, and an entry is committed in its push cycle at the
  // earliest, so a read never meets the write of its own address
  ery_ram_2p #(
      .WIDTH        (TOKEN_W),
      .DEPTH        (DEPTH),
      .FLOP_MAX_BITS(CFG.flop_ram_max_bits)
  ) u_entries (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (push),
      .wr_addr(write_ptr_q),
      .wr_data(push_token),
      .rd_en  (read),
      .rd_addr(fetch_ptr_q),
      .rd_data(read_data)
  );

  // batch lengths
  // the first token of a batch is written before its length is known, so the commit writes the
  // length of the whole group into a side store at the group's first entry. The read side counts
  // each group down and shows the length on its first token only, and zero on the others.
  assign length_write = commit && (newly_committed != '0);

  ery_ram_2p #(
      .WIDTH        (BATCH_LEN_W),
      .DEPTH        (DEPTH),
      .FLOP_MAX_BITS(CFG.flop_ram_max_bits)
  ) u_lengths (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (length_write),
      .wr_addr(commit_ptr_q),
      .wr_data(BATCH_LEN_W'(newly_committed)),
      .rd_en  (read),
      .rd_addr(fetch_ptr_q),
      .rd_data(read_length)
  );

  assign group_start = (group_left_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_left_q <= '0;
    end else if (read_busy_q) begin
      group_left_q <= group_start ? read_length - 1'b1 : group_left_q - 1'b1;
    end
  end

  always_comb begin
    read_token = token_t'(read_data);
    read_token.batch_len = group_start ? read_length : '0;
  end

  // head prefetch
  // the head and skid registers and the read in flight hold at most two entries, enough for
  // one pop per cycle across the read latency
  assign out_count = 2'(head_valid_q) + 2'(skid_valid_q) + 2'(read_busy_q);
  assign read = (unread_q != '0) && (out_count - 2'(pop) < 2'd2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_ptr_q <= '0;
      unread_q    <= '0;
      read_busy_q <= 1'b0;
    end else begin
      if (read) begin
        fetch_ptr_q <= next_addr(fetch_ptr_q);
      end
      unread_q    <= unread_q + newly_committed - COUNT_W'(read);
      read_busy_q <= read;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (head_valid_q && !pop) begin
      skid_valid_q <= skid_valid_q || read_busy_q;
    end else begin
      head_valid_q <= skid_valid_q || read_busy_q;
      skid_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (head_valid_q && !pop) begin
      if (!skid_valid_q && read_busy_q) begin
        skid_q <= read_token;
      end
    end else if (skid_valid_q) begin
      head_q <= skid_q;
    end else if (read_busy_q) begin
      head_q <= read_token;
    end
  end

  assign head_valid = head_valid_q;
  assign head = head_q;

`ifndef SYNTHESIS
  push_only_with_space :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> push_ready);

  pop_only_committed :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid_q);

  occupancy_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      used_q == committed_q + pending_q && push_ready == (used_q != COUNT_FULL));

  commit_or_rollback :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit && rollback));

  rollback_without_push :
  assert property (@(posedge clk) disable iff (!rst_n) rollback |-> !push_valid);

  prefetch_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) out_count <= 2'd2);

  skid_only_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      skid_valid_q |-> head_valid_q && !read_busy_q);

  occupancy_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      used_q <= COUNT_FULL && unread_q <= committed_q);

  head_is_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid_q |-> 32'(committed_q) >= 32'(out_count));

  // the entries still to be read are exactly those from the fetch pointer up to the commit
  // pointer, so nothing beyond the commit pointer is ever read
  logic [COUNT_W:0] unread_span;
  logic [BATCH_LEN_W-1:0] pop_left_q;

  assign unread_span = (commit_ptr_q >= fetch_ptr_q) ?
      (COUNT_W + 1)'(commit_ptr_q - fetch_ptr_q)
      : (COUNT_W + 1)'(DEPTH) + (COUNT_W + 1)'(commit_ptr_q) - (COUNT_W + 1)'(fetch_ptr_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_left_q <= '0;
    end else if (pop_left_q != '0) begin
      pop_left_q <= pop_left_q - 1'b1;
    end else if (pop && head_q.batch_len > BATCH_LEN_W'(1)) begin
      pop_left_q <= head_q.batch_len - 1'b1;
    end
  end

  nothing_uncommitted_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      (unread_q == COUNT_FULL) ? (unread_span == '0)
      : (unread_span == (COUNT_W + 1)'(unread_q)));

  group_length_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_busy_q && group_start |-> read_length != '0
      && 32'(read_length) <= CFG.max_batch);

  batch_leaves_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_left_q != '0 |-> head_valid_q && pop && head_q.batch_len == '0);
`endif

endmodule
