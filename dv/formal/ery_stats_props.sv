module ery_stats_props #(
    parameter int unsigned SIZE = ery_pkg::SIZE_FORMAL,
    parameter bit INVARIANTS = 1'b1,
    localparam int unsigned FLOW_W = ery_pkg::FLOW_W
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             phase_start,
    input logic                [      31:0] timestamp,
    input ery_pkg::stats_op_t               stats_op,
    input logic                             sweep_req_valid,
    input ery_pkg::sweep_req_t              sweep_req,
    input logic                [FLOW_W-1:0] watch_flow
);

  localparam ery_pkg::ery_cfg_t CFG = ery_pkg::cfg_of(SIZE);
  localparam int unsigned FLOWS = CFG.flows;
  localparam int unsigned BANKS = 2;
  localparam logic ARRIVAL_FLIP = 1'(ery_pkg::stats_delay(CFG));
  localparam int unsigned STAGES = 5;

  logic                                phase_q;
  logic                                init_done;
  logic                                sweep_req_ready;
  logic                                sweep_rsp_valid;
  ery_pkg::sweep_rsp_t                 sweep_rsp;
  logic                                flush_busy;
  logic                   [FLOW_W-1:0] flush_flow;
  logic                                flush_gap_req;
  logic                                flush_gap_bank;
  logic                                flush_rsp_valid;
  ery_pkg::flush_counts_t              flush_rsp;
  logic                                err_valid;
  ery_pkg::elog_loc_t                  err_loc;
  logic                                counter_read_valid;
  ery_pkg::counter_read_t              counter_read;

  ery_stats #(
      .CFG (CFG),
      .LANE(0)
  ) u_stats (
      .clk               (clk),
      .rst_n             (rst_n),
      .phase_i           (phase_q),
      .timestamp_i       (timestamp),
      .stats_op_i        (stats_op),
      .init_done         (init_done),
      .sweep_req_valid   (sweep_req_valid),
      .sweep_req_ready   (sweep_req_ready),
      .sweep_req         (sweep_req),
      .sweep_rsp_valid   (sweep_rsp_valid),
      .sweep_rsp         (sweep_rsp),
      .flush_busy        (flush_busy),
      .flush_flow        (flush_flow),
      .flush_gap_req     (flush_gap_req),
      .flush_gap_bank    (flush_gap_bank),
      .flush_rsp_valid   (flush_rsp_valid),
      .flush_rsp         (flush_rsp),
      .err_valid         (err_valid),
      .err_loc           (err_loc),
      .counter_read_valid(counter_read_valid),
      .counter_read      (counter_read)
  );

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // the lane's phase toggles in every cycle from any start
  always_ff @(posedge clk) begin
    if (!started_q) begin
      phase_q <= phase_start;
    end else begin
      phase_q <= !phase_q;
    end
  end

  // environment: operations result initialization on flows in range, one flush open at a time,
  // counter reads within the read entries, and sweep requests held until taken or withdrawn
  logic                             flush_open_q;
  logic                             read_open_q;
  logic                             sweep_wait_q;
  ery_pkg::sweep_req_t              sweep_held_q;
  logic                             flow_first_q;
  logic                [FLOW_W-1:0] flow_held_q;
  logic                             hit;
  logic                             flush;
  logic                             read;

  assign hit   = stats_op.valid && !stats_op.read && !stats_op.flush;
  assign flush = stats_op.valid && !stats_op.read && stats_op.flush;
  assign read  = stats_op.valid && stats_op.read;

  always_comb begin
    if (started_q) begin
      assume (!stats_op.valid || init_done);
      assume (!stats_op.valid || {1'b0, stats_op.flow} < (FLOW_W + 1)'(FLOWS));
      assume (!(stats_op.read && stats_op.flush));
      assume (!flush || !flush_open_q);
      assume (!read || !read_open_q);
      assume (!sweep_req_valid || {1'b0, sweep_req.flow} < (FLOW_W + 1)'(FLOWS));
      assume (!sweep_wait_q || !sweep_req_valid || sweep_req == sweep_held_q);
      assume ({1'b0, watch_flow} < (FLOW_W + 1)'(FLOWS));
      assume (flow_first_q || watch_flow == flow_held_q);
      assume (stats_op.length == '0 && timestamp == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_open_q <= 1'b0;
      read_open_q  <= 1'b0;
      sweep_wait_q <= 1'b0;
      flow_first_q <= 1'b1;
    end else begin
      if (flush) begin
        flush_open_q <= 1'b1;
      end else if (flush_rsp_valid) begin
        flush_open_q <= 1'b0;
      end
      if (read) begin
        read_open_q <= 1'b1;
      end else if (counter_read_valid) begin
        read_open_q <= 1'b0;
      end
      sweep_wait_q <= sweep_req_valid && !sweep_req_ready;
      flow_first_q <= 1'b0;
    end
    sweep_held_q <= sweep_req;
    flow_held_q  <= watch_flow;
  end

  // abstract packet counts of the watched flow
  // hits: every hit of the flow at the port. count_q: its count and error bit in each bank in the
  // order the unit takes operations, which a hit raises by one and a clear returns and sets to
  // zero. returned_q: every count that a clear has taken. The model saturates as the counters do.
  typedef struct packed {
    logic        error;
    logic [31:0] packets;
  } model_t;

  function automatic model_t model_after(model_t prior, logic add, logic clear);
    model_t result;
    result = prior;
    if (add && clear) begin
      result = '{error: 1'b0, packets: 32'd1};
    end else if (add) begin
      result = (prior.packets == '1) ?
      '{error: 1'b1, packets: '1}
      :
      '{error: prior.error, packets: prior.packets + 1'b1};
    end else if (clear) begin
      result = '0;
    end
    return result;
  endfunction

  function automatic model_t row_model(ery_pkg::stats_counts_t counts);
    return '{error: counts.error, packets: counts.packets};
  endfunction

  // the operation that the unit takes in this cycle, in its own order
  logic          op_valid;
  logic          op_bank;
  logic          op_add;
  logic          op_clear;
  logic          op_here;
  model_t        count_q      [BANKS];
  model_t        count_before;
  model_t        count_after;
  logic   [35:0] hits_q;
  logic   [35:0] returned_q;
  logic          saturated_q;

  assign op_valid = u_stats.op_next.valid;
  assign op_bank = u_stats.op_next.bank;
  assign op_add = u_stats.op_next.add;
  assign op_clear = u_stats.op_next.clear;
  assign op_here = op_valid && (u_stats.op_next.flow == watch_flow);
  assign count_before = count_q[op_bank];
  assign count_after = model_after(count_before, op_add, op_clear);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q[0]  <= '0;
      count_q[1]  <= '0;
      hits_q      <= '0;
      returned_q  <= '0;
      saturated_q <= 1'b0;
    end else begin
      if (op_here && op_add && !op_clear && count_before.packets == '1) begin
        saturated_q <= 1'b1;
      end
      if (op_here) begin
        count_q[op_bank] <= count_after;
        if (op_clear) begin
          returned_q <= returned_q + 36'(count_before.packets);
        end
      end
      if (hit && stats_op.flow == watch_flow) begin
        hits_q <= hits_q + 1'b1;
      end
    end
  end

  // the operations of the flow in the unit's pipeline: stages 0 to 4 are the read, capture,
  // check, add and carry registers, 5 the write and 6 and 7 the two writes kept for forwarding
  localparam int unsigned PIPE = 8;

  logic   [PIPE-1:0] here_q;
  logic   [PIPE-1:0] bank_q;
  logic   [PIPE-1:0] add_q;
  logic   [PIPE-1:0] clear_q;
  model_t            before_q[PIPE];
  model_t            after_q [PIPE];
  logic   [PIPE-1:0] writes;

  assign writes = here_q & (add_q | clear_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      here_q <= '0;
    end else begin
      here_q <= {here_q[PIPE-2:0], op_here};
    end
    bank_q      <= {bank_q[PIPE-2:0], op_bank};
    add_q       <= {add_q[PIPE-2:0], op_add};
    clear_q     <= {clear_q[PIPE-2:0], op_clear};
    before_q[0] <= count_before;
    after_q[0]  <= count_after;
    for (int s = 1; s < PIPE; s++) begin
      before_q[s] <= before_q[s-1];
      after_q[s]  <= after_q[s-1];
    end
  end

  // port responses of the watched flow, in step with the unit's response registers
  logic        sweep_expect_valid_q;
  logic [31:0] sweep_expect_q;
  logic        flush_in_valid_q;
  logic [31:0] flush_in_q;
  logic        flush_part_valid_q;
  logic [31:0] flush_part_q;
  logic        flush_sum_valid_q;
  logic [32:0] flush_sum_q;
  logic        flush_rsp_expect_q;
  logic [32:0] flush_rsp_sum_q;
  logic [ 1:0] flush_clears_q;
  logic        carry_here;

  assign carry_here = here_q[4];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_expect_valid_q <= 1'b0;
      flush_in_valid_q     <= 1'b0;
      flush_part_valid_q   <= 1'b0;
      flush_sum_valid_q    <= 1'b0;
      flush_rsp_expect_q   <= 1'b0;
      flush_clears_q       <= '0;
    end else begin
      sweep_expect_valid_q <= carry_here && u_stats.u_rmw.op_carry_q.sweep;
      flush_in_valid_q     <= carry_here && u_stats.u_rmw.op_carry_q.flush;
      if (flush_in_valid_q) begin
        flush_part_valid_q <= !flush_part_valid_q;
      end
      flush_sum_valid_q  <= flush_in_valid_q && flush_part_valid_q;
      flush_rsp_expect_q <= flush_sum_valid_q;
      if (flush_rsp_valid) begin
        flush_clears_q <= '0;
      end else if (op_here && u_stats.op_next.flush) begin
        flush_clears_q <= flush_clears_q + 1'b1;
      end
    end
    sweep_expect_q <= before_q[4].packets;
    flush_in_q     <= before_q[4].packets;
    if (flush_in_valid_q) begin
      flush_part_q <= flush_in_q;
      flush_sum_q  <= 33'(flush_part_q) + 33'(flush_in_q);
    end
    flush_rsp_sum_q <= flush_sum_q;
  end

  // flushes are given for the watched flow only, which is free, so every flow is covered
  always_comb begin
    if (started_q) begin
      assume (!flush || stats_op.flow == watch_flow);
    end
  end

  // reachability, for the cover run: a sweep and a flush return counts of two hits
  always_comb begin
    if (rst_n) begin
      sweep_returns_two :
      cover (sweep_rsp_valid && sweep_rsp.flow == watch_flow && sweep_rsp.counts.packets == 32'd2);

      flush_returns_two : cover (flush_rsp_valid && flush_rsp.packets == 32'd2);
    end
  end

  // properties
  always_comb begin
    if (rst_n) begin
      // every hit of the flow enters the unit's order in its own cycle
      hit_taken : assert (!hit || (op_valid && op_add && u_stats.op_next.flow == stats_op.flow));

      // conservation: the hits equal the counts in the banks plus every count a clear took, until
      // a count saturates and from then on marks its row with the error bit
      hits_conserved :
      assert (saturated_q
          || hits_q == 36'(count_q[0].packets) + 36'(count_q[1].packets) + returned_q);

      no_error_before_saturation : assert (saturated_q || (!count_q[0].error && !count_q[1].error));

      // a hit writes its count plus one, and a clear takes exactly the count prior it
      hit_writes_count :
      assert (!(carry_here && u_stats.u_rmw.op_carry_q.add) || row_model(
          u_stats.new_counts
      ) == after_q[4]);

      clear_returns_count :
      assert (!(carry_here && u_stats.u_rmw.op_carry_q.clear) || row_model(
          u_stats.u_rmw.returned_q
      ) == before_q[4]);

      // the sweep response and the flush response carry those counts
      sweep_response_count :
      assert ((sweep_rsp_valid && sweep_rsp.flow == watch_flow) == sweep_expect_valid_q
          && (!sweep_expect_valid_q || sweep_rsp.counts.packets == sweep_expect_q));

      flush_response_count :
      assert (flush_rsp_valid == flush_rsp_expect_q && (!flush_rsp_expect_q
          || flush_rsp.packets == (flush_rsp_sum_q[32] ? '1 : flush_rsp_sum_q[31:0])));
    end
  end

  // invariants that make the properties inductive
  localparam int unsigned COUNTER_W = ery_pkg::COUNTER_W;
  localparam int unsigned COUNTER_CW_W = ery_pkg::COUNTER_CW_W;

  typedef logic [COUNTER_CW_W-1:0] codeword_t;

  codeword_t stored     [BANKS];
  codeword_t stored_code[BANKS];
  codeword_t read_code  [BANKS];
  codeword_t check_code;
  codeword_t write_code;
  logic      phase_bank;

  for (genvar b = 0; b < BANKS; b++) begin : g_code
    assign stored[b] = u_stats.g_bank[b].g_part[0].u_counters.g_flops.mem[watch_flow];

    ery_secded_enc #(
        .DATA_W(COUNTER_W)
    ) u_stored_code (
        .data    (stored[b][COUNTER_W-1:0]),
        .codeword(stored_code[b])
    );

    ery_secded_enc #(
        .DATA_W(COUNTER_W)
    ) u_read_code (
        .data    (u_stats.g_bank[b].g_part[0].u_counters.g_flops.rdata_q[COUNTER_W-1:0]),
        .codeword(read_code[b])
    );
  end

  ery_secded_enc #(
      .DATA_W(COUNTER_W)
  ) u_check_code (
      .data    (u_stats.u_rmw.codeword_q[COUNTER_W-1:0]),
      .codeword(check_code)
  );

  ery_secded_enc #(
      .DATA_W(COUNTER_W)
  ) u_write_code (
      .data    (u_stats.u_rmw.write_q.counts),
      .codeword(write_code)
  );

  // the bank of a slot that arrived s+1 cycles ago
  assign phase_bank = phase_q ^ ARRIVAL_FLIP;

  function automatic logic stage_bank(int unsigned stage);
    return phase_bank ^ 1'(stage + 1);
  endfunction

  // count of a bank prior the oldest of its operations at the given stages and younger ones,
  // which is what a read at that point has seen
  function automatic model_t seen_from(int unsigned oldest, logic bank);
    model_t value;
    value = count_q[bank];
    for (int s = 0; s < PIPE; s++) begin
      if (s <= oldest && here_q[s] && bank_q[s] == bank) begin
        value = before_q[s];
      end
    end
    return value;
  endfunction

  ery_pkg::stats_counts_t            codeword_counts;
  ery_pkg::stats_counts_t            read_counts;
  ery_pkg::stats_counts_t            rdata_counts    [BANKS];
  codeword_t                         rdata           [BANKS];
  logic                   [PIPE-1:0] chain_ok;
  logic                   [     4:0] flush_ops;

  assign codeword_counts = ery_pkg::stats_counts_t'(u_stats.u_rmw.codeword_q[COUNTER_W-1:0]);
  assign read_counts = u_stats.u_rmw.read_counts_q;
  for (genvar b = 0; b < BANKS; b++) begin : g_rdata
    assign rdata[b] = u_stats.g_bank[b].g_part[0].u_counters.g_flops.rdata_q;
    assign rdata_counts[b] = ery_pkg::stats_counts_t'(rdata[b][COUNTER_W-1:0]);
  end

  // each operation leaves the count that the next one of its bank starts from
  for (genvar s = 0; s < PIPE; s++) begin : g_chain
    always_comb begin
      model_t next_before;
      logic   found;
      next_before = count_q[bank_q[s]];
      found = 1'b0;
      for (int y = s - 2; y >= 0; y -= 2) begin
        if (here_q[y] && bank_q[y] == bank_q[s] && !found) begin
          next_before = before_q[y];
          found = 1'b1;
        end
      end
      chain_ok[s] = !here_q[s] || (after_q[s] == model_after(before_q[s], add_q[s], clear_q[s]) &&
                                   bank_q[s] == stage_bank(s) && after_q[s] == next_before);
    end
  end

  always_comb begin
    flush_ops = '0;
    flush_ops += 5'(u_stats.op_read_q.valid && u_stats.op_read_q.flush);
    flush_ops += 5'(u_stats.op_capture_q.valid && u_stats.op_capture_q.flush);
    flush_ops += 5'(u_stats.u_rmw.op_check_q.valid && u_stats.u_rmw.op_check_q.flush);
    flush_ops += 5'(u_stats.u_rmw.op_add_q.valid && u_stats.u_rmw.op_add_q.flush);
    flush_ops += 5'(u_stats.u_rmw.op_carry_q.valid && u_stats.u_rmw.op_carry_q.flush);
  end

  if (INVARIANTS) begin : g_invariants
    always_comb begin
      if (rst_n) begin
        stages_match :
        assert ((here_q[0] == (u_stats.op_read_q.valid && u_stats.op_read_q.flow == watch_flow))
            && (here_q[1] == (u_stats.op_capture_q.valid && u_stats.op_capture_q.flow == watch_flow))
            && (here_q[2] == (u_stats.u_rmw.op_check_q.valid && u_stats.u_rmw.op_check_q.flow == watch_flow))
            && (here_q[3] == (u_stats.u_rmw.op_add_q.valid && u_stats.u_rmw.op_add_q.flow == watch_flow))
            && (here_q[4] == (u_stats.u_rmw.op_carry_q.valid && u_stats.u_rmw.op_carry_q.flow == watch_flow))
            && (writes[5] == (u_stats.u_rmw.write_valid_q && u_stats.u_rmw.write_q.flow == watch_flow))
            && (writes[6] == (u_stats.u_rmw.written_valid_q[0] && u_stats.u_rmw.written_q[0].flow == watch_flow))
            && (writes[7] == (u_stats.u_rmw.written_valid_q[1] && u_stats.u_rmw.written_q[1].flow == watch_flow)));

        stage_flags_match :
        assert ((!here_q[0] || {u_stats.op_read_q.bank, u_stats.op_read_q.add,
            u_stats.op_read_q.clear} == {bank_q[0], add_q[0], clear_q[0]})
            && (!here_q[1] || {u_stats.op_capture_q.bank, u_stats.op_capture_q.add,
            u_stats.op_capture_q.clear} == {bank_q[1], add_q[1], clear_q[1]})
            && (!here_q[2] || {u_stats.u_rmw.op_check_q.bank, u_stats.u_rmw.op_check_q.add,
            u_stats.u_rmw.op_check_q.clear} == {bank_q[2], add_q[2], clear_q[2]})
            && (!here_q[3] || {u_stats.u_rmw.op_add_q.bank, u_stats.u_rmw.op_add_q.add,
            u_stats.u_rmw.op_add_q.clear} == {bank_q[3], add_q[3], clear_q[3]})
            && (!here_q[4] || {u_stats.u_rmw.op_carry_q.bank, u_stats.u_rmw.op_carry_q.add,
            u_stats.u_rmw.op_carry_q.clear} == {bank_q[4], add_q[4], clear_q[4]})
            && (!writes[5] || u_stats.u_rmw.write_q.bank == bank_q[5])
            && (!writes[6] || u_stats.u_rmw.written_q[0].bank == bank_q[6])
            && (!writes[7] || u_stats.u_rmw.written_q[1].bank == bank_q[7]));

        stage_banks :
        assert ((!u_stats.op_read_q.valid || u_stats.op_read_q.bank == stage_bank(
            0
        )) && (!u_stats.op_capture_q.valid || u_stats.op_capture_q.bank == stage_bank(
            1
        )) && (!u_stats.u_rmw.op_check_q.valid || u_stats.u_rmw.op_check_q.bank == stage_bank(
            2
        )) && (!u_stats.u_rmw.op_add_q.valid || u_stats.u_rmw.op_add_q.bank == stage_bank(
            3
        )) && (!u_stats.u_rmw.op_carry_q.valid || u_stats.u_rmw.op_carry_q.bank == stage_bank(
            4
        )) && (!u_stats.u_rmw.write_valid_q || u_stats.u_rmw.write_q.bank == stage_bank(
            5
        )) && (!u_stats.u_rmw.written_valid_q[0] || u_stats.u_rmw.written_q[0].bank == stage_bank(
            6
        )) && (!u_stats.u_rmw.written_valid_q[1] || u_stats.u_rmw.written_q[1].bank == stage_bank(
            7
        )));

        model_chain : assert (chain_ok == '1);

        stage_kinds :
        assert ((!u_stats.op_read_q.flush || u_stats.op_read_q.clear)
            && (!u_stats.op_capture_q.flush || u_stats.op_capture_q.clear)
            && (!u_stats.u_rmw.op_check_q.flush || u_stats.u_rmw.op_check_q.clear)
            && (!u_stats.u_rmw.op_add_q.flush || u_stats.u_rmw.op_add_q.clear)
            && (!u_stats.u_rmw.op_carry_q.flush || u_stats.u_rmw.op_carry_q.clear)
            && (!u_stats.op_read_q.sweep || (u_stats.op_read_q.clear && !u_stats.op_read_q.add))
            && (!u_stats.op_capture_q.sweep
            || (u_stats.op_capture_q.clear && !u_stats.op_capture_q.add))
            && (!u_stats.u_rmw.op_check_q.sweep || (u_stats.u_rmw.op_check_q.clear && !u_stats.u_rmw.op_check_q.add))
            && (!u_stats.u_rmw.op_add_q.sweep || (u_stats.u_rmw.op_add_q.clear && !u_stats.u_rmw.op_add_q.add))
            && (!u_stats.u_rmw.op_carry_q.sweep || (u_stats.u_rmw.op_carry_q.clear && !u_stats.u_rmw.op_carry_q.add)));

        stage_lengths :
        assert (u_stats.op_read_q.length == '0 && u_stats.op_capture_q.length == '0
            && u_stats.u_rmw.op_check_q.length == '0 && u_stats.u_rmw.op_add_q.length == '0
            && u_stats.u_rmw.op_carry_q.length == '0);

        stage_flows :
        assert ((!u_stats.op_read_q.valid || (32'(u_stats.op_read_q.flow) < FLOWS
            && (!u_stats.op_read_q.flush || u_stats.op_read_q.flow == watch_flow)))
            && (!u_stats.op_capture_q.valid || (32'(u_stats.op_capture_q.flow) < FLOWS
            && (!u_stats.op_capture_q.flush || u_stats.op_capture_q.flow == watch_flow)))
            && (!u_stats.u_rmw.op_check_q.valid || (32'(u_stats.u_rmw.op_check_q.flow) < FLOWS
            && (!u_stats.u_rmw.op_check_q.flush || u_stats.u_rmw.op_check_q.flow == watch_flow)))
            && (!u_stats.u_rmw.op_add_q.valid || (32'(u_stats.u_rmw.op_add_q.flow) < FLOWS
            && (!u_stats.u_rmw.op_add_q.flush || u_stats.u_rmw.op_add_q.flow == watch_flow)))
            && (!u_stats.u_rmw.op_carry_q.valid || (32'(u_stats.u_rmw.op_carry_q.flow) < FLOWS
            && (!u_stats.u_rmw.op_carry_q.flush || u_stats.u_rmw.op_carry_q.flow == watch_flow)))
            && (!u_stats.u_rmw.write_valid_q || 32'(u_stats.u_rmw.write_q.flow) < FLOWS)
            && (!u_stats.u_rmw.written_valid_q[0] || 32'(u_stats.u_rmw.written_q[0].flow) < FLOWS)
            && (!u_stats.u_rmw.written_valid_q[1] || 32'(u_stats.u_rmw.written_q[1].flow) < FLOWS)
            && (!u_stats.u_select.flush_wait_q.valid || 32'(u_stats.u_select.flush_wait_q.flow) < FLOWS)
            && (!(u_stats.u_select.read_valid_q[0] || u_stats.u_select.read_wait_q[0])
            || 32'(u_stats.u_select.read_flow_q[0]) < FLOWS));

        rows_stored :
        assert (!u_stats.init_done_q || (stored[0] == stored_code[0] && stored[1] == stored_code[1]
            && row_model(
            ery_pkg::stats_counts_t'(stored[0][COUNTER_W-1:0])
        ) == seen_from(
            5, 1'b0
        ) && row_model(
            ery_pkg::stats_counts_t'(stored[1][COUNTER_W-1:0])
        ) == seen_from(
            5, 1'b1
        )));

        before_init :
        assert (u_stats.init_done_q || (count_q[0] == '0 && count_q[1] == '0 && here_q == '0
            && !flush_open_q && (32'(u_stats.init_row_q) <= 32'(watch_flow)
            || (stored[0] == '0 && stored[1] == '0))));

        read_data :
        assert (!here_q[1] || (rdata[bank_q[1]] == read_code[bank_q[1]] && row_model(
            rdata_counts[bank_q[1]]
        ) == seen_from(
            5, bank_q[1]
        )));

        captured_data :
        assert (!here_q[2] || (u_stats.u_rmw.codeword_q == check_code && row_model(
            codeword_counts
        ) == seen_from(
            6, bank_q[2]
        )));

        checked_data :
        assert (!here_q[3] || (!u_stats.u_rmw.single_q && !u_stats.u_rmw.double_q && row_model(
            read_counts
        ) == seen_from(
            7, bank_q[3]
        ) && u_stats.u_rmw.near_q == writes[5] && u_stats.u_rmw.far_q == writes[7]));

        add_data :
        assert (!here_q[4] || (row_model(
            u_stats.u_rmw.returned_q
        ) == before_q[4] &&
            u_stats.u_rmw.packets_sum_q == {1'b0, (clear_q[4] ? 32'd0 : before_q[4].packets)} + 1'b1 &&
            u_stats.u_rmw.poison_q == (!clear_q[4] && before_q[4].error) && !u_stats.u_rmw.low_sum_q[32]));

        write_data :
        assert ((!writes[5] || (row_model(
            u_stats.u_rmw.write_q.counts
        ) == after_q[5] && u_stats.u_rmw.write_check_q == write_code[COUNTER_CW_W-1:COUNTER_W])) &&
            (!writes[6] || row_model(
            u_stats.u_rmw.written_q[0].counts
        ) == after_q[6]) && (!writes[7] || row_model(
            u_stats.u_rmw.written_q[1].counts
        ) == after_q[7]));

        flush_flow_state :
        assert ((u_stats.u_select.flush_busy_q == flush_open_q)
            && (!u_stats.u_select.flush_wait_q.valid || (flush_open_q && u_stats.u_select.flush_wait_q.flow == watch_flow))
            && (u_stats.u_select.flush_wait_q.valid == (flush_open_q && flush_clears_q == 2'd1))
            && (u_stats.flush_in_valid_q == flush_in_valid_q)
            && (u_stats.part_valid_q == flush_part_valid_q)
            && (u_stats.sum_valid_q == flush_sum_valid_q)
            && (u_stats.flush_rsp_valid_q == flush_rsp_expect_q)
            && (!flush_in_valid_q || u_stats.flush_in_q.packets == flush_in_q)
            && (!flush_part_valid_q || u_stats.part_q.packets == flush_part_q)
            && (!flush_sum_valid_q || {u_stats.sum_packets_carry, u_stats.sum_packets} == flush_sum_q)
            && flush_clears_q <= 2'd2
            && (flush_open_q ? (32'(flush_clears_q) == 32'(flush_ops) + 32'(flush_in_valid_q)
            + 32'(flush_part_valid_q) + 2 * (32'(flush_sum_valid_q) + 32'(flush_rsp_expect_q)))
            : (flush_clears_q == '0 && flush_ops == '0 && !flush_in_valid_q && !flush_part_valid_q
            && !flush_sum_valid_q && !flush_rsp_expect_q)));

        sweep_state :
        assert ((!u_stats.u_rmw.op_carry_q.valid || !u_stats.u_rmw.op_carry_q.flush
            || u_stats.u_rmw.op_carry_q.flow == watch_flow)
            && (!u_stats.sweep_rsp_valid_q || u_stats.sweep_rsp_q.flow != watch_flow
            || sweep_expect_valid_q)
            && (!sweep_expect_valid_q || (u_stats.sweep_rsp_valid_q
            && u_stats.sweep_rsp_q.flow == watch_flow
            && u_stats.sweep_rsp_q.counts.packets == sweep_expect_q)));
      end
    end
  end

endmodule
