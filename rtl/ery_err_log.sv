module ery_err_log #(
    parameter int unsigned PORTS = 7,
    parameter int unsigned LANES = 2,
    parameter type elog_loc_t = ery_pkg::elog_loc_t,
    parameter type elog_status_t = ery_pkg::elog_status_t
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic         [PORTS-1:0] event_valid,
    input  elog_loc_t    [PORTS-1:0] event_loc,
    input  logic         [LANES-1:0] corrected,
    input  logic         [     31:0] timestamp,
    input  logic                     pop,
    output elog_status_t             status_o
);

  localparam int unsigned DEPTH = 16;
  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned HELD_W = $clog2(DEPTH + 1);
  localparam int unsigned WEIGHT_W = $clog2(PORTS + 1);
  localparam int unsigned COUNT_W = 16;

  typedef logic [INDEX_W-1:0] index_t;

  // entries
  elog_loc_t                entry_loc_q       [DEPTH];
  logic      [ COUNT_W-1:0] entry_count_q     [DEPTH];
  logic      [        31:0] entry_time_q      [DEPTH];
  logic      [   DEPTH-1:0] entry_valid_q;
  index_t                   head_q;
  index_t                   tail_q;
  logic      [  HELD_W-1:0] held_q;
  logic      [   DEPTH-1:0] head_onehot;
  logic      [   DEPTH-1:0] leaving;

  // input register
  logic      [   PORTS-1:0] in_valid_q;
  elog_loc_t                in_loc_q          [PORTS];

  // compare stage
  logic      [   DEPTH-1:0] entry_match       [PORTS];
  logic      [   PORTS-1:0] pipe_match        [PORTS];

  logic      [   PORTS-1:0] cmp_valid_q;
  elog_loc_t                cmp_loc_q         [PORTS];
  logic      [   DEPTH-1:0] cmp_entry_match_q [PORTS];
  logic      [   PORTS-1:0] cmp_pipe_match_q  [PORTS];

  // update stage
  logic      [   PORTS-1:0] upd_stored_q;
  index_t                   upd_index_q       [PORTS];

  logic      [   PORTS-1:0] entry_hit;
  logic      [   PORTS-1:0] pipe_hit;
  index_t                   entry_target      [PORTS];
  index_t                   pipe_target       [PORTS];
  logic      [   PORTS-1:0] merges;
  logic      [   PORTS-1:0] merged_leaving;
  index_t                   target            [PORTS];
  logic      [   PORTS-1:0] fresh;
  logic      [WEIGHT_W-1:0] rank              [PORTS];
  logic      [   PORTS-1:0] stored;
  index_t                   slot_index        [PORTS];
  logic      [  HELD_W-1:0] space;
  logic      [WEIGHT_W-1:0] stored_total;
  logic      [WEIGHT_W-1:0] drop_total;
  logic      [   DEPTH-1:0] allocate;
  logic      [   DEPTH-1:0] bump;
  elog_loc_t                allocate_loc      [DEPTH];

  logic      [WEIGHT_W-1:0] uncorrectable_in;
  logic      [         1:0] corrected_q;
  logic      [ COUNT_W-1:0] dropped_q;
  logic      [        31:0] ecc_corrected_q;
  logic      [        31:0] ecc_uncorrected_q;
  logic                     irq_q;
  logic                     pop_q;
  logic                     popped_q;
  logic      [  HELD_W-1:0] shown_q;

  if (PORTS < 1 || LANES > 2) begin : g_bad_config
    $error("ery_err_log: %0d event ports or %0d lanes outside the supported range", PORTS, LANES);
  end

  // input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= '0;
    end else begin
      in_valid_q <= event_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      in_loc_q[port] <= event_loc[port];
    end
  end

  // compare
  // each event is compared with the entries and with the events in the update stage, whose
  // entries are written only at the end of this cycle. the sources differ in source or lane, so
  // the events of one cycle never share a location.
  // a pop takes effect on the compares at once and on the entries one cycle later, so that an
  // event already past its compare never lands in an entry that has just been removed
  assign head_onehot = DEPTH'(1) << head_q;
  assign leaving = pop_q ? head_onehot : '0;

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        entry_match[port][entry] = entry_valid_q[entry] && !leaving[entry]
            && (entry_loc_q[entry] == in_loc_q[port]);
      end
      for (int unsigned other = 0; other < PORTS; other++) begin
        pipe_match[port][other] = cmp_valid_q[other] && (cmp_loc_q[other] == in_loc_q[port]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_valid_q <= '0;
    end else begin
      cmp_valid_q <= in_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      cmp_loc_q[port] <= in_loc_q[port];
      cmp_entry_match_q[port] <= entry_match[port];
      cmp_pipe_match_q[port] <= pipe_match[port];
    end
  end

  // update
  // an event that matched an event of the previous update follows it into its entry, and is new
  // if that one was dropped. the space does not count a pop of this cycle, which frees its entry
  // for the next one.
  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      entry_hit[port] = |cmp_entry_match_q[port];
      entry_target[port] = '0;
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        if (cmp_entry_match_q[port][entry]) begin
          entry_target[port] = entry_target[port] | index_t'(entry);
        end
      end
      pipe_hit[port] = |(cmp_pipe_match_q[port] & upd_stored_q);
      pipe_target[port] = '0;
      for (int unsigned other = 0; other < PORTS; other++) begin
        if (cmp_pipe_match_q[port][other] && upd_stored_q[other]) begin
          pipe_target[port] = pipe_target[port] | upd_index_q[other];
        end
      end
      merges[port] = cmp_valid_q[port] && (entry_hit[port] || pipe_hit[port]);
      target[port] = pipe_hit[port] ? pipe_target[port] : entry_target[port];
      fresh[port]  = cmp_valid_q[port] && !merges[port];
    end
  end

  assign space = HELD_W'(DEPTH) - held_q;

  always_comb begin
    stored_total = '0;
    drop_total   = '0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      rank[port] = stored_total;
      stored[port] = fresh[port] && (HELD_W'(rank[port]) < space);
      slot_index[port] = tail_q + index_t'(rank[port]);
      if (fresh[port]) begin
        stored_total = stored_total + 1'b1;
      end
      if (fresh[port] && !stored[port]) begin
        drop_total = drop_total + 1'b1;
      end
    end
  end

  // an event that merged into an entry leaving in this cycle takes its followers with it, which
  // then open a new entry
  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      merged_leaving[port] = leaving[target[port]];
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      allocate[entry] = 1'b0;
      bump[entry] = 1'b0;
      allocate_loc[entry] = '0;
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (stored[port] && slot_index[port] == index_t'(entry)) begin
          allocate[entry] = 1'b1;
          allocate_loc[entry] = allocate_loc[entry] | cmp_loc_q[port];
        end
        if (merges[port] && target[port] == index_t'(entry)) begin
          bump[entry] = 1'b1;
        end
      end
    end
  end

  // pop
  // the pop arrives one cycle after the register write that carries it. it is judged against the
  // count that a read in the write's cycle returned, less the pops still on their way, so that an
  // entry that software could not yet see stays.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shown_q  <= '0;
      pop_q    <= 1'b0;
      popped_q <= 1'b0;
    end else begin
      shown_q  <= held_q;
      pop_q    <= pop && (shown_q > HELD_W'(pop_q) + HELD_W'(popped_q));
      popped_q <= pop_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_stored_q <= '0;
      entry_valid_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      held_q <= '0;
    end else begin
      upd_stored_q <= stored | (merges & ~merged_leaving);
      entry_valid_q <= (entry_valid_q & ~leaving) | allocate;
      tail_q <= tail_q + index_t'(stored_count(stored));
      held_q <= held_q + HELD_W'(stored_count(stored)) - HELD_W'(pop_q);
      if (pop_q) begin
        head_q <= head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      upd_index_q[port] <= stored[port] ? slot_index[port] : target[port];
    end
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      if (allocate[entry]) begin
        entry_loc_q[entry]   <= allocate_loc[entry];
        entry_count_q[entry] <= '0;
        entry_time_q[entry]  <= timestamp;
      end else if (bump[entry]) begin
        entry_count_q[entry] <= saturating_add(entry_count_q[entry], COUNT_W'(1));
      end
    end
  end

  // counters
  always_comb begin
    uncorrectable_in = '0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (event_valid[port] && event_loc[port].uncorrectable) begin
        uncorrectable_in = uncorrectable_in + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_q <= '0;
      dropped_q <= '0;
      ecc_corrected_q <= '0;
      ecc_uncorrected_q <= '0;
      irq_q <= 1'b0;
    end else begin
      corrected_q <= 2'(corrected);
      dropped_q <= saturating_add(dropped_q, COUNT_W'(drop_total));
      ecc_corrected_q <= ecc_corrected_q + 32'(corrected_q[0]) + 32'(corrected_q[1]);
      ecc_uncorrected_q <= ecc_uncorrected_q + 32'(uncorrectable_in);
      irq_q <= (|stored) || (drop_total != '0);
    end
  end

  // register view
  always_comb begin
    status_o = '0;
    status_o.entries = held_q;
    status_o.dropped = dropped_q;
    if (entry_valid_q[head_q]) begin
      status_o.loc = entry_loc_q[head_q];
      status_o.count = entry_count_q[head_q];
      status_o.time_stamp = entry_time_q[head_q];
    end
    status_o.ecc_corrected = ecc_corrected_q;
    status_o.ecc_uncorrected = ecc_uncorrected_q;
    status_o.irq_event = irq_q;
  end

  function automatic logic [COUNT_W-1:0] saturating_add(logic [COUNT_W-1:0] count,
                                                        logic [COUNT_W-1:0] add);
    logic [COUNT_W:0] sum;
    sum = {1'b0, count} + {1'b0, add};
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  function automatic int unsigned stored_count(logic [PORTS-1:0] flags);
    int unsigned total;
    total = 0;
    for (int unsigned port = 0; port < PORTS; port++) total += 32'(flags[port]);
    return total;
  endfunction

`ifndef SYNTHESIS
  logic same_cycle_repeat;

  always_comb begin
    same_cycle_repeat = 1'b0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      for (int unsigned other = port + 1; other < PORTS; other++) begin
        if (in_valid_q[port] && in_valid_q[other] && in_loc_q[port] == in_loc_q[other]) begin
          same_cycle_repeat = 1'b1;
        end
      end
    end
  end

  sources_never_share_a_location :
  assert property (@(posedge clk) disable iff (!rst_n) !same_cycle_repeat);

  held_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n) held_q <= HELD_W'(DEPTH));

  pop_of_held_entry :
  assert property (@(posedge clk) disable iff (!rst_n) pop_q |-> held_q != '0);

  held_matches_valid :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(held_q) == $countones(entry_valid_q));

  allocate_into_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !(|(allocate & entry_valid_q)));

  merge_into_held_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(|(bump & ~entry_valid_q)) && !(|(bump & allocate)));

  one_entry_per_location :
  assert property (@(posedge clk) disable iff (!rst_n) !(|(allocate & bump)));

  for (genvar port = 0; port < PORTS; port++) begin : g_port_checks
    one_entry_per_event :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cmp_entry_match_q[port]));

    entry_and_pipe_agree :
    assert property (@(posedge clk) disable iff (!rst_n)
        cmp_valid_q[port] && entry_hit[port] && pipe_hit[port]
            |-> entry_target[port] == pipe_target[port]);
  end
`endif

endmodule
