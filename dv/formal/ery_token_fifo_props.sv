module ery_token_fifo_props #(
    parameter int unsigned SIZE   = ery_pkg::SIZE_FORMAL,
    parameter int unsigned DATA_W = 1,
    parameter int unsigned LANES  = 2
) (
    input logic              clk,
    input logic              rst_n,
    input logic              push_valid,
    input logic              push_watch,
    input logic [DATA_W-1:0] push_data,
    input logic              commit,
    input logic              rollback,
    input logic [ LANES-1:0] pop_req
);

  localparam ery_pkg::ery_cfg_t CFG = ery_pkg::cfg_of(SIZE);
  localparam int unsigned DEPTH = CFG.token_fifo_depth;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1) + 1;
  localparam int unsigned BATCH_LEN_W = ery_pkg::BATCH_LEN_W;

  typedef struct packed {
    logic                   watch;
    logic [DATA_W-1:0]      data;
    logic [BATCH_LEN_W-1:0] batch_len;
  } token_t;

  token_t             push_token;
  logic   [LANES-1:0] push_ready;
  logic   [LANES-1:0] head_valid;
  token_t             head       [LANES];
  logic   [LANES-1:0] pop;

  assign push_token = '{watch: push_watch, data: push_data, batch_len: '0};
  assign pop = pop_req & head_valid;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    ery_token_fifo #(
        .CFG    (CFG),
        .token_t(token_t)
    ) u_tokens (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(push_valid),
        .push_token(push_token),
        .push_ready(push_ready[lane]),
        .commit    (commit),
        .rollback  (rollback),
        .head_valid(head_valid[lane]),
        .head      (head[lane]),
        .pop       (pop[lane])
    );
  end

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // the parser's side: one push into both lanes, batches within the largest batch, one watched
  // token in the whole run
  logic [COUNT_W-1:0] pending_q;
  logic [COUNT_W-1:0] newly_committed;
  logic               watch_used_q;

  assign newly_committed = commit ? pending_q + COUNT_W'(push_valid) : '0;

  always_comb begin
    if (started_q) begin
      assume (!push_valid || &push_ready);
      assume (!(commit && rollback));
      assume (32'(pending_q) + 32'(push_valid) <= CFG.max_batch);
      assume (!push_watch || (push_valid && !watch_used_q));
    end
  end

  // model of the committed tokens and of the watched one
  logic [    COUNT_W-1:0] committed_q     [LANES];
  logic [    COUNT_W-1:0] ahead_q         [LANES];
  logic [      LANES-1:0] out_q;
  logic                   watch_pending_q;
  logic                   watch_live_q;
  logic                   watch_dead_q;
  logic [     DATA_W-1:0] watch_data_q;
  logic [BATCH_LEN_W-1:0] watch_pos_q;
  logic [BATCH_LEN_W-1:0] watch_group_q;
  logic                   watch_push;

  assign watch_push = push_valid && push_watch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q       <= '0;
      watch_used_q    <= 1'b0;
      watch_pending_q <= 1'b0;
      watch_live_q    <= 1'b0;
      watch_dead_q    <= 1'b0;
      out_q           <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        committed_q[lane] <= '0;
        ahead_q[lane]     <= '0;
      end
    end else begin
      pending_q <= (commit || rollback) ? '0 : pending_q + COUNT_W'(push_valid);
      for (int lane = 0; lane < LANES; lane++) begin
        committed_q[lane] <= committed_q[lane] + newly_committed - COUNT_W'(pop[lane]);
        if (watch_push) begin
          ahead_q[lane] <= committed_q[lane] - COUNT_W'(pop[lane]) + pending_q;
        end else if (pop[lane] && ahead_q[lane] != '0) begin
          ahead_q[lane] <= ahead_q[lane] - 1'b1;
        end
        if (pop[lane] && head[lane].watch) begin
          out_q[lane] <= 1'b1;
        end
      end

      if (watch_push) begin
        watch_used_q  <= 1'b1;
        watch_data_q  <= push_data;
        watch_pos_q   <= BATCH_LEN_W'(pending_q);
        watch_group_q <= BATCH_LEN_W'(pending_q) + 1'b1;
      end
      if (watch_push && commit) begin
        watch_live_q <= 1'b1;
      end else if (watch_push && rollback) begin
        watch_dead_q <= 1'b1;
      end else if (watch_push) begin
        watch_pending_q <= 1'b1;
      end else if (watch_pending_q && commit) begin
        watch_pending_q <= 1'b0;
        watch_live_q    <= 1'b1;
        watch_group_q   <= BATCH_LEN_W'(newly_committed);
      end else if (watch_pending_q && rollback) begin
        watch_pending_q <= 1'b0;
        watch_dead_q    <= 1'b1;
      end else if (watch_pending_q) begin
        watch_group_q <= watch_group_q + BATCH_LEN_W'(push_valid);
      end
    end
  end

  // reachability, for the cover run: the last token of a batch leaves the lagging lane after a
  // rollback, while the other lane has already passed it
  logic rolled_back_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rolled_back_q <= 1'b0;
    end else if (rollback && (pending_q != '0 || push_valid)) begin
      rolled_back_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      lagging_lane_passes_batch :
      cover (rolled_back_q && pop[0] && head[0].watch && watch_pos_q == 1 && out_q[LANES-1]);
    end
  end

  // every token leaves each lane in commit order, with the length of its batch on the first
  // token of the batch and zero on the others, and nothing uncommitted or rolled back leaves.
  // once a batch has started to leave, its next token waits at the head, and a head that is not
  // popped stays.
  logic   [BATCH_LEN_W-1:0] watch_len;
  logic   [BATCH_LEN_W-1:0] pop_left_q  [LANES];
  logic   [      LANES-1:0] head_held_q;
  token_t                   head_last_q [LANES];

  assign watch_len = (watch_pos_q == '0) ? watch_group_q : '0;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (!rst_n) begin
        pop_left_q[lane] <= '0;
      end else if (pop[lane]) begin
        pop_left_q[lane] <= (pop_left_q[lane] != '0) ? pop_left_q[lane] - 1'b1
            : ((head[lane].batch_len > 1) ? head[lane].batch_len - 1'b1 : '0);
      end
      head_held_q[lane] <= rst_n && head_valid[lane] && !pop[lane];
      head_last_q[lane] <= head[lane];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    always_comb begin
      if (rst_n) begin
        watched_token_in_order :
        assert (!(pop[lane] && head[lane].watch) || (watch_live_q && !out_q[lane]
            && ahead_q[lane] == '0 && head[lane].data == watch_data_q
            && head[lane].batch_len == watch_len));

        watched_token_not_overtaken :
        assert (!(pop[lane] && watch_live_q && !out_q[lane] && ahead_q[lane] == '0)
            || head[lane].watch);

        nothing_uncommitted_leaves :
        assert (!(pop[lane] && watch_pending_q && ahead_q[lane] == '0));

        rolled_back_never_leaves : assert (!(pop[lane] && head[lane].watch && watch_dead_q));

        head_only_when_committed : assert (!head_valid[lane] || committed_q[lane] != '0);

        batch_continues_at_head :
        assert (pop_left_q[lane] == '0 || (head_valid[lane] && head[lane].batch_len == '0));

        head_stays_until_popped :
        assert (!head_held_q[lane] || (head_valid[lane] && head[lane] == head_last_q[lane]));

        batch_length_legal :
        assert (!head_valid[lane] || 32'(head[lane].batch_len) <= CFG.max_batch);

        head_starts_batch :
        assert (!head_valid[lane] || pop_left_q[lane] != '0 || head[lane].batch_len != '0);
      end
    end

    // invariants that make the properties inductive: the fifo's counters and pointers agree with
    // the model, and the watched token sits exactly where its position says
    localparam int unsigned ADDR_W = ery_pkg::clog2_min1(DEPTH);

    // position in the ring of a sum below twice the depth
    function automatic logic [31:0] wrap(logic [31:0] value);
      return (value >= DEPTH) ? value - DEPTH : value;
    endfunction

    logic   [31:0] pending_dut;
    logic   [31:0] committed_dut;
    logic   [31:0] unread_dut;
    logic   [31:0] out_count;
    logic   [31:0] write_ptr;
    logic   [31:0] commit_ptr;
    logic   [31:0] fetch_ptr;
    logic          live;
    logic   [31:0] ahead;
    token_t        read_token;
    logic          slots_ok;

    assign pending_dut = 32'(g_lane[lane].u_tokens.pending_q);
    assign committed_dut = 32'(g_lane[lane].u_tokens.committed_q);
    assign unread_dut = 32'(g_lane[lane].u_tokens.unread_q);
    assign out_count = 32'(g_lane[lane].u_tokens.out_count);
    assign write_ptr = 32'(g_lane[lane].u_tokens.write_ptr_q);
    assign commit_ptr = 32'(g_lane[lane].u_tokens.commit_ptr_q);
    assign fetch_ptr = 32'(g_lane[lane].u_tokens.fetch_ptr_q);
    assign live = watch_live_q && !out_q[lane];
    assign ahead = 32'(ahead_q[lane]);
    assign read_token = token_t'(g_lane[lane].u_tokens.u_entries.g_flops.rd_data_q);

    // the committed tokens still to pass the group count split exactly into batches, each of
    // whose length is stored at its first token
    logic        [31:0] processed;
    logic        [31:0] committed_all;
    logic        [31:0] group_left;
    logic               tiles_ok;
    logic               watch_start_ok;
    logic signed [31:0] watch_start;

    assign processed = 32'(head_valid[lane]) + 32'(g_lane[lane].u_tokens.skid_valid_q);
    assign committed_all = committed_dut;
    assign group_left = 32'(g_lane[lane].u_tokens.group_left_q);
    assign watch_start = $signed(ahead) - $signed(32'(watch_pos_q));

    logic [31:0] tile_index[DEPTH+1];
    logic [31:0] tile_length[DEPTH];
    logic [DEPTH-1:0] tile_bad;
    logic [DEPTH-1:0] tile_watch_bad;

    logic [BATCH_LEN_W-1:0] lengths_view[DEPTH];

    // the length store read at fixed addresses, so that the walk below only selects among them
    for (genvar a = 0; a < DEPTH; a++) begin : g_view
      assign lengths_view[a] = g_lane[lane].u_tokens.u_lengths.g_flops.mem[a];
    end

    assign tile_index[0] = processed + group_left;

    for (genvar step = 0; step < DEPTH; step++) begin : g_tile
      logic [31:0] address;
      logic        here;
      logic [31:0] stored;

      always_comb begin
        stored = '0;
        for (int unsigned a = 0; a < DEPTH; a++) begin
          if (address == a) stored = 32'(lengths_view[a]);
        end
      end

      assign here = tile_index[step] < committed_all;
      assign address = wrap(fetch_ptr + tile_index[step] - out_count);
      assign tile_length[step] = !here ? '0
          : (tile_index[step] == processed && g_lane[lane].u_tokens.read_busy_q)
          ? 32'(g_lane[lane].u_tokens.u_lengths.g_flops.rd_data_q)
          : stored;
      assign tile_index[step+1] = tile_index[step] + tile_length[step];
      assign tile_bad[step] = here && (tile_length[step] == 0 || tile_length[step] > CFG.max_batch);
      assign tile_watch_bad[step] = here && live && watch_start >= 0
          && ((32'(watch_start) == tile_index[step] && tile_length[step] != 32'(watch_group_q))
          || (32'(watch_start) > tile_index[step]
          && 32'(watch_start) < tile_index[step] + tile_length[step]));
    end

    assign tiles_ok = (processed + group_left <= committed_all) && (group_left < CFG.max_batch)
        && tile_bad == '0 && tile_index[DEPTH] == committed_all;
    assign watch_start_ok = (tile_watch_bad == '0) && !(live && watch_start >= 0
        && 32'(watch_start) >= processed && 32'(watch_start) < processed + group_left)
        && !(live && (watch_start < 0
        || 32'(watch_start) < processed)
        && watch_start + $signed(
        32'(watch_group_q)
    ) > $signed(
        processed
    ) && watch_start + $signed(
        32'(watch_group_q)
    ) != $signed(
        processed + group_left
    ));

    // the tokens in the head and skid registers: the head starts a batch unless the last pop
    // left some of its batch, and the group count holds what is left of the last one's batch
    token_t        head_token;
    token_t        skid_token;
    logic   [31:0] left_after_head;
    logic   [31:0] left_after_skid;
    logic          skid_starts;
    logic          groups_ok;

    assign head_token = g_lane[lane].u_tokens.head_q;
    assign skid_token = g_lane[lane].u_tokens.skid_q;
    assign left_after_head = (pop_left_q[lane] == '0) ? 32'(head_token.batch_len) - 1
        : 32'(pop_left_q[lane]) - 1;
    assign skid_starts = (left_after_head == 0);
    assign left_after_skid = skid_starts ? 32'(skid_token.batch_len) - 1 : left_after_head - 1;

    always_comb begin
      groups_ok = 1'b1;
      if (processed == 0) begin
        groups_ok = (pop_left_q[lane] == '0) && (group_left == 0);
      end else begin
        if ((head_token.batch_len != '0) != (pop_left_q[lane] == '0)) groups_ok = 1'b0;
        if (32'(head_token.batch_len) > CFG.max_batch) groups_ok = 1'b0;
        if (processed == 1 && group_left != left_after_head) groups_ok = 1'b0;
        if (processed == 2) begin
          if ((skid_token.batch_len != '0) != skid_starts) groups_ok = 1'b0;
          if (32'(skid_token.batch_len) > CFG.max_batch) groups_ok = 1'b0;
          if (group_left != left_after_skid) groups_ok = 1'b0;
        end
      end
    end

    always_comb begin
      slots_ok = 1'b1;
      for (int unsigned a = 0; a < DEPTH; a++) begin
        logic   [31:0] from_fetch;
        logic   [31:0] from_commit;
        token_t        entry;
        entry = token_t'(g_lane[lane].u_tokens.u_entries.g_flops.mem[a]);
        from_fetch = (a >= fetch_ptr) ? a - fetch_ptr : a + DEPTH - fetch_ptr;
        from_commit = (a >= commit_ptr) ? a - commit_ptr : a + DEPTH - commit_ptr;
        if (from_fetch < unread_dut) begin
          if (entry.watch != (live && ahead == out_count + from_fetch)) slots_ok = 1'b0;
          if (entry.watch && entry.data != watch_data_q) slots_ok = 1'b0;
        end
        if (from_commit < pending_dut) begin
          if (entry.watch != (watch_pending_q && 32'(watch_pos_q) == from_commit)) slots_ok = 1'b0;
          if (entry.watch && entry.data != watch_data_q) slots_ok = 1'b0;
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        model_counts :
        assert (pending_dut == 32'(pending_q) && committed_dut == 32'(committed_q[lane])
            && unread_dut + out_count == committed_dut);

        pointers :
        assert (write_ptr < DEPTH && commit_ptr < DEPTH && fetch_ptr < DEPTH && write_ptr == wrap(
            commit_ptr + pending_dut
        ) && wrap(
            fetch_ptr + unread_dut
        ) == commit_ptr && pending_dut + committed_dut <= DEPTH);

        room_counted :
        assert (32'(g_lane[lane].u_tokens.used_q) == pending_dut + committed_dut
            && g_lane[lane].u_tokens.room_q == (pending_dut + committed_dut != DEPTH));

        output_stage :
        assert (out_count <= 2 && (!g_lane[lane].u_tokens.skid_valid_q
            || (head_valid[lane] && !g_lane[lane].u_tokens.read_busy_q)));

        watch_pending_place :
        assert (!watch_pending_q || (ahead == committed_dut + 32'(watch_pos_q)
            && 32'(watch_pos_q) < pending_dut));

        watch_live_place : assert (!live || ahead < committed_dut);

        watch_in_head :
        assert (!head_valid[lane] || (g_lane[lane].u_tokens.head_q.watch == (live && ahead == 0)
            && (!g_lane[lane].u_tokens.head_q.watch
            || g_lane[lane].u_tokens.head_q.data == watch_data_q)));

        watch_in_skid :
        assert (!g_lane[lane].u_tokens.skid_valid_q
            || (g_lane[lane].u_tokens.skid_q.watch == (live && ahead == 1)
            && (!g_lane[lane].u_tokens.skid_q.watch
            || g_lane[lane].u_tokens.skid_q.data == watch_data_q)));

        watch_in_read :
        assert (!g_lane[lane].u_tokens.read_busy_q
            || (read_token.watch == (live && ahead == 32'(head_valid[lane]))
            && (!read_token.watch || read_token.data == watch_data_q)));

        watch_in_entries : assert (slots_ok);

        batches_tile : assert (tiles_ok && groups_ok && 32'(pop_left_q[lane]) < CFG.max_batch);

        watch_batch_place :
        assert (watch_start_ok && (!watch_pending_q || 32'(watch_group_q) == pending_dut)
            && (!live || (watch_pos_q < watch_group_q && 32'(watch_group_q) <= CFG.max_batch)));

        head_batch_length :
        assert (!(head_valid[lane] && g_lane[lane].u_tokens.head_q.watch && live)
            || g_lane[lane].u_tokens.head_q.batch_len == watch_len);

        skid_batch_length :
        assert (!(g_lane[lane].u_tokens.skid_valid_q && g_lane[lane].u_tokens.skid_q.watch && live)
            || g_lane[lane].u_tokens.skid_q.batch_len == watch_len);

        next_of_batch_on_the_way :
        assert (!(head_valid[lane] && head[lane].batch_len > 1)
            || g_lane[lane].u_tokens.skid_valid_q || g_lane[lane].u_tokens.read_busy_q);

        pop_left_place :
        assert (pop_left_q[lane] == '0 || (processed >= 1 && head[lane].batch_len == '0
            && (processed + group_left >= 32'(pop_left_q[lane]))));

        watch_states :
        assert (32'(watch_pending_q) + 32'(watch_live_q) + 32'(watch_dead_q) <= 1
            && (watch_used_q || !(watch_pending_q || watch_live_q || watch_dead_q || out_q[lane]))
            && (!out_q[lane] || watch_live_q));
      end
    end
  end

endmodule
