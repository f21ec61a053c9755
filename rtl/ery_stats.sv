module ery_stats #(
    parameter ery_pkg::ery_cfg_t CFG = ery_pkg::CFG_FULL,
    parameter int unsigned LANE = 0,
    parameter type stats_op_t = ery_pkg::stats_op_t,
    parameter type sweep_req_t = ery_pkg::sweep_req_t,
    parameter type sweep_rsp_t = ery_pkg::sweep_rsp_t,
    parameter type counter_read_t = ery_pkg::counter_read_t
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         phase_i,
    input  logic                   [               31:0] timestamp_i,
    input  stats_op_t                                    stats_op_i,
    output logic                                         init_done,
    input  logic                                         sweep_req_valid,
    output logic                                         sweep_req_ready,
    input  sweep_req_t                                   sweep_req,
    output logic                                         sweep_rsp_valid,
    output sweep_rsp_t                                   sweep_rsp,
    output logic                                         flush_busy,
    output logic                   [ery_pkg::FLOW_W-1:0] flush_flow,
    output logic                                         flush_gap_req,
    output logic                                         flush_gap_bank,
    output logic                                         flush_rsp_valid,
    output ery_pkg::flush_counts_t                       flush_rsp,
    output logic                                         err_valid,
    output ery_pkg::elog_loc_t                           err_loc,
    output logic                                         counter_read_valid,
    output counter_read_t                                counter_read
);

  localparam int unsigned FLOW_W = ery_pkg::FLOW_W;
  localparam int unsigned LEN_W = ery_pkg::LEN_W;
  localparam int unsigned COUNTER_CW_W = ery_pkg::COUNTER_CW_W;
  localparam int unsigned FLOWS = CFG.flows;
  localparam int unsigned ADDR_W = ery_pkg::clog2_min1(FLOWS);
  localparam int unsigned BANKS = 2;
  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned PACKET_CHUNKS = 32 / CHUNK_W;
  localparam int unsigned BYTE_CHUNKS = 64 / CHUNK_W;
  localparam int unsigned READS = CFG.read_entries;

  // each bank is split into parts of at most 2,048 rows, which the initialization walk writes in
  // parallel to keep it short
  localparam int unsigned PART_ROWS_MAX = 2048;
  localparam int unsigned PART_ROWS = (FLOWS < PART_ROWS_MAX) ? FLOWS : PART_ROWS_MAX;
  localparam int unsigned PART_ADDR_W = ery_pkg::clog2_min1(PART_ROWS);
  localparam int unsigned PARTS = (FLOWS + PART_ROWS - 1) / PART_ROWS;

  // an operation on stats_op_i belongs to the bank of the slot's phase at admission
  localparam logic ARRIVAL_FLIP = 1'(ery_pkg::stats_delay(CFG));

  if (FLOWS < 2 || FLOWS > (1 << FLOW_W)) begin : g_bad_config
    $error("ery_stats: %0d flows outside the flow index format", FLOWS);
  end

  typedef ery_pkg::stats_counts_t counts_t;

  typedef struct packed {
    logic                    valid;
    logic                    bank;
    logic [FLOW_W-1:0] flow;
    logic                    add;
    logic                    clear;
    logic                    sweep;
    logic                    flush;
    logic [READS-1:0]        serve;
    logic [READS-1:0]        zero;
    logic [LEN_W-1:0]        length;
    logic [31:0]             time_stamp;
  } rmw_op_t;

  function automatic logic op_writes(logic valid, logic add, logic clear);
    return valid && (add || clear);
  endfunction

  logic arrival_bank;
  logic init_done_q;
  logic [PART_ADDR_W-1:0] init_row_q;

  rmw_op_t op_next;
  rmw_op_t op_read_q;
  rmw_op_t op_capture_q;
  rmw_op_t op_carry;

  logic [BANKS-1:0] read_req;
  logic [BANKS-1:0] write_req;
  logic [PARTS-1:0] read_part;
  logic [PARTS-1:0] write_part;
  logic [PARTS-1:0] capture_part;
  logic [BANKS-1:0][PARTS-1:0] ram_en;
  logic [BANKS-1:0][PARTS-1:0] ram_we;
  logic [PART_ADDR_W-1:0] ram_addr[BANKS][PARTS];
  logic [COUNTER_CW_W-1:0] ram_wdata;
  logic [COUNTER_CW_W-1:0] ram_rdata[BANKS][PARTS];
  logic [COUNTER_CW_W-1:0] capture_word;

  counts_t new_counts;
  counts_t returned;
  logic [COUNTER_CW_W-1:0] read_codeword;
  logic write_valid;
  logic write_bank;
  logic [FLOW_W-1:0] write_flow;
  logic [COUNTER_CW_W-1:0] write_word;

  logic sweep_rsp_valid_q;
  sweep_rsp_t sweep_rsp_q;

  logic flush_in_valid_q;
  counts_t flush_in_q;
  logic part_valid_q;
  counts_t part_q;
  logic sum_valid_q;
  logic [PACKET_CHUNKS-1:0][CHUNK_W:0] sum_packets_q;
  logic [PACKET_CHUNKS-1:0][CHUNK_W:0] sum_packets_inc_q;
  logic [BYTE_CHUNKS-1:0][CHUNK_W:0] sum_bytes_q;
  logic [BYTE_CHUNKS-1:0][CHUNK_W:0] sum_bytes_inc_q;
  logic sum_error_q;
  logic [31:0] sum_packets;
  logic sum_packets_carry;
  logic [63:0] sum_bytes;
  logic sum_bytes_carry;
  logic flush_rsp_valid_q;
  ery_pkg::flush_counts_t flush_rsp_q;

  // initialization walk, both banks at once
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_row_q  <= '0;
      init_done_q <= 1'b0;
    end else if (!init_done_q) begin
      init_row_q  <= init_row_q + 1'b1;
      init_done_q <= (init_row_q == PART_ADDR_W'(PART_ROWS - 1));
    end
  end

  assign init_done = init_done_q;

  // operation select
  assign arrival_bank = phase_i ^ ARRIVAL_FLIP;

  ery_stats_select #(
      .CFG           (CFG),
      .stats_op_t    (stats_op_t),
      .sweep_req_t   (sweep_req_t),
      .counter_read_t(counter_read_t),
      .rmw_op_t      (rmw_op_t)
  ) u_select (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_done         (init_done_q),
      .arrival_bank      (arrival_bank),
      .timestamp_i       (timestamp_i),
      .stats_op_i        (stats_op_i),
      .sweep_req_valid   (sweep_req_valid),
      .sweep_req_ready   (sweep_req_ready),
      .sweep_req         (sweep_req),
      .op_next           (op_next),
      .carry_bank        (op_carry.bank),
      .carry_serve       (op_carry.serve),
      .carry_zero        (op_carry.zero),
      .read_codeword     (read_codeword),
      .flush_busy        (flush_busy),
      .flush_flow        (flush_flow),
      .flush_gap_req     (flush_gap_req),
      .flush_gap_bank    (flush_gap_bank),
      .flush_rsp_valid   (flush_rsp_valid_q),
      .counter_read_valid(counter_read_valid),
      .counter_read      (counter_read)
  );

  // operation pipeline up to the capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_read_q    <= '0;
      op_capture_q <= '0;
    end else begin
      op_read_q    <= op_next;
      op_capture_q <= op_read_q;
    end
  end

  // counter banks
  // a bank reads only in the cycles of its own phase and writes five cycles after a read, which is
  // always in the other bank's phase, so the single port never sees a read and a write together
  assign ram_wdata = init_done_q ? write_word : '0;

  for (genvar part = 0; part < PARTS; part++) begin : g_part_select
    assign read_part[part] = (op_read_q.flow >> PART_ADDR_W) == FLOW_W'(part);
    assign write_part[part] = (write_flow >> PART_ADDR_W) == FLOW_W'(part);
    assign capture_part[part] = (op_capture_q.flow >> PART_ADDR_W) == FLOW_W'(part);
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign read_req[b]  = op_read_q.valid && (op_read_q.bank == 1'(b));
    assign write_req[b] = !init_done_q || (write_valid && (write_bank == 1'(b)));

    for (genvar part = 0; part < PARTS; part++) begin : g_part
      localparam int unsigned ROWS = (part + 1 < PARTS) ? PART_ROWS : FLOWS - part * PART_ROWS;

      logic init_write;
      logic part_read;
      logic part_write;

      assign init_write = !init_done_q && ({1'b0, init_row_q} < (PART_ADDR_W + 1)'(ROWS));
      assign part_read = read_req[b] && read_part[part];
      assign part_write = init_write || (init_done_q && write_req[b] && write_part[part]);

      // the ports are held idle during reset, so that no macro is enabled from the power-up state
      assign ram_en[b][part] = rst_n && (part_read || part_write);
      assign ram_we[b][part] = rst_n && part_write;

      always_comb begin
        if (!init_done_q) begin
          ram_addr[b][part] = init_row_q;
        end else if (write_req[b]) begin
          ram_addr[b][part] = write_flow[PART_ADDR_W-1:0];
        end else begin
          ram_addr[b][part] = op_read_q.flow[PART_ADDR_W-1:0];
        end
      end

      ery_ram_sp #(
          .WIDTH(COUNTER_CW_W),
          .DEPTH(ROWS),
          .FLOP_MAX_BITS(CFG.flop_ram_max_bits)
      ) u_counters (
          .clk  (clk),
          .en   (ram_en[b][part]),
          .we   (ram_we[b][part]),
          .addr (ram_addr[b][part]),
          .wdata(ram_wdata),
          .rdata(ram_rdata[b][part])
      );
    end
  end

  // capture
  always_comb begin
    capture_word = '0;
    for (int unsigned part = 0; part < PARTS; part++) begin
      if (capture_part[part]) begin
        capture_word |= op_capture_q.bank ? ram_rdata[1][part] : ram_rdata[0][part];
      end
    end
  end

  // check, forwarding, add and write
  ery_stats_rmw #(
      .LANE    (LANE),
      .counts_t(counts_t),
      .rmw_op_t(rmw_op_t)
  ) u_rmw (
      .clk          (clk),
      .rst_n        (rst_n),
      .capture_op   (op_capture_q),
      .capture_word (capture_word),
      .carry_op     (op_carry),
      .new_counts   (new_counts),
      .returned     (returned),
      .read_codeword(read_codeword),
      .write_valid  (write_valid),
      .write_bank   (write_bank),
      .write_flow   (write_flow),
      .write_word   (write_word),
      .err_valid    (err_valid),
      .err_loc      (err_loc)
  );

  // sweep response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_rsp_valid_q <= 1'b0;
    end else begin
      sweep_rsp_valid_q <= op_carry.valid && op_carry.sweep;
    end
  end

  always_ff @(posedge clk) begin
    if (op_carry.valid && op_carry.sweep) begin
      sweep_rsp_q.bank   <= op_carry.bank;
      sweep_rsp_q.flow   <= op_carry.flow;
      sweep_rsp_q.counts <= returned;
    end
  end

  assign sweep_rsp_valid = sweep_rsp_valid_q;
  assign sweep_rsp = sweep_rsp_q;

  // flush sum of both banks, split like the counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_in_valid_q <= 1'b0;
      part_valid_q <= 1'b0;
      sum_valid_q <= 1'b0;
      flush_rsp_valid_q <= 1'b0;
    end else begin
      flush_in_valid_q <= op_carry.valid && op_carry.flush;
      if (flush_in_valid_q) begin
        part_valid_q <= !part_valid_q;
      end
      sum_valid_q <= flush_in_valid_q && part_valid_q;
      flush_rsp_valid_q <= sum_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (op_carry.valid && op_carry.flush) begin
      flush_in_q <= returned;
    end
  end

  // the sums are formed in 16-bit chunks with and without a carry in, and the carries pick the
  // chunks in the next cycle, because a 33-bit ripple add does not fit the cycle here
  always_ff @(posedge clk) begin
    if (flush_in_valid_q) begin
      part_q <= flush_in_q;
      for (int c = 0; c < PACKET_CHUNKS; c++) begin
        sum_packets_q[c] <= {1'b0, part_q.packets[c*CHUNK_W+:CHUNK_W]}
            + {1'b0, flush_in_q.packets[c*CHUNK_W+:CHUNK_W]};
        sum_packets_inc_q[c] <= {1'b0, part_q.packets[c*CHUNK_W+:CHUNK_W]}
            + {1'b0, flush_in_q.packets[c*CHUNK_W+:CHUNK_W]} + 1'b1;
      end
      for (int c = 0; c < BYTE_CHUNKS; c++) begin
        sum_bytes_q[c] <= {1'b0, part_q.bytes[c*CHUNK_W+:CHUNK_W]}
            + {1'b0, flush_in_q.bytes[c*CHUNK_W+:CHUNK_W]};
        sum_bytes_inc_q[c] <= {1'b0, part_q.bytes[c*CHUNK_W+:CHUNK_W]}
            + {1'b0, flush_in_q.bytes[c*CHUNK_W+:CHUNK_W]} + 1'b1;
      end
      sum_error_q <= part_q.error || flush_in_q.error;
    end
  end

  always_comb begin
    logic [CHUNK_W:0] chunk;
    logic carry_in;
    carry_in = 1'b0;
    for (int c = 0; c < PACKET_CHUNKS; c++) begin
      chunk = carry_in ? sum_packets_inc_q[c] : sum_packets_q[c];
      sum_packets[c*CHUNK_W+:CHUNK_W] = chunk[CHUNK_W-1:0];
      carry_in = chunk[CHUNK_W];
    end
    sum_packets_carry = carry_in;
    carry_in = 1'b0;
    for (int c = 0; c < BYTE_CHUNKS; c++) begin
      chunk = carry_in ? sum_bytes_inc_q[c] : sum_bytes_q[c];
      sum_bytes[c*CHUNK_W+:CHUNK_W] = chunk[CHUNK_W-1:0];
      carry_in = chunk[CHUNK_W];
    end
    sum_bytes_carry = carry_in;
  end

  always_ff @(posedge clk) begin
    if (sum_valid_q) begin
      flush_rsp_q.packets <= sum_packets_carry ? '1 : sum_packets;
      flush_rsp_q.bytes   <= sum_bytes_carry ? '1 : sum_bytes;
      flush_rsp_q.error   <= sum_error_q || sum_packets_carry || sum_bytes_carry;
    end
  end

  assign flush_rsp_valid = flush_rsp_valid_q;
  assign flush_rsp = flush_rsp_q;

  logic unused_stats;
  assign unused_stats = ^{
    op_carry.length, op_carry.time_stamp, part_q.last_hit, new_counts.bytes, new_counts.last_hit
  };

`ifndef SYNTHESIS
  logic read_phase_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_phase_bank_q <= ARRIVAL_FLIP;
    end else begin
      read_phase_bank_q <= arrival_bank;
    end
  end

  phase_toggles :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> phase_i != $past(phase_i));

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_checks
    bank_read_in_read_phase :
    assert property (@(posedge clk) disable iff (!rst_n)
        |(ram_en[b] & ~ram_we[b]) |-> read_phase_bank_q == 1'(b));

    bank_write_in_write_phase :
    assert property (@(posedge clk) disable iff (!rst_n)
        (|ram_we[b] && init_done_q) |-> read_phase_bank_q != 1'(b));

    bank_not_read_and_written :
    assert property (@(posedge clk) disable iff (!rst_n) !(read_req[b] && write_req[b]));
  end

  sweep_flow_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_req_valid |-> {1'b0, sweep_req.flow} < (FLOW_W + 1)'(FLOWS));

  // packet count of every row in slot order, the statistics model's view of the bank. a hit
  // must see the count plus one and a clear must return the count, unless the row carries an
  // error, which is set whenever its count is no longer exact
  logic [31:0] model_packets[BANKS][FLOWS];
  logic [31:0] model_return[5];
  logic [31:0] model_new[5];
  logic [31:0] model_count;
  logic model_check_en;

  assign model_count = model_packets[op_next.bank][op_next.flow[ADDR_W-1:0]];

  // a testbench that writes rows through a backdoor turns the check off until the next reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_check_en <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        for (int unsigned f = 0; f < FLOWS; f++) begin
          model_packets[b][f] <= '0;
        end
      end
    end else if (op_writes(op_next.valid, op_next.add, op_next.clear)) begin
      model_packets[op_next.bank][op_next.flow[ADDR_W-1:0]] <=
          op_next.add ? (op_next.clear ? 32'd1 : model_count + 1'b1) : '0;
    end
  end

  always_ff @(posedge clk) begin
    model_return[0] <= model_count;
    model_new[0] <= op_next.clear ? 32'd1 : model_count + 1'b1;
    for (int unsigned s = 1; s < 5; s++) begin
      model_return[s] <= model_return[s-1];
      model_new[s] <= model_new[s-1];
    end
  end

  hit_sees_its_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (model_check_en && op_carry.valid && op_carry.add && !new_counts.error)
          |-> new_counts.packets == model_new[4]);

  read_returns_the_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (model_check_en && op_carry.valid && |(op_carry.serve & ~op_carry.zero)
          && !returned.error) |-> returned.packets == model_return[4]);

  clear_returns_the_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (model_check_en && op_carry.valid && op_carry.clear && !returned.error)
          |-> returned.packets == model_return[4]);
`endif

endmodule
