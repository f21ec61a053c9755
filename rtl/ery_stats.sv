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
  localparam int unsigned COUNTER_W = ery_pkg::COUNTER_W;
  localparam int unsigned COUNTER_CW_W = ery_pkg::COUNTER_CW_W;
  localparam int unsigned SYNDROME_W = ery_pkg::COUNTER_R + 1;
  localparam int unsigned FLOWS = CFG.flows;
  localparam int unsigned ADDR_W = ery_pkg::clog2_min1(FLOWS);
  localparam int unsigned BANKS = 2;
  localparam int unsigned HALF_W = 32;
  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned PACKET_CHUNKS = 32 / CHUNK_W;
  localparam int unsigned BYTE_CHUNKS = 64 / CHUNK_W;
  localparam int unsigned CPL_TAG_W = ery_pkg::CPL_TAG_W;
  localparam int unsigned READS = CFG.read_entries;
  localparam int unsigned READ_INDEX_W = ery_pkg::clog2_min1(READS);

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

  typedef struct packed {
    logic                    bank;
    logic [FLOW_W-1:0] flow;
    counts_t                 counts;
  } row_write_t;

  typedef struct packed {
    logic                    valid;
    logic                    bank;
    logic [FLOW_W-1:0] flow;
  } flush_wait_t;

  function automatic logic same_row(logic valid_a, logic bank_a, logic [FLOW_W-1:0] flow_a,
                                    logic valid_b, logic bank_b, logic [FLOW_W-1:0] flow_b);
    return valid_a && valid_b && (bank_a == bank_b) && (flow_a == flow_b);
  endfunction

  function automatic logic op_writes(logic valid, logic add, logic clear);
    return valid && (add || clear);
  endfunction

  logic arrival_bank;
  logic init_done_q;
  logic [PART_ADDR_W-1:0] init_row_q;

  flush_wait_t flush_wait_q;
  logic flush_busy_q;
  logic [FLOW_W-1:0] flush_flow_q;
  logic wait_here;
  logic flush_take;
  logic flush_second;
  logic sweep_take;
  logic hit_or_flush;
  rmw_op_t op_base;
  rmw_op_t op_next;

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

  rmw_op_t op_read_q;
  rmw_op_t op_capture_q;
  rmw_op_t op_check_q;
  rmw_op_t op_add_q;
  rmw_op_t op_carry_q;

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
  logic [COUNTER_CW_W-1:0] new_codeword;
  logic [COUNTER_CW_W-1:COUNTER_W] write_check_q;

  logic [COUNTER_CW_W-1:0] codeword_q;
  logic [COUNTER_W-1:0] checked_data;
  logic [SYNDROME_W-1:0] syndrome;
  logic err_any;
  logic err_single;
  logic err_double;

  counts_t read_counts_q;
  logic single_q;
  logic double_q;
  logic near_q;
  logic far_q;

  counts_t base;
  counts_t add_base;
  counts_t returned_q;
  logic [COUNTER_CW_W-1:0] raw_q;
  logic [COUNTER_CW_W-1:0] returned_raw_q;
  logic returned_forwarded_q;
  logic [COUNTER_CW_W-1:0] returned_codeword;
  logic [COUNTER_CW_W-1:0] read_codeword;
  logic [HALF_W:0] packets_sum_q;
  logic [HALF_W:0] low_sum_q;
  logic [HALF_W-1:0] high_q;
  logic [HALF_W:0] high_inc_q;
  logic poison_q;

  logic carry;
  logic packets_full;
  logic bytes_full;
  counts_t new_counts;
  logic write_valid_q;
  row_write_t write_q;
  logic [1:0] written_valid_q;
  row_write_t written_q[2];

  logic sweep_rsp_valid_q;
  sweep_rsp_t sweep_rsp_q;
  logic err_valid_q;
  ery_pkg::elog_loc_t err_loc_q;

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
  // a flush clears its own bank in its slot and the other bank in that bank's next read phase
  // without a hit or flush. a hit on the flushed flow in that bank takes the clear with it, so
  // that keys behind the flush count towards the next use of the index.
  assign arrival_bank = phase_i ^ ARRIVAL_FLIP;
  assign wait_here = flush_wait_q.valid && (flush_wait_q.bank == arrival_bank);
  assign read_arrive = init_done_q && stats_op_i.valid && stats_op_i.read;
  assign hit_or_flush = init_done_q && stats_op_i.valid && !stats_op_i.read;
  assign flush_take = hit_or_flush && stats_op_i.flush;
  assign flush_second = init_done_q && wait_here
      && (!stats_op_i.valid || (!stats_op_i.flush && stats_op_i.flow == flush_wait_q.flow));
  assign sweep_take = init_done_q && !stats_op_i.valid && !wait_here && !read_wait_here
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
  assign read_idle = init_done_q && !stats_op_i.valid && !flush_second && read_wait_here;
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
        end else if (op_carry_q.serve[e]) begin
          read_got_q[e][op_carry_q.bank] <= 1'b1;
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
      if (op_carry_q.serve[e]) begin
        read_word_q[e][op_carry_q.bank] <= op_carry_q.zero[e] ? '0 : read_codeword;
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
      if (flush_rsp_valid_q) begin
        flush_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (flush_take) begin
      flush_flow_q <= stats_op_i.flow;
    end
  end

  assign flush_busy = flush_take || flush_busy_q || flush_rsp_valid_q;
  assign flush_flow = flush_take ? stats_op_i.flow : flush_flow_q;
  // a waiting counter read asks for a gap as a waiting second clear does
  assign flush_gap_req = flush_wait_q.valid || (|read_wait_q);
  assign flush_gap_bank = flush_wait_q.valid ? flush_wait_q.bank : read_wait_bank_q[read_gap_pick];

  // operation pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_read_q    <= '0;
      op_capture_q <= '0;
      op_check_q   <= '0;
      op_add_q     <= '0;
      op_carry_q   <= '0;
    end else begin
      op_read_q    <= op_next;
      op_capture_q <= op_read_q;
      op_check_q   <= op_capture_q;
      op_add_q     <= op_check_q;
      op_carry_q   <= op_add_q;
    end
  end

  // counter banks
  // a bank reads only in the cycles of its own phase and writes five cycles after a read, which is
  // always in the other bank's phase, so the single port never sees a read and a write together
  assign ram_wdata = init_done_q ? {write_check_q, write_q.counts} : '0;

  for (genvar part = 0; part < PARTS; part++) begin : g_part_select
    assign read_part[part] = (op_read_q.flow >> PART_ADDR_W) == FLOW_W'(part);
    assign write_part[part] = (write_q.flow >> PART_ADDR_W) == FLOW_W'(part);
    assign capture_part[part] = (op_capture_q.flow >> PART_ADDR_W) == FLOW_W'(part);
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign read_req[b]  = op_read_q.valid && (op_read_q.bank == 1'(b));
    assign write_req[b] = !init_done_q || (write_valid_q && (write_q.bank == 1'(b)));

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
          ram_addr[b][part] = write_q.flow[PART_ADDR_W-1:0];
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

  always_ff @(posedge clk) begin
    if (op_capture_q.valid) begin
      codeword_q <= capture_word;
    end
  end

  // check and forwarding match
  ery_secded_dec #(
      .DATA_W(COUNTER_W)
  ) u_check (
      .codeword  (codeword_q),
      .data      (checked_data),
      .syndrome  (syndrome),
      .err_any   (err_any),
      .err_single(err_single),
      .err_double(err_double)
  );

  // the bank's previous operation writes while this one adds, and the one before it wrote after
  // this one read, so both are forwarded, the younger first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      near_q <= 1'b0;
      far_q  <= 1'b0;
    end else begin
      near_q <= same_row(
          op_check_q.valid,
          op_check_q.bank,
          op_check_q.flow,
          op_writes(
              op_carry_q.valid, op_carry_q.add, op_carry_q.clear
          ),
          op_carry_q.bank,
          op_carry_q.flow
      );
      far_q <= same_row(
          op_check_q.valid,
          op_check_q.bank,
          op_check_q.flow,
          written_valid_q[0],
          written_q[0].bank,
          written_q[0].flow
      );
    end
  end

  // an uncorrectable row restarts from zero with the poison bit set
  always_ff @(posedge clk) begin
    if (op_check_q.valid) begin
      raw_q <= codeword_q;
      single_q <= err_single;
      double_q <= err_double;
      if (err_double) begin
        read_counts_q <= '0;
        read_counts_q.error <= 1'b1;
      end else begin
        read_counts_q <= counts_t'(checked_data);
      end
    end
  end

  // add, low halves and the upper half's increment
  always_comb begin
    if (near_q) begin
      base = write_q.counts;
    end else if (far_q) begin
      base = written_q[1].counts;
    end else begin
      base = read_counts_q;
    end
    add_base = op_add_q.clear ? '0 : base;
  end

  always_ff @(posedge clk) begin
    if (op_add_q.valid) begin
      returned_q <= base;
      returned_raw_q <= raw_q;
      returned_forwarded_q <= near_q || far_q;
      packets_sum_q <= {1'b0, add_base.packets} + 1'b1;
      low_sum_q <= {1'b0, add_base.bytes[HALF_W-1:0]} + (HALF_W + 1)'(op_add_q.length);
      high_q <= add_base.bytes[2*HALF_W-1:HALF_W];
      high_inc_q <= {1'b0, add_base.bytes[2*HALF_W-1:HALF_W]} + 1'b1;
      poison_q <= add_base.error;
    end
  end

  // error event, only for a row read from the bank and not replaced by a forwarded write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= op_writes(op_add_q.valid, op_add_q.add, op_add_q.clear) && !near_q && !far_q &&
          (single_q || double_q);
    end
  end

  always_ff @(posedge clk) begin
    if (op_add_q.valid) begin
      err_loc_q <= '0;
      err_loc_q.source <= ery_pkg::ELOG_STATS;
      err_loc_q.uncorrectable <= double_q;
      err_loc_q.lane <= 1'(LANE);
      err_loc_q.level <= ery_pkg::ELOG_LEVEL_COUNTER;
      err_loc_q.slot <= ery_pkg::SLOT_W'(op_add_q.bank);
      err_loc_q.row <= op_add_q.flow;
    end
  end

  assign err_valid = err_valid_q;
  assign err_loc = err_loc_q;

  // carry and saturation
  assign carry = low_sum_q[HALF_W];
  assign packets_full = packets_sum_q[HALF_W];
  assign bytes_full = carry && high_inc_q[HALF_W];

  always_comb begin
    new_counts = '0;
    if (op_carry_q.add) begin
      new_counts.packets = packets_full ? '1 : packets_sum_q[HALF_W-1:0];
      if (bytes_full) begin
        new_counts.bytes = '1;
      end else begin
        new_counts.bytes = {carry ? high_inc_q[HALF_W-1:0] : high_q, low_sum_q[HALF_W-1:0]};
      end
      new_counts.last_hit = op_carry_q.time_stamp;
      new_counts.error = poison_q || packets_full || bytes_full;
    end
  end

  // the check bits are encoded a cycle ahead, because the write data fans out to every macro
  ery_secded_enc #(
      .DATA_W(COUNTER_W)
  ) u_encode (
      .data    (new_counts),
      .codeword(new_codeword)
  );

  // write and the writes still to be forwarded
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q   <= 1'b0;
      written_valid_q <= '0;
    end else begin
      write_valid_q   <= op_writes(op_carry_q.valid, op_carry_q.add, op_carry_q.clear);
      written_valid_q <= {written_valid_q[0], write_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    write_q.bank   <= op_carry_q.bank;
    write_q.flow   <= op_carry_q.flow;
    write_q.counts <= new_counts;
    write_check_q  <= new_codeword[COUNTER_CW_W-1:COUNTER_W];
    written_q[0]   <= write_q;
    written_q[1]   <= written_q[0];
  end

  // counter read data
  // a row taken from a forwarded write was never stored, so it is encoded here. a row read from
  // the bank goes out as stored, errors included, for read-back to classify.
  ery_secded_enc #(
      .DATA_W(COUNTER_W)
  ) u_read_encode (
      .data    (returned_q),
      .codeword(returned_codeword)
  );

  assign read_codeword = returned_forwarded_q ? returned_codeword : returned_raw_q;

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

  // sweep response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_rsp_valid_q <= 1'b0;
    end else begin
      sweep_rsp_valid_q <= op_carry_q.valid && op_carry_q.sweep;
    end
  end

  always_ff @(posedge clk) begin
    if (op_carry_q.valid && op_carry_q.sweep) begin
      sweep_rsp_q.bank   <= op_carry_q.bank;
      sweep_rsp_q.flow   <= op_carry_q.flow;
      sweep_rsp_q.counts <= returned_q;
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
      flush_in_valid_q <= op_carry_q.valid && op_carry_q.flush;
      if (flush_in_valid_q) begin
        part_valid_q <= !part_valid_q;
      end
      sum_valid_q <= flush_in_valid_q && part_valid_q;
      flush_rsp_valid_q <= sum_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (op_carry_q.valid && op_carry_q.flush) begin
      flush_in_q <= returned_q;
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
    syndrome,
    err_any,
    op_carry_q.length,
    add_base.last_hit,
    part_q.last_hit,
    new_codeword[COUNTER_W-1:0]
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

  no_operation_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done_q |-> !stats_op_i.valid);

  flow_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      stats_op_i.valid |-> {1'b0, stats_op_i.flow} < (FLOW_W + 1)'(FLOWS));

  sweep_flow_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_req_valid |-> {1'b0, sweep_req.flow} < (FLOW_W + 1)'(FLOWS));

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
        op_carry_q.serve[e] |-> read_valid_q[e] && !read_got_q[e][op_carry_q.bank]);
  end

  read_waits_only_while_open :
  assert property (@(posedge clk) disable iff (!rst_n) (read_wait_q & ~read_valid_q) == '0);

  one_flush_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_take |-> !flush_busy_q && !flush_rsp_valid_q);

  flush_wait_within_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush_wait_q.valid |-> flush_busy_q);

  flush_response_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush_rsp_valid_q |-> flush_busy_q);

  // every write that lands between an operation's read and its add is forwarded
  forward_write_in_add :
  assert property (@(posedge clk) disable iff (!rst_n) same_row(
      op_add_q.valid, op_add_q.bank, op_add_q.flow, write_valid_q, write_q.bank, write_q.flow
  ) |-> near_q);

  forward_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) same_row(
      op_add_q.valid,
      op_add_q.bank,
      op_add_q.flow,
      written_valid_q[1],
      written_q[1].bank,
      written_q[1].flow
  ) && !same_row(
      op_add_q.valid, op_add_q.bank, op_add_q.flow, write_valid_q, write_q.bank, write_q.flow
  ) |-> far_q);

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
      (model_check_en && op_carry_q.valid && op_carry_q.add && !new_counts.error)
          |-> new_counts.packets == model_new[4]);

  read_returns_the_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (model_check_en && op_carry_q.valid && |(op_carry_q.serve & ~op_carry_q.zero)
          && !returned_q.error) |-> returned_q.packets == model_return[4]);

  clear_returns_the_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (model_check_en && op_carry_q.valid && op_carry_q.clear && !returned_q.error)
          |-> returned_q.packets == model_return[4]);
`endif

endmodule
