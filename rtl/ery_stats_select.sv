module ery_stats_select #(
    parameter ery_pkg::ery_cfg_t CFG = ery_pkg::CFG_FULL,
    parameter type stats_op_t = ery_pkg::stats_op_t,
    parameter type sweep_req_t = ery_pkg::sweep_req_t,
    parameter type counter_read_t = ery_pkg::counter_read_t,
    parameter type rmw_op_t = logic
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      init_done,
    input  logic                                      arrival_bank,
    input  logic          [                     31:0] timestamp_i,
    input  stats_op_t                                 stats_op_i,
    input  logic                                      sweep_req_valid,
    output logic                                      sweep_req_ready,
    input  sweep_req_t                                sweep_req,
    output rmw_op_t                                   op_next,
    input  logic                                      carry_bank,
    input  logic          [     CFG.read_entries-1:0] carry_serve,
    input  logic          [     CFG.read_entries-1:0] carry_zero,
    input  logic          [ery_pkg::COUNTER_CW_W-1:0] read_codeword,
    output logic                                      flush_busy,
    output logic          [      ery_pkg::FLOW_W-1:0] flush_flow,
    output logic                                      flush_gap_req,
    output logic                                      flush_gap_bank,
    input  logic                                      flush_rsp_valid,
    output logic                                      counter_read_valid,
    output counter_read_t                             counter_read
);

  localparam int unsigned FLOW_W = ery_pkg::FLOW_W;
  localparam int unsigned COUNTER_CW_W = ery_pkg::COUNTER_CW_W;
  localparam int unsigned FLOWS = CFG.flows;
  localparam int unsigned BANKS = 2;
  localparam int unsigned CPL_TAG_W = ery_pkg::CPL_TAG_W;
  localparam int unsigned READS = CFG.read_entries;
  localparam int unsigned READ_INDEX_W = ery_pkg::clog2_min1(READS);

  typedef struct packed {
    logic                    valid;
    logic                    bank;
    logic [FLOW_W-1:0] flow;
  } flush_wait_t;

  flush_wait_t flush_wait_q;
  logic flush_busy_q;
  logic [FLOW_W-1:0] flush_flow_q;
  logic wait_here;
  logic flush_take;
  logic flush_second;
  logic sweep_take;
  logic hit_or_flush;
  rmw_op_t op_base;

  logic read_arrive;
  logic [READS-1:0] read_valid_q;
  logic [READS-1:0] read_wait_q;
  logic [READS-1:0] read_wait_bank_q;
  logic [READS-1:0] read_after_q;
  logic [READS-1:0][BANKS-1:0] read_got_q;
  logic [FLOW_W-1:0] read_flow_q[READS];
  logic [CPL_TAG_W-1:0] read_tag_q[READS];
  logic [BANKS-1:0][COUNTER_CW_W-1:0] read_word_q[READS];
  logic [READS-1:0] read_new;
  logic read_new_after;
  logic [READS-1:0] read_wait_match;
  logic read_wait_here;
  logic read_idle;
  logic [READ_INDEX_W-1:0] read_pick;
  logic [READ_INDEX_W-1:0] read_gap_pick;
  logic [READS-1:0] read_serve_wait;
  logic [READS-1:0] read_after_all;
  logic [READS-1:0] read_done;
  logic [READ_INDEX_W-1:0] read_out;
  logic counter_read_valid_q;
  counter_read_t counter_read_q;

  // operation select
  // a flush clears its own bank in its slot and the other bank in that bank's next read phase
  // without a hit or flush. a hit on the flushed flow in that bank takes the clear with it, so
  // that keys behind the flush count towards the next use of the index.
  assign wait_here = flush_wait_q.valid && (flush_wait_q.bank == arrival_bank);
  assign read_arrive = init_done && stats_op_i.valid && stats_op_i.read;
  assign hit_or_flush = init_done && stats_op_i.valid && !stats_op_i.read;
  assign flush_take = hit_or_flush && stats_op_i.flush;
  assign flush_second = init_done && wait_here
      && (!stats_op_i.valid || (!stats_op_i.flush && stats_op_i.flow == flush_wait_q.flow));
  assign sweep_take = init_done && !stats_op_i.valid && !wait_here && !read_wait_here
      && sweep_req_valid && (sweep_req.bank == arrival_bank);
  assign sweep_req_ready = sweep_take;

  // counter reads
  // a read takes its own bank in its slot and waits for the other bank like a flush's second
  // clear. any later operation on its flow in that bank, or an idle read phase, serves it, and a
  // hit or clear that serves it returns the row from before its own change. a read behind a
  // pending second clear of its flow must see the cleared row, so it is marked and gets zero.
  always_comb begin
    read_new = '0;
    for (int e = READS - 1; e >= 0; e--) begin
      if (!read_valid_q[e]) begin
        read_new = READS'(1) << e;
      end
    end
  end

  assign read_new_after = flush_wait_q.valid && (flush_wait_q.flow == stats_op_i.flow);

  for (genvar e = 0; e < READS; e++) begin : g_read_match
    assign read_wait_match[e] = read_wait_q[e] && (read_wait_bank_q[e] == arrival_bank);
    assign read_serve_wait[e] = read_wait_match[e] && op_base.valid
        && (read_flow_q[e] == op_base.flow);
  end

  assign read_wait_here = |read_wait_match;
  assign read_idle = init_done && !stats_op_i.valid && !flush_second && read_wait_here;
  assign read_after_all = read_after_q | (read_arrive && read_new_after ? read_new : '0);

  always_comb begin
    read_pick = '0;
    read_gap_pick = '0;
    for (int e = READS - 1; e >= 0; e--) begin
      if (read_wait_match[e]) begin
        read_pick = READ_INDEX_W'(e);
      end
      if (read_wait_q[e]) begin
        read_gap_pick = READ_INDEX_W'(e);
      end
    end
  end

  always_comb begin
    op_base = '0;
    op_base.bank = arrival_bank;
    op_base.length = stats_op_i.length;
    op_base.time_stamp = timestamp_i;
    if (hit_or_flush) begin
      op_base.valid = 1'b1;
      op_base.flow  = stats_op_i.flow;
      op_base.add   = !stats_op_i.flush;
      op_base.clear = stats_op_i.flush || flush_second;
      op_base.flush = stats_op_i.flush || flush_second;
    end else if (read_arrive) begin
      op_base.valid = 1'b1;
      op_base.flow  = stats_op_i.flow;
      op_base.clear = flush_second;
      op_base.flush = flush_second;
    end else if (flush_second) begin
      op_base.valid = 1'b1;
      op_base.flow  = flush_wait_q.flow;
      op_base.clear = 1'b1;
      op_base.flush = 1'b1;
    end else if (read_idle) begin
      op_base.valid = 1'b1;
      op_base.flow  = read_flow_q[read_pick];
    end else if (sweep_take) begin
      op_base.valid = 1'b1;
      op_base.flow  = sweep_req.flow;
      op_base.clear = 1'b1;
      op_base.sweep = 1'b1;
    end
  end

  always_comb begin
    op_next = op_base;
    op_next.serve = read_serve_wait | (read_arrive ? read_new : '0);
    op_next.zero = op_next.serve & read_after_all & {READS{op_base.flush}};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= '0;
      read_wait_q  <= '0;
      read_after_q <= '0;
      read_got_q   <= '0;
    end else begin
      read_wait_q <= read_wait_q & ~read_serve_wait;
      if (flush_second) begin
        read_after_q <= '0;
      end
      if (read_arrive) begin
        read_valid_q <= read_valid_q | read_new;
        read_wait_q  <= (read_wait_q & ~read_serve_wait) | read_new;
        if (read_new_after && !flush_second) begin
          read_after_q <= read_after_q | read_new;
        end
      end
      for (int e = 0; e < READS; e++) begin
        if (read_arrive && read_new[e]) begin
          read_got_q[e] <= '0;
        end else if (carry_serve[e]) begin
          read_got_q[e][carry_bank] <= 1'b1;
        end
      end
      if (|read_done) begin
        read_valid_q[read_out] <= 1'b0;
        read_after_q[read_out] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < READS; e++) begin
      if (read_arrive && read_new[e]) begin
        read_wait_bank_q[e] <= !arrival_bank;
        read_flow_q[e] <= stats_op_i.flow;
        read_tag_q[e] <= stats_op_i.cpl_tag;
      end
      if (carry_serve[e]) begin
        read_word_q[e][carry_bank] <= carry_zero[e] ? '0 : read_codeword;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_wait_q <= '0;
      flush_busy_q <= 1'b0;
    end else begin
      if (flush_take) begin
        flush_wait_q.valid <= 1'b1;
        flush_wait_q.bank  <= !arrival_bank;
        flush_wait_q.flow  <= stats_op_i.flow;
        flush_busy_q       <= 1'b1;
      end else if (flush_second) begin
        flush_wait_q.valid <= 1'b0;
      end
      if (flush_rsp_valid) begin
        flush_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (flush_take) begin
      flush_flow_q <= stats_op_i.flow;
    end
  end

  assign flush_busy = flush_take || flush_busy_q || flush_rsp_valid;
  assign flush_flow = flush_take ? stats_op_i.flow : flush_flow_q;
  // a waiting counter read asks for a gap as a waiting second clear does
  assign flush_gap_req = flush_wait_q.valid || (|read_wait_q);
  assign flush_gap_bank = flush_wait_q.valid ? flush_wait_q.bank : read_wait_bank_q[read_gap_pick];

  for (genvar e = 0; e < READS; e++) begin : g_read_done
    assign read_done[e] = read_valid_q[e] && (&read_got_q[e]);
  end

  always_comb begin
    read_out = '0;
    for (int e = READS - 1; e >= 0; e--) begin
      if (read_done[e]) begin
        read_out = READ_INDEX_W'(e);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_read_valid_q <= 1'b0;
    end else begin
      counter_read_valid_q <= |read_done;
    end
  end

  always_ff @(posedge clk) begin
    if (|read_done) begin
      counter_read_q.cpl_tag  <= read_tag_q[read_out];
      counter_read_q.codeword <= read_word_q[read_out];
    end
  end

  assign counter_read_valid = counter_read_valid_q;
  assign counter_read = counter_read_q;

`ifndef SYNTHESIS
  no_operation_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !stats_op_i.valid);

  flow_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      stats_op_i.valid |-> {1'b0, stats_op_i.flow} < (FLOW_W + 1)'(FLOWS));

  // the export unit may withdraw a request when a flush of its flow opens
  sweep_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sweep_req_valid && !sweep_req_ready) |=> !sweep_req_valid || $stable(
      sweep_req
  ));

  read_finds_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) read_arrive |-> !(&read_valid_q));

  read_is_no_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      stats_op_i.valid && stats_op_i.read |-> !stats_op_i.flush);

  for (genvar e = 0; e < READS; e++) begin : g_read_checks
    read_bank_served_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        carry_serve[e] |-> read_valid_q[e] && !read_got_q[e][carry_bank]);
  end

  read_waits_only_while_open :
  assert property (@(posedge clk) disable iff (!rst_n) (read_wait_q & ~read_valid_q) == '0);

  one_flush_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_take |-> !flush_busy_q && !flush_rsp_valid);

  flush_wait_within_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush_wait_q.valid |-> flush_busy_q);

  flush_response_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush_rsp_valid |-> flush_busy_q);
`endif

endmodule
