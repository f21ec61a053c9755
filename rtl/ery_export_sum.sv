module ery_export_sum #(
    parameter int unsigned TERMS = 8,
    parameter type term_t = ery_pkg::export_term_t,
    parameter type side_t = logic,
    localparam int unsigned LEVELS = $clog2(TERMS),
    localparam int unsigned LATENCY = 2 * LEVELS + 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              valid_i,
    input  side_t             side_i,
    input  term_t [TERMS-1:0] terms_i,
    output logic              valid_o,
    output side_t             side_o,
    output term_t             total_o
);

  localparam int unsigned NODES = 2 * TERMS - 1;
  localparam int unsigned PACKETS_W = ery_pkg::EXPORT_PACKETS_W;
  localparam int unsigned BYTES_W = ery_pkg::EXPORT_BYTES_W;
  localparam int unsigned HIGH_W = BYTES_W - 32;

  if (TERMS < 2 || (TERMS & (TERMS - 1)) != 0) begin : g_bad_config
    $error("ery_export_sum: %0d terms, a power of two of at least 2 is needed", TERMS);
  end

  typedef struct packed {
    logic                   has;
    logic [31:0]            stamp;
    logic                   error;
    logic [PACKETS_W-1:0]   packets;
    logic [32:0]            low;
    logic [1:0][HIGH_W-1:0] high;
  } half_t;

  // the later of two last-hit times is taken on their difference, so that a wrapped timestamp
  // still orders correctly within half its range
  function automatic half_t sum_low(term_t first, term_t second);
    half_t half;
    logic [31:0] difference;
    difference = second.stamp - first.stamp;
    half.has   = first.has || second.has;
    if (!second.has || (first.has && $signed(difference) <= 0)) begin
      half.stamp = first.stamp;
    end else begin
      half.stamp = second.stamp;
    end
    half.error = first.error || second.error;
    half.packets = first.packets + second.packets;
    half.low = {1'b0, first.bytes[31:0]} + {1'b0, second.bytes[31:0]};
    half.high = {first.bytes[BYTES_W-1:32], second.bytes[BYTES_W-1:32]};
    return half;
  endfunction

  function automatic term_t sum_high(half_t half);
    term_t term;
    term.has = half.has;
    term.stamp = half.stamp;
    term.error = half.error;
    term.packets = half.packets;
    term.bytes = {half.high[0] + half.high[1] + HIGH_W'(half.low[32]), half.low[31:0]};
    return term;
  endfunction

  term_t [NODES-1:0] node_q;
  half_t [TERMS-2:0] half_q;
  logic [LATENCY-1:0] valid_q;
  side_t side_q[LATENCY];

  // tree
  // node n above the terms adds nodes 2(n - TERMS) and 2(n - TERMS) + 1. each level adds the low
  // byte halves and the packets in one cycle and the high byte halves with the carry in the next,
  // so no adder is wider than 35 bits.
  always_ff @(posedge clk) begin
    for (int unsigned term = 0; term < TERMS; term++) begin
      node_q[term] <= terms_i[term];
    end
    for (int unsigned node = TERMS; node < NODES; node++) begin
      half_q[node-TERMS] <= sum_low(node_q[2*(node-TERMS)], node_q[2*(node-TERMS)+1]);
      node_q[node] <= sum_high(half_q[node-TERMS]);
    end
  end

  // sideband
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], valid_i};
    end
  end

  always_ff @(posedge clk) begin
    side_q[0] <= side_i;
    for (int unsigned stage = 1; stage < LATENCY; stage++) begin
      side_q[stage] <= side_q[stage-1];
    end
  end

  assign valid_o = valid_q[LATENCY-1];
  assign side_o  = side_q[LATENCY-1];
  assign total_o = node_q[NODES-1];

`ifndef SYNTHESIS
  // the widths cover the sum only when every term is a 32-bit packet and a 64-bit byte count
  for (genvar term = 0; term < TERMS; term++) begin : g_term_checks
    term_within_counter_widths :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid_i |-> terms_i[term].packets[PACKETS_W-1:32] == '0
            && terms_i[term].bytes[BYTES_W-1:64] == '0);
  end
`endif

endmodule
