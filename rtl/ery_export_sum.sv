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
  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned PACKET_CHUNKS = (PACKETS_W + CHUNK_W - 1) / CHUNK_W;
  localparam int unsigned BYTE_CHUNKS = (BYTES_W + CHUNK_W - 1) / CHUNK_W;

  if (TERMS < 2 || (TERMS & (TERMS - 1)) != 0) begin : g_bad_config
    $error("ery_export_sum: %0d terms, a power of two of at least 2 is needed", TERMS);
  end

  typedef logic [PACKET_CHUNKS-1:0][CHUNK_W:0] packet_chunks_t;
  typedef logic [BYTE_CHUNKS-1:0][CHUNK_W:0] byte_chunks_t;

  typedef struct packed {
    logic           has;
    logic [31:0]    stamp;
    logic           error;
    packet_chunks_t packets;
    packet_chunks_t packets_inc;
    byte_chunks_t   bytes;
    byte_chunks_t   bytes_inc;
  } half_t;

  // the later of two last-hit times is taken on their difference, so that a wrapped timestamp
  // still orders correctly within half its range
  function automatic half_t sum_low(term_t first, term_t second);
    half_t half;
    logic [31:0] difference;
    logic [PACKET_CHUNKS*CHUNK_W-1:0] packets_a;
    logic [PACKET_CHUNKS*CHUNK_W-1:0] packets_b;
    logic [BYTE_CHUNKS*CHUNK_W-1:0] bytes_a;
    logic [BYTE_CHUNKS*CHUNK_W-1:0] bytes_b;
    difference = second.stamp - first.stamp;
    half.has   = first.has || second.has;
    if (!second.has || (first.has && $signed(difference) <= 0)) begin
      half.stamp = first.stamp;
    end else begin
      half.stamp = second.stamp;
    end
    half.error = first.error || second.error;
    packets_a = (PACKET_CHUNKS * CHUNK_W)'(first.packets);
    packets_b = (PACKET_CHUNKS * CHUNK_W)'(second.packets);
    bytes_a = (BYTE_CHUNKS * CHUNK_W)'(first.bytes);
    bytes_b = (BYTE_CHUNKS * CHUNK_W)'(second.bytes);
    for (int c = 0; c < PACKET_CHUNKS; c++) begin
      half.packets[c] = {1'b0, packets_a[c*CHUNK_W+:CHUNK_W]} + {1'b0, packets_b[c*CHUNK_W+:CHUNK_W]};
      half.packets_inc[c] = {1'b0, packets_a[c*CHUNK_W+:CHUNK_W]}
          + {1'b0, packets_b[c*CHUNK_W+:CHUNK_W]} + 1'b1;
    end
    for (int c = 0; c < BYTE_CHUNKS; c++) begin
      half.bytes[c] = {1'b0, bytes_a[c*CHUNK_W+:CHUNK_W]} + {1'b0, bytes_b[c*CHUNK_W+:CHUNK_W]};
      half.bytes_inc[c] = {1'b0, bytes_a[c*CHUNK_W+:CHUNK_W]}
          + {1'b0, bytes_b[c*CHUNK_W+:CHUNK_W]} + 1'b1;
    end
    return half;
  endfunction

  // the carries pick each chunk's sum with or without a carry in, a chain of multiplexers
  function automatic term_t sum_high(half_t half);
    term_t term;
    logic [CHUNK_W:0] chunk;
    logic carry;
    term.has = half.has;
    term.stamp = half.stamp;
    term.error = half.error;
    term.packets = '0;
    term.bytes = '0;
    carry = 1'b0;
    for (int c = 0; c < PACKET_CHUNKS; c++) begin
      chunk = carry ? half.packets_inc[c] : half.packets[c];
      for (int b = 0; b < CHUNK_W; b++) begin
        if (c * CHUNK_W + b < PACKETS_W) term.packets[c*CHUNK_W+b] = chunk[b];
      end
      carry = chunk[CHUNK_W];
    end
    carry = 1'b0;
    for (int c = 0; c < BYTE_CHUNKS; c++) begin
      chunk = carry ? half.bytes_inc[c] : half.bytes[c];
      for (int b = 0; b < CHUNK_W; b++) begin
        if (c * CHUNK_W + b < BYTES_W) term.bytes[c*CHUNK_W+b] = chunk[b];
      end
      carry = chunk[CHUNK_W];
    end
    return term;
  endfunction

  term_t [NODES-1:0] node_q;
  half_t [TERMS-2:0] half_q;
  logic [LATENCY-1:0] valid_q;
  side_t side_q[LATENCY];

  // tree
  // node n above the terms adds nodes 2(n - TERMS) and 2(n - TERMS) + 1. each level adds 16-bit
  // chunks with and without a carry in during one cycle and resolves the carries in the next, so no
  // adder is wider than 17 bits.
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
