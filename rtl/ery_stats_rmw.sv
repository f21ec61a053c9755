module ery_stats_rmw #(
    parameter int unsigned LANE = 0,
    parameter type counts_t = ery_pkg::stats_counts_t,
    parameter type rmw_op_t = logic
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  rmw_op_t                                        capture_op,
    input  logic               [ery_pkg::COUNTER_CW_W-1:0] capture_word,
    output rmw_op_t                                        carry_op,
    output counts_t                                        new_counts,
    output counts_t                                        returned,
    output logic               [ery_pkg::COUNTER_CW_W-1:0] read_codeword,
    output logic                                           write_valid,
    output logic                                           write_bank,
    output logic               [      ery_pkg::FLOW_W-1:0] write_flow,
    output logic               [ery_pkg::COUNTER_CW_W-1:0] write_word,
    output logic                                           err_valid,
    output ery_pkg::elog_loc_t                             err_loc
);

  localparam int unsigned FLOW_W = ery_pkg::FLOW_W;
  localparam int unsigned COUNTER_W = ery_pkg::COUNTER_W;
  localparam int unsigned COUNTER_CW_W = ery_pkg::COUNTER_CW_W;
  localparam int unsigned SYNDROME_W = ery_pkg::COUNTER_R + 1;
  localparam int unsigned HALF_W = 32;

  typedef struct packed {
    logic                    bank;
    logic [FLOW_W-1:0] flow;
    counts_t                 counts;
  } row_write_t;

  function automatic logic same_row(logic valid_a, logic bank_a, logic [FLOW_W-1:0] flow_a,
                                    logic valid_b, logic bank_b, logic [FLOW_W-1:0] flow_b);
    return valid_a && valid_b && (bank_a == bank_b) && (flow_a == flow_b);
  endfunction

  function automatic logic op_writes(logic valid, logic add, logic clear);
    return valid && (add || clear);
  endfunction

  rmw_op_t op_check_q;
  rmw_op_t op_add_q;
  rmw_op_t op_carry_q;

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
  logic [HALF_W:0] packets_sum_q;
  logic [HALF_W:0] low_sum_q;
  logic [HALF_W-1:0] high_q;
  logic [HALF_W:0] high_inc_q;
  logic poison_q;

  logic carry;
  logic packets_full;
  logic bytes_full;
  logic write_valid_q;
  row_write_t write_q;
  logic [1:0] written_valid_q;
  row_write_t written_q[2];
  logic [COUNTER_CW_W-1:0] new_codeword;
  logic [COUNTER_CW_W-1:COUNTER_W] write_check_q;

  logic err_valid_q;
  ery_pkg::elog_loc_t err_loc_q;

  // operation pipeline from the capture on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_check_q <= '0;
      op_add_q   <= '0;
      op_carry_q <= '0;
    end else begin
      op_check_q <= capture_op;
      op_add_q   <= op_check_q;
      op_carry_q <= op_add_q;
    end
  end

  always_ff @(posedge clk) begin
    if (capture_op.valid) begin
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

  assign carry_op = op_carry_q;
  assign returned = returned_q;
  assign write_valid = write_valid_q;
  assign write_bank = write_q.bank;
  assign write_flow = write_q.flow;
  assign write_word = {write_check_q, write_q.counts};

  logic unused_rmw;
  assign unused_rmw = ^{syndrome, err_any, add_base.last_hit, new_codeword[COUNTER_W-1:0]};

`ifndef SYNTHESIS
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
`endif

endmodule
