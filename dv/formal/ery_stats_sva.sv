module ery_stats_sva #(
    parameter ery_pkg::ery_cfg_t CFG = ery_pkg::CFG_FULL,
    parameter type stats_op_t = ery_pkg::stats_op_t,
    parameter type sweep_rsp_t = ery_pkg::sweep_rsp_t,
    localparam int unsigned FLOW_W = ery_pkg::FLOW_W
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                check_en,
    input logic                                init_done,
    input stats_op_t                           stats_op_i,
    input logic                                op_valid,
    input logic                                op_bank,
    input logic                   [FLOW_W-1:0] op_flow,
    input logic                                op_add,
    input logic                                op_clear,
    input logic                                carry_valid,
    input logic                                carry_sweep,
    input logic                                carry_flush,
    input logic                                sweep_rsp_valid,
    input sweep_rsp_t                          sweep_rsp,
    input logic                                flush_rsp_valid,
    input ery_pkg::flush_counts_t              flush_rsp
);

  localparam int unsigned FLOWS = CFG.flows;
  localparam int unsigned ADDR_W = ery_pkg::clog2_min1(FLOWS);
  localparam int unsigned STAGES = 5;

  // packet counts of every flow in the unit's own order of operations, the hits of every flow,
  // and every count that a clear has returned
  logic [      31:0] count                [     2] [FLOWS];
  logic [      35:0] hits                 [ FLOWS];
  logic [      35:0] returned             [ FLOWS];
  logic [      31:0] return_q             [STAGES];
  logic              sweep_expect_valid_q;
  logic [      31:0] sweep_expect_q;
  logic              flush_half_q;
  logic [      32:0] flush_sum_q;
  logic [      32:0] flush_expect_q;
  logic [ADDR_W-1:0] op_row;
  logic [ADDR_W-1:0] last_row_q;
  logic              last_valid_q;
  logic              conserved;

  assign op_row = op_flow[ADDR_W-1:0];
  always @(posedge clk) begin
    logic [31:0] count_prior;
    count_prior = count[op_bank][op_row];
    if (!rst_n) begin
      for (int unsigned f = 0; f < FLOWS; f++) begin
        count[0][f] = '0;
        count[1][f] = '0;
        hits[f] = '0;
        returned[f] = '0;
      end
      sweep_expect_valid_q <= 1'b0;
      flush_half_q <= 1'b0;
      last_valid_q <= 1'b0;
    end else begin
      if (stats_op_i.valid && !stats_op_i.read && !stats_op_i.flush && init_done) begin
        hits[stats_op_i.flow[ADDR_W-1:0]] = hits[stats_op_i.flow[ADDR_W-1:0]] + 1'b1;
      end
      if (op_valid && (op_add || op_clear)) begin
        if (op_clear) begin
          returned[op_row] = returned[op_row] + 36'(count_prior);
        end
        count[op_bank][op_row] = op_add ? (op_clear ? 32'd1 : count_prior + 1'b1) : '0;
      end
      last_valid_q <= op_valid;
      last_row_q <= op_row;
      sweep_expect_valid_q <= carry_valid && carry_sweep;
      if (carry_valid && carry_flush) begin
        flush_half_q <= !flush_half_q;
        flush_sum_q <= flush_half_q ? flush_sum_q + 33'(return_q[STAGES-1])
            : 33'(return_q[STAGES-1]);
      end
      if (carry_valid && carry_flush && flush_half_q) begin
        flush_expect_q <= flush_sum_q + 33'(return_q[STAGES-1]);
      end
    end
    return_q[0] <= count_prior;
    for (int s = 1; s < STAGES; s++) begin
      return_q[s] <= return_q[s-1];
    end
    sweep_expect_q <= return_q[STAGES-1];
  end

  assign conserved = hits[last_row_q]
      == 36'(count[0][last_row_q]) + 36'(count[1][last_row_q]) + returned[last_row_q];

  // every hit of a flow is in its banks or in a count that a clear returned
  hits_conserved :
  assert property (@(posedge clk) disable iff (!rst_n || !check_en) last_valid_q |-> conserved);

  // the sweep and the flush return exactly the counts that their clears took
  sweep_returns_count :
  assert property (@(posedge clk) disable iff (!rst_n || !check_en)
      sweep_rsp_valid && !sweep_rsp.counts.error
      |-> sweep_expect_valid_q && sweep_rsp.counts.packets == sweep_expect_q);

  flush_returns_count :
  assert property (@(posedge clk) disable iff (!rst_n || !check_en)
      flush_rsp_valid && !flush_rsp.error |-> flush_rsp.packets == flush_expect_q[31:0]);

endmodule

bind ery_stats ery_stats_sva #(
    .CFG        (CFG),
    .stats_op_t (stats_op_t),
    .sweep_rsp_t(sweep_rsp_t)
) u_stats_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .check_en       (model_check_en),
    .init_done      (init_done_q),
    .stats_op_i     (stats_op_i),
    .op_valid       (op_next.valid),
    .op_bank        (op_next.bank),
    .op_flow        (op_next.flow),
    .op_add         (op_next.add),
    .op_clear       (op_next.clear),
    .carry_valid    (op_carry.valid),
    .carry_sweep    (op_carry.sweep),
    .carry_flush    (op_carry.flush),
    .sweep_rsp_valid(sweep_rsp_valid),
    .sweep_rsp      (sweep_rsp),
    .flush_rsp_valid(flush_rsp_valid),
    .flush_rsp      (flush_rsp)
);
