module ery_read_back_decode #(
    parameter type read_req_t = ery_pkg::read_req_t,
    parameter type elog_loc_t = ery_pkg::elog_loc_t,
    localparam int unsigned DATA_W = ery_pkg::OVF_CW_W
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   decode,
    input  logic                   classify,
    input  read_req_t              req,
    input  logic      [DATA_W-1:0] codeword,
    output logic      [      31:0] status,
    output logic                   err_valid,
    output elog_loc_t              err_loc
);

  localparam int unsigned COUNTER_CW_W = ery_pkg::COUNTER_CW_W;
  localparam int unsigned BANK1_LSB = ery_pkg::AXI_DATA_W;

  typedef enum logic [1:0] {
    ROW_CLEAN         = 2'd0,
    ROW_CORRECTABLE   = 2'd1,
    ROW_UNCORRECTABLE = 2'd2
  } row_class_e;

  // the highest column that a data bit of a data_w-bit word takes in the code
  function automatic int unsigned last_column(int unsigned data_w);
    int unsigned column;
    int unsigned found;
    column = 2;
    found  = 0;
    while (found < data_w) begin
      column++;
      if ((column & (column - 1)) != 0) found++;
    end
    return column;
  endfunction

  // class of a codeword from its syndrome. the data columns are every value from 3 to the last
  // column that is not a power of two, and every check bit's power of two lies below the last
  // column, so one compare covers all single errors
  function automatic row_class_e syndrome_class(logic parity, logic [15:0] check_sum,
                                                int unsigned data_w);
    if (!parity) return (check_sum == '0) ? ROW_CLEAN : ROW_UNCORRECTABLE;
    return (32'(check_sum) <= last_column(data_w)) ? ROW_CORRECTABLE : ROW_UNCORRECTABLE;
  endfunction

  // syndromes
  logic       [     ery_pkg::NODE_R:0] node_syndrome;
  logic       [     ery_pkg::RULE_R:0] rule_syndrome;
  logic       [      ery_pkg::OVF_R:0] ovf_syndrome;
  logic       [  ery_pkg::COUNTER_R:0] bank0_syndrome;
  logic       [  ery_pkg::COUNTER_R:0] bank1_syndrome;
  logic       [     ery_pkg::NODE_R:0] node_syndrome_q;
  logic       [     ery_pkg::RULE_R:0] rule_syndrome_q;
  logic       [      ery_pkg::OVF_R:0] ovf_syndrome_q;
  logic       [  ery_pkg::COUNTER_R:0] bank0_syndrome_q;
  logic       [  ery_pkg::COUNTER_R:0] bank1_syndrome_q;
  logic       [   ery_pkg::NODE_W-1:0] node_unused;
  logic       [   ery_pkg::RULE_W-1:0] rule_unused;
  logic       [    ery_pkg::OVF_W-1:0] ovf_unused;
  logic       [ery_pkg::COUNTER_W-1:0] bank0_unused;
  logic       [ery_pkg::COUNTER_W-1:0] bank1_unused;
  logic       [                  14:0] decode_flags_unused;

  // status
  row_class_e                          class_a;
  row_class_e                          class_b;
  logic       [                  31:0] status_q;
  elog_loc_t                           event_base;
  elog_loc_t                           event_a;
  elog_loc_t                           event_b;
  logic                                event_b_q;
  elog_loc_t                           event_b_loc_q;
  logic                                err_valid_q;
  elog_loc_t                           err_loc_q;

  logic                                counter;
  logic                                overflow;

  assign counter  = req.level == ery_pkg::READ_LEVEL_COUNTER;
  assign overflow = req.level == ery_pkg::READ_LEVEL_OVERFLOW;

  // syndromes, registered ahead of the class, because the overflow entry's check trees alone
  // take most of a cycle
  ery_secded_dec #(
      .DATA_W(ery_pkg::NODE_W)
  ) u_node_check (
      .codeword  (codeword[ery_pkg::NODE_CW_W-1:0]),
      .data      (node_unused),
      .syndrome  (node_syndrome),
      .err_any   (decode_flags_unused[0]),
      .err_single(decode_flags_unused[1]),
      .err_double(decode_flags_unused[2])
  );

  ery_secded_dec #(
      .DATA_W(ery_pkg::RULE_W)
  ) u_rule_check (
      .codeword  (codeword[ery_pkg::RULE_CW_W-1:0]),
      .data      (rule_unused),
      .syndrome  (rule_syndrome),
      .err_any   (decode_flags_unused[3]),
      .err_single(decode_flags_unused[4]),
      .err_double(decode_flags_unused[5])
  );

  ery_secded_dec #(
      .DATA_W(ery_pkg::OVF_W)
  ) u_ovf_check (
      .codeword  (codeword),
      .data      (ovf_unused),
      .syndrome  (ovf_syndrome),
      .err_any   (decode_flags_unused[6]),
      .err_single(decode_flags_unused[7]),
      .err_double(decode_flags_unused[8])
  );

  ery_secded_dec #(
      .DATA_W(ery_pkg::COUNTER_W)
  ) u_bank0_check (
      .codeword  (codeword[COUNTER_CW_W-1:0]),
      .data      (bank0_unused),
      .syndrome  (bank0_syndrome),
      .err_any   (decode_flags_unused[9]),
      .err_single(decode_flags_unused[10]),
      .err_double(decode_flags_unused[11])
  );

  ery_secded_dec #(
      .DATA_W(ery_pkg::COUNTER_W)
  ) u_bank1_check (
      .codeword  (codeword[BANK1_LSB+:COUNTER_CW_W]),
      .data      (bank1_unused),
      .syndrome  (bank1_syndrome),
      .err_any   (decode_flags_unused[12]),
      .err_single(decode_flags_unused[13]),
      .err_double(decode_flags_unused[14])
  );

  always_ff @(posedge clk) begin
    if (decode) begin
      node_syndrome_q  <= node_syndrome;
      rule_syndrome_q  <= rule_syndrome;
      ovf_syndrome_q   <= ovf_syndrome;
      bank0_syndrome_q <= bank0_syndrome;
      bank1_syndrome_q <= bank1_syndrome;
    end
  end

  // status word and error events
  always_comb begin
    class_b = ROW_CLEAN;
    if (counter) begin
      class_a = syndrome_class(
        bank0_syndrome_q[ery_pkg::COUNTER_R],
        16'(bank0_syndrome_q[ery_pkg::COUNTER_R-1:0]),
        ery_pkg::COUNTER_W
      );
      class_b = syndrome_class(
        bank1_syndrome_q[ery_pkg::COUNTER_R],
        16'(bank1_syndrome_q[ery_pkg::COUNTER_R-1:0]),
        ery_pkg::COUNTER_W
      );
    end else if (overflow) begin
      class_a = syndrome_class(ovf_syndrome_q[ery_pkg::OVF_R],
                               16'(ovf_syndrome_q[ery_pkg::OVF_R-1:0]), ery_pkg::OVF_W);
    end else if (req.level == ery_pkg::READ_LEVEL_LEAF) begin
      class_a = syndrome_class(rule_syndrome_q[ery_pkg::RULE_R],
                               16'(rule_syndrome_q[ery_pkg::RULE_R-1:0]), ery_pkg::RULE_W);
    end else if (req.level == ery_pkg::READ_LEVEL_MAP) begin
      class_a = ROW_CLEAN;
    end else begin
      class_a = syndrome_class(node_syndrome_q[ery_pkg::NODE_R],
                               16'(node_syndrome_q[ery_pkg::NODE_R-1:0]), ery_pkg::NODE_W);
    end
  end

  // error log location of the row, with the bank as slot for counters
  always_comb begin
    event_base = '0;
    event_base.source = ery_pkg::ELOG_READ;
    event_base.lane = req.lane;
    event_base.level = req.level;
    event_base.row = req.row;
    if (req.level < ery_pkg::READ_LEVEL_COUNTER) begin
      event_base.tree = req.tree;
    end
    if (req.level == ery_pkg::READ_LEVEL_LEAF) begin
      event_base.slot = req.slot;
    end
    event_a = event_base;
    event_a.uncorrectable = class_a == ROW_UNCORRECTABLE;
    event_b = event_base;
    event_b.uncorrectable = class_b == ROW_UNCORRECTABLE;
    event_b.slot = ery_pkg::SLOT_W'(1);
  end

  // a counter read whose two banks both fail gives two events, the second a cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      event_b_q   <= 1'b0;
    end else begin
      err_valid_q <= 1'b0;
      event_b_q   <= 1'b0;
      if (classify) begin
        err_valid_q <= (class_a != ROW_CLEAN) || (class_b != ROW_CLEAN);
        event_b_q   <= (class_a != ROW_CLEAN) && (class_b != ROW_CLEAN);
      end else if (event_b_q) begin
        err_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (classify) begin
      status_q <= {28'd0, class_b, class_a};
      event_b_loc_q <= event_b;
      err_loc_q <= (class_a != ROW_CLEAN) ? event_a : event_b;
    end else if (event_b_q) begin
      err_loc_q <= event_b_loc_q;
    end
  end

  assign status    = status_q;
  assign err_valid = err_valid_q;
  assign err_loc   = err_loc_q;

  logic unused_decode;
  assign unused_decode = ^{
    node_unused, rule_unused, ovf_unused, bank0_unused, bank1_unused, decode_flags_unused, req
  };

`ifndef SYNTHESIS
  one_step_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) !(decode && classify));

  class_follows_decode :
  assert property (@(posedge clk) disable iff (!rst_n) classify |-> $past(decode));

  second_event_of_a_counter :
  assert property (@(posedge clk) disable iff (!rst_n) event_b_q |-> err_valid_q && counter);

  status_class_known :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      classify
  ) |-> status_q[1:0] != 2'd3 && status_q[3:2] != 2'd3);
`endif

endmodule
