module ery_export #(
    parameter ery_pkg::ery_cfg_t CFG = ery_pkg::CFG_FULL,
    parameter type sweep_req_t = ery_pkg::sweep_req_t,
    parameter type sweep_rsp_t = ery_pkg::sweep_rsp_t,
    parameter type flush_counts_t = ery_pkg::flush_counts_t,
    parameter type aw_t = ery_pkg::axi_aw_t,
    parameter type w_t = ery_pkg::axi_w_t,
    parameter type b_t = ery_pkg::axi_b_t,
    localparam int unsigned LANES = 2,
    localparam int unsigned FLOW_W = ery_pkg::FLOW_W
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                enable,
    input  logic                                                init_done,
    input  logic          [                   31:0]             sweep_period,
    input  logic          [ery_pkg::AXI_ADDR_W-1:0]             exp_base,
    input  logic          [                    4:0]             exp_size_log2,
    input  logic          [                   15:0]             exp_head,
    output logic          [                   15:0]             exp_tail,
    output logic                                                record_written,
    output logic                                                idle,
    output logic          [              LANES-1:0]             sweep_req_valid,
    input  logic          [              LANES-1:0]             sweep_req_ready,
    output sweep_req_t    [              LANES-1:0]             sweep_req,
    input  logic          [              LANES-1:0]             sweep_rsp_valid,
    input  sweep_rsp_t    [              LANES-1:0]             sweep_rsp,
    input  logic          [              LANES-1:0]             flush_busy,
    input  logic          [              LANES-1:0][FLOW_W-1:0] flush_flow,
    input  logic          [              LANES-1:0]             flush_rsp_valid,
    input  flush_counts_t [              LANES-1:0]             flush_rsp,
    input  logic          [              LANES-1:0]             flush_gap_req,
    input  logic          [              LANES-1:0]             flush_gap_bank,
    output logic          [              LANES-1:0]             gap_req,
    output logic          [              LANES-1:0]             gap_bank,
    input  logic          [              LANES-1:0]             gap_grant,
    output logic                                                flush_done_valid,
    output flush_counts_t                                       flush_done_counts,
    output aw_t                                                 m_aw,
    output logic                                                m_awvalid,
    input  logic                                                m_awready,
    output w_t                                                  m_w,
    output logic                                                m_wvalid,
    input  logic                                                m_wready,
    input  b_t                                                  m_b,
    input  logic                                                m_bvalid,
    output logic                                                m_bready,
    output logic                                                write_error,
    output logic          [             FLOW_W-1:0]             write_error_flow
);

  localparam int unsigned BANKS = 2 * LANES;
  localparam int unsigned ENTRIES = 4;
  localparam int unsigned ENTRY_W = 2;
  localparam int unsigned FLOWS = CFG.flows;
  localparam int unsigned FLOW_INDEX_W = ery_pkg::flow_idx_w(CFG);
  localparam int unsigned PACKETS_W = ery_pkg::EXPORT_PACKETS_W;
  localparam int unsigned BYTES_W = ery_pkg::EXPORT_BYTES_W;
  localparam int unsigned TERMS = 8;
  localparam int unsigned INDEX_W = 16;
  localparam int unsigned INFLIGHT_W = INDEX_W + 1;
  localparam int unsigned PERIOD_W = 32;

  localparam logic [FLOW_INDEX_W-1:0] LAST_FLOW = FLOW_INDEX_W'(FLOWS - 1);

  if (FLOWS < ENTRIES || (FLOWS & (FLOWS - 1)) != 0) begin : g_bad_config
    $error("ery_export: %0d flows, a power of two of at least %0d is needed", FLOWS, ENTRIES);
  end

  typedef ery_pkg::export_term_t term_t;
  typedef ery_pkg::export_record_t record_t;

  typedef struct packed {
    logic                    flush;
    logic [FLOW_W-1:0] flow;
    logic [INDEX_W-1:0]      index;
    logic                    phase;
  } side_t;

  function automatic term_t counts_term(ery_pkg::stats_counts_t counts);
    term_t term;
    term.has = (counts.packets != '0);
    term.stamp = counts.last_hit;
    term.error = counts.error;
    term.packets = PACKETS_W'(counts.packets);
    term.bytes = BYTES_W'(counts.bytes);
    return term;
  endfunction

  function automatic term_t flush_term(flush_counts_t counts);
    term_t term;
    term.has = 1'b0;
    term.stamp = '0;
    term.error = counts.error;
    term.packets = PACKETS_W'(counts.packets);
    term.bytes = BYTES_W'(counts.bytes);
    return term;
  endfunction

  // gather entries, one per flow in flight, at the flow's low index bits
  logic [ENTRIES-1:0] entry_valid_q;
  logic [ENTRIES-1:0][FLOW_W-1:0] entry_flow_q;
  logic [ENTRIES-1:0] entry_closed_q;
  logic [ENTRIES-1:0] entry_cancelled_q;
  logic [ENTRIES-1:0] entry_record_q;
  logic [ENTRIES-1:0][BANKS-1:0] entry_requested_q;
  logic [ENTRIES-1:0][BANKS-1:0] entry_got_q;
  ery_pkg::stats_counts_t [ENTRIES-1:0][BANKS-1:0] entry_counts_q;
  logic [ENTRY_W-1:0] head_q;

  // sweep
  logic pass_q;
  logic [FLOW_INDEX_W-1:0] flow_q;
  logic [FLOW_INDEX_W-1:0] flow_next;
  logic current_q;
  logic [PERIOD_W-1:0] elapsed_q;
  logic [ENTRY_W-1:0] current_entry;
  logic [ENTRY_W-1:0] next_entry;
  logic skip;
  logic [BANKS-1:0] accepted;
  logic [BANKS-1:0] requested_next;
  logic advance;
  logic pass_start;
  logic stop_q;
  logic pass_stop;
  logic pass_last;
  logic pass_end;
  logic allocate;
  logic [ENTRY_W-1:0] allocate_entry;
  logic buffer_empty;

  // responses
  logic [BANKS-1:0] response;
  logic [BANKS-1:0] response_to_flush;
  ery_pkg::stats_counts_t [BANKS-1:0] response_counts;
  logic [BANKS-1:0][ENTRY_W-1:0] response_entry;

  // flush
  logic flush_open_q;
  logic [FLOW_W-1:0] flush_flow_q;
  logic [LANES-1:0] flush_busy_q;
  logic [LANES-1:0] flush_arrival;
  logic flush_opens;
  logic [FLOW_W-1:0] flush_open_flow;
  logic [FLOW_W-1:0] flush_match_flow;
  logic flush_matching;
  logic [LANES-1:0] flush_lane_done_q;
  flush_counts_t [LANES-1:0] flush_lane_counts_q;
  logic [BANKS-1:0] flush_pending_q;
  logic [BANKS-1:0] flush_got_q;
  ery_pkg::stats_counts_t [BANKS-1:0] flush_counts_q;
  logic flush_summing_q;
  logic flush_result_q;
  flush_counts_t flush_result_counts_q;
  logic [INFLIGHT_W-1:0] flush_wait_q;
  logic absorb;
  logic [ENTRY_W-1:0] absorb_entry;
  logic flush_push;
  logic flush_done;

  // retire and ring
  logic [ENTRY_W-1:0] head;
  logic head_complete;
  logic head_retire;
  logic record_push;
  logic record_room;
  logic [INDEX_W-1:0] reserve_index;
  logic reserve_phase;
  logic [INFLIGHT_W-1:0] inflight;
  logic b_take;

  // sum tree
  side_t side_in;
  term_t [TERMS-1:0] terms_in;
  term_t total;
  side_t total_side;
  logic sum_valid_in;
  logic total_valid;
  logic packets_saturate;
  logic bytes_saturate;
  record_t record_out;

  // output
  logic out_push;

  assign current_entry = flow_q[ENTRY_W-1:0];
  assign flow_next = flow_q + 1'b1;
  assign next_entry = current_entry + 1'b1;
  assign buffer_empty = (entry_valid_q == '0);

  // sweep requests
  // each lane asks for the even bank of the flow first and then the odd one, and holds a
  // request until it is taken. a flow under flush is skipped, and a request that was waiting
  // for it is withdrawn.
  assign skip = flush_open_q && (flush_flow_q == FLOW_W'(flow_q));

  for (genvar lane = 0; lane < LANES; lane++) begin : g_request
    logic even_done;
    logic odd_done;

    assign even_done = entry_requested_q[current_entry][2*lane];
    assign odd_done = entry_requested_q[current_entry][2*lane+1];
    assign sweep_req_valid[lane] = current_q && !skip && !(even_done && odd_done);
    assign sweep_req[lane].bank = even_done;
    assign sweep_req[lane].flow = FLOW_W'(flow_q);
    assign accepted[2*lane] = sweep_req_valid[lane] && sweep_req_ready[lane] && !even_done;
    assign accepted[2*lane+1] = sweep_req_valid[lane] && sweep_req_ready[lane] && even_done;
  end

  assign requested_next = entry_requested_q[current_entry] | accepted;
  assign advance = current_q && (skip || (&requested_next));
  // a zero in sweep_period ends the pass even when a nonzero write follows before the flow
  // being read is done, so the zero is held until the pass ends
  assign pass_stop = stop_q || (sweep_period == '0);
  assign pass_last = (flow_q == LAST_FLOW) || pass_stop;
  assign pass_end = pass_q && (advance ? pass_last : (!current_q && pass_stop));
  assign pass_start = !pass_q && enable && init_done && (sweep_period != '0)
      && (elapsed_q >= sweep_period) && buffer_empty;

  // an entry is taken for the next flow in the cycle the current one is done, so that a flow
  // can start every cycle while the banks keep up
  always_comb begin
    allocate = 1'b0;
    allocate_entry = current_entry;
    if (pass_start) begin
      allocate = 1'b1;
      allocate_entry = '0;
    end else if (advance) begin
      allocate = !pass_last && !entry_valid_q[next_entry];
      allocate_entry = next_entry;
    end else if (pass_q && !current_q) begin
      allocate = !pass_stop && !entry_valid_q[current_entry];
    end
  end

  // elapsed_q saturates so that it never wraps back below a long period, and it resets to its
  // largest value so that the first pass after reset does not wait
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_q    <= 1'b0;
      flow_q    <= '0;
      current_q <= 1'b0;
      elapsed_q <= '1;
      stop_q    <= 1'b0;
    end else begin
      stop_q <= pass_q && pass_stop && !pass_end;
      if (pass_start) begin
        pass_q    <= 1'b1;
        flow_q    <= '0;
        current_q <= 1'b1;
        elapsed_q <= PERIOD_W'(1);
      end else begin
        if (elapsed_q != '1) begin
          elapsed_q <= elapsed_q + 1'b1;
        end
        if (advance) begin
          flow_q <= pass_last ? '0 : flow_next;
          pass_q <= !pass_last;
          current_q <= allocate;
        end else if (pass_end) begin
          flow_q <= '0;
          pass_q <= 1'b0;
        end else if (allocate) begin
          current_q <= 1'b1;
        end
      end
    end
  end

  // responses
  // a response of the flow under flush goes to the flush, whether it was asked for before the
  // flush opened or in its first cycle
  assign flush_match_flow = flush_open_q ? flush_flow_q : flush_open_flow;
  assign flush_matching   = flush_open_q || flush_opens;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_response
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      localparam int unsigned SOURCE = 2 * lane + bank;
      assign response[SOURCE] = sweep_rsp_valid[lane] && (sweep_rsp[lane].bank == 1'(bank));
      assign response_counts[SOURCE] = sweep_rsp[lane].counts;
      assign response_entry[SOURCE] = sweep_rsp[lane].flow[ENTRY_W-1:0];
      assign response_to_flush[SOURCE] = response[SOURCE] && flush_matching
          && (sweep_rsp[lane].flow == flush_match_flow);
    end
  end

  // flush arrival
  // the flush opens when its operation reaches the counters of either lane, and the other
  // lane's arrival must name the same flow
  assign flush_arrival = flush_busy & ~flush_busy_q;
  assign flush_opens = !flush_open_q && (|flush_arrival);
  assign flush_open_flow = flush_arrival[0] ? flush_flow[0] : flush_flow[1];

  // the entry of the flush's flow is taken over unless it leaves for the ring in this cycle,
  // in which case it counts as issued
  assign absorb_entry = flush_open_flow[ENTRY_W-1:0];
  assign absorb = flush_opens && entry_valid_q[absorb_entry] && !entry_cancelled_q[absorb_entry]
      && (entry_flow_q[absorb_entry] == flush_open_flow)
      && !(record_push && head == absorb_entry);

  // gather entries
  assign head = head_q;
  assign head_complete = entry_valid_q[head] && (entry_cancelled_q[head]
      || (entry_closed_q[head] && entry_got_q[head] == entry_requested_q[head]));
  assign record_push = head_complete && !entry_cancelled_q[head] && entry_record_q[head]
      && record_room && !flush_push;
  assign head_retire = head_complete && (entry_cancelled_q[head] || !entry_record_q[head]
      || record_push);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q     <= '0;
      entry_closed_q    <= '0;
      entry_cancelled_q <= '0;
      entry_record_q    <= '0;
      entry_requested_q <= '0;
      entry_got_q       <= '0;
      head_q            <= '0;
    end else begin
      if (pass_start) begin
        head_q <= '0;
      end else if (head_retire) begin
        head_q <= head_q + 1'b1;
      end
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (allocate && allocate_entry == ENTRY_W'(entry)) begin
          entry_valid_q[entry]     <= 1'b1;
          entry_closed_q[entry]    <= 1'b0;
          entry_cancelled_q[entry] <= 1'b0;
          entry_record_q[entry]    <= 1'b0;
          entry_requested_q[entry] <= '0;
          entry_got_q[entry]       <= '0;
        end else begin
          if (head_retire && head == ENTRY_W'(entry)) begin
            entry_valid_q[entry] <= 1'b0;
          end
          if (current_entry == ENTRY_W'(entry)) begin
            entry_requested_q[entry] <= requested_next;
            if (advance) begin
              entry_closed_q[entry] <= 1'b1;
              if (skip) begin
                entry_cancelled_q[entry] <= 1'b1;
              end
            end
          end
          if (absorb && absorb_entry == ENTRY_W'(entry)) begin
            entry_cancelled_q[entry] <= 1'b1;
          end
          for (int unsigned source = 0; source < BANKS; source++) begin
            if (response[source] && !response_to_flush[source]
                && response_entry[source] == ENTRY_W'(entry)) begin
              entry_got_q[entry][source] <= 1'b1;
              if (response_counts[source].packets != '0 || response_counts[source].error) begin
                entry_record_q[entry] <= 1'b1;
              end
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (allocate) begin
      entry_flow_q[allocate_entry] <= pass_start ? '0 : FLOW_W'(advance ? flow_next : flow_q);
    end
    for (int unsigned source = 0; source < BANKS; source++) begin
      if (response[source] && !response_to_flush[source]) begin
        entry_counts_q[response_entry[source]][source] <= response_counts[source];
      end
    end
  end

  // flush
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_busy_q      <= '0;
      flush_open_q      <= 1'b0;
      flush_lane_done_q <= '0;
      flush_pending_q   <= '0;
      flush_got_q       <= '0;
      flush_summing_q   <= 1'b0;
      flush_result_q    <= 1'b0;
      flush_wait_q      <= '0;
    end else begin
      flush_busy_q <= flush_busy;

      if (flush_opens) begin
        flush_open_q <= 1'b1;
        flush_wait_q <= inflight + INFLIGHT_W'(record_push) - INFLIGHT_W'(b_take);
      end else if (b_take && flush_wait_q != '0) begin
        flush_wait_q <= flush_wait_q - 1'b1;
      end

      for (int unsigned source = 0; source < BANKS; source++) begin
        if (response_to_flush[source]) begin
          flush_got_q[source] <= 1'b1;
          flush_pending_q[source] <= 1'b0;
        end else if (absorb) begin
          flush_got_q[source] <= entry_got_q[absorb_entry][source];
          flush_pending_q[source] <= entry_requested_q[absorb_entry][source]
              && !entry_got_q[absorb_entry][source];
        end
        if (flush_opens && accepted[source] && current_entry == absorb_entry
            && FLOW_W'(flow_q) == flush_open_flow) begin
          flush_pending_q[source] <= 1'b1;
        end
      end

      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (flush_rsp_valid[lane]) begin
          flush_lane_done_q[lane] <= 1'b1;
        end
      end

      if (flush_push) begin
        flush_summing_q <= 1'b1;
      end
      if (total_valid && total_side.flush) begin
        flush_result_q <= 1'b1;
      end

      if (flush_done) begin
        flush_open_q      <= 1'b0;
        flush_lane_done_q <= '0;
        flush_got_q       <= '0;
        flush_pending_q   <= '0;
        flush_summing_q   <= 1'b0;
        flush_result_q    <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (flush_opens) begin
      flush_flow_q <= flush_open_flow;
    end
    for (int unsigned source = 0; source < BANKS; source++) begin
      if (response_to_flush[source]) begin
        flush_counts_q[source] <= response_counts[source];
      end else if (absorb) begin
        flush_counts_q[source] <= entry_counts_q[absorb_entry][source];
      end
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (flush_rsp_valid[lane]) begin
        flush_lane_counts_q[lane] <= flush_rsp[lane];
      end
    end
    if (total_valid && total_side.flush) begin
      flush_result_counts_q <= '{
          error: record_out.error,
          packets: record_out.packets,
          bytes: record_out.bytes
      };
    end
  end

  assign flush_push = flush_open_q && !flush_summing_q && (&flush_lane_done_q)
      && (flush_pending_q == '0);
  assign flush_done = flush_result_q && (flush_wait_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_done_valid <= 1'b0;
    end else begin
      flush_done_valid <= flush_done;
    end
  end

  always_ff @(posedge clk) begin
    if (flush_done) begin
      flush_done_counts <= flush_result_counts_q;
    end
  end

  // sum tree input
  always_comb begin
    side_in  = '0;
    terms_in = '0;
    if (flush_push) begin
      side_in.flush = 1'b1;
      side_in.flow  = flush_flow_q;
      for (int unsigned source = 0; source < BANKS; source++) begin
        if (flush_got_q[source]) begin
          terms_in[source] = counts_term(flush_counts_q[source]);
        end
      end
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        terms_in[BANKS+lane] = flush_term(flush_lane_counts_q[lane]);
      end
    end else if (record_push) begin
      side_in.flow  = entry_flow_q[head];
      side_in.index = reserve_index;
      side_in.phase = reserve_phase;
      for (int unsigned source = 0; source < BANKS; source++) begin
        if (entry_got_q[head][source]) begin
          terms_in[source] = counts_term(entry_counts_q[head][source]);
        end
      end
    end
  end

  assign sum_valid_in = flush_push || record_push;

  // sum tree
  ery_export_sum #(
      .TERMS (TERMS),
      .term_t(term_t),
      .side_t(side_t)
  ) u_sum (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid_i(sum_valid_in),
      .side_i (side_in),
      .terms_i(terms_in),
      .valid_o(total_valid),
      .side_o (total_side),
      .total_o(total)
  );

  // saturation
  assign packets_saturate = (total.packets[PACKETS_W-1:32] != '0);
  assign bytes_saturate   = (total.bytes[BYTES_W-1:64] != '0);

  always_comb begin
    record_out.index = total_side.index;
    record_out.phase = total_side.phase;
    record_out.flow = total_side.flow;
    record_out.error = total.error || packets_saturate || bytes_saturate;
    record_out.packets = packets_saturate ? '1 : total.packets[31:0];
    record_out.bytes = bytes_saturate ? '1 : total.bytes[63:0];
    record_out.stamp = total.has ? total.stamp : '0;
  end

  // record writer
  assign out_push = total_valid && !total_side.flush;

  ery_export_write #(
      .record_t(record_t),
      .aw_t    (aw_t),
      .w_t     (w_t),
      .b_t     (b_t)
  ) u_write (
      .clk             (clk),
      .rst_n           (rst_n),
      .exp_base        (exp_base),
      .exp_size_log2   (exp_size_log2),
      .exp_head        (exp_head),
      .record_push     (record_push),
      .record_room     (record_room),
      .reserve_index   (reserve_index),
      .reserve_phase   (reserve_phase),
      .record_valid    (out_push),
      .record          (record_out),
      .inflight        (inflight),
      .response_taken  (b_take),
      .exp_tail        (exp_tail),
      .record_written  (record_written),
      .write_error     (write_error),
      .write_error_flow(write_error_flow),
      .m_aw            (m_aw),
      .m_awvalid       (m_awvalid),
      .m_awready       (m_awready),
      .m_w             (m_w),
      .m_wvalid        (m_wvalid),
      .m_wready        (m_wready),
      .m_b             (m_b),
      .m_bvalid        (m_bvalid),
      .m_bready        (m_bready)
  );

  assign idle = !pass_q && buffer_empty && (inflight == '0);

  // gap requests
  ery_export_gap #(
      .CFG        (CFG),
      .sweep_req_t(sweep_req_t)
  ) u_gap (
      .clk            (clk),
      .rst_n          (rst_n),
      .sweep_req_valid(sweep_req_valid),
      .sweep_req_ready(sweep_req_ready),
      .sweep_req      (sweep_req),
      .flush_gap_req  (flush_gap_req),
      .flush_gap_bank (flush_gap_bank),
      .gap_req        (gap_req),
      .gap_bank       (gap_bank),
      .gap_grant      (gap_grant)
  );

`ifndef SYNTHESIS
  one_flush_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_open_q && (|flush_arrival) |-> flush_open_flow == flush_flow_q);

  flush_result_only_when_open :
  assert property (@(posedge clk) disable iff (!rst_n) flush_push |-> !record_push && flush_open_q);

  for (genvar source = 0; source < BANKS; source++) begin : g_response_checks
    response_finds_its_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        response[source] && !response_to_flush[source]
        |-> entry_valid_q[response_entry[source]]
            && entry_requested_q[response_entry[source]][source]
            && !entry_got_q[response_entry[source]][source]
            && entry_flow_q[response_entry[source]] == sweep_rsp[source/2].flow);

    flush_response_was_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        response_to_flush[source] && flush_open_q |-> flush_pending_q[source]);
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_request_checks
    sweep_request_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        sweep_req_valid[lane] && !sweep_req_ready[lane] && !flush_opens
        |=> sweep_req_valid[lane] && $stable(
        sweep_req[lane]
    ));
  end

  sweep_stop_ends_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_q && pass_stop |=> !pass_q || (stop_q && current_q && $stable(
      flow_q
  )));

  sweep_stop_starts_no_flow :
  assert property (@(posedge clk) disable iff (!rst_n) pass_q && pass_stop |-> !allocate);

  flush_wait_covers_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) flush_wait_q <= inflight);

  // pass start against the period
  // since_start_q is wide enough never to saturate in a simulation
  logic started_q;
  logic [2*PERIOD_W-1:0] since_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q     <= 1'b0;
      since_start_q <= '0;
    end else if (pass_start) begin
      started_q     <= 1'b1;
      since_start_q <= (2 * PERIOD_W)'(1);
    end else begin
      since_start_q <= since_start_q + 1'b1;
    end
  end

  sweep_start_waits_for_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_start && started_q |-> since_start_q >= (2 * PERIOD_W)'(sweep_period));

  sweep_start_when_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pass_q && enable && init_done && sweep_period != '0 && buffer_empty
          && (!started_q || since_start_q >= (2 * PERIOD_W)'(sweep_period))
      |-> pass_start);
`endif

endmodule
