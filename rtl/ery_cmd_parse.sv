module ery_cmd_parse #(
    parameter ery_pkg::ery_cfg_t CFG = ery_pkg::CFG_FULL
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    inject_en,
    input  logic                                    cmd_valid,
    output logic                                    cmd_ready,
    input  logic               [ery_pkg::CMD_W-1:0] cmd_data,
    input  logic               [              15:0] cmd_index,
    input  logic                                    cmd_bus_error,
    input  logic                                    barrier_done,
    output logic                                    tok_push,
    output ery_pkg::token_t                         tok_token,
    input  logic                                    tok_space,
    output logic                                    tok_commit,
    output logic                                    tok_rollback,
    output logic                                    mask_push,
    output logic               [ery_pkg::KEY_W-1:0] mask_data,
    input  logic                                    mask_space,
    output logic                                    read_req_valid,
    input  logic                                    read_req_ready,
    output ery_pkg::read_req_t                      read_req,
    output logic                                    cpl_valid,
    input  logic                                    cpl_ready,
    output ery_pkg::cpl_t                           cpl_data,
    output logic                                    idle
);

  localparam int unsigned INDEX_W = 16;
  localparam int unsigned POS_W = 10;
  localparam int unsigned KEY_W = ery_pkg::KEY_W;
  localparam int unsigned CW_W = ery_pkg::OVF_CW_W;
  localparam int unsigned PAYLOAD_W = ery_pkg::OVF_W;
  localparam int unsigned CHECK_W = ery_pkg::OVF_CW_W - ery_pkg::OVF_W;
  localparam int unsigned BATCH_W = ery_pkg::BATCH_LEN_W;
  localparam int unsigned READ_ADDR_LSB = 6;
  localparam int unsigned READ_ADDR_W = ery_pkg::AXI_ADDR_W - READ_ADDR_LSB;

  // the overflow codeword is too deep for one cycle, so it is encoded in parts, each over a slice of
  // the data with the rest forced to zero, and the parts' check bits are summed a cycle later, which
  // is exact because the code is linear
  localparam int unsigned OVF_PARTS = 4;
  localparam int unsigned OVF_PART_W = (PAYLOAD_W + OVF_PARTS - 1) / OVF_PARTS;

  localparam logic [BATCH_W-1:0] BATCH_FULL = BATCH_W'(CFG.max_batch);

  // data bits of each overflow encoder part
  typedef logic [OVF_PARTS-1:0][PAYLOAD_W-1:0] part_masks_t;

  function automatic part_masks_t part_masks();
    part_masks_t masks;
    masks = '0;
    for (int unsigned j = 0; j < PAYLOAD_W; j++) begin
      masks[j/OVF_PART_W][j] = 1'b1;
    end
    return masks;
  endfunction

  localparam part_masks_t PART_MASK = part_masks();

  typedef struct packed {
    logic bus_error;
    logic bad_opcode;
    logic reserved;
    logic bad_tree;
    logic bad_level;
    logic bad_row;
    logic bad_slot;
    logic bad_node;
    logic bad_child;
    logic bad_prefix;
    logic bad_flow;
    logic bad_inject;
    logic batch_too_long;
    logic bad_batch;
  } checks_t;

  typedef struct packed {
    logic [INDEX_W-1:0]          index;
    logic [15:0]                 cmd_id;
    logic [7:0]                  opcode;
    logic                        chain;
    logic                        issues_token;
    logic                        barrier;
    logic                        pair;
    logic                        read;
    ery_pkg::token_op_e          token_op;
    logic                        node_write;
    logic                        slot_write;
    logic [ery_pkg::TREE_W-1:0]  tree;
    logic [ery_pkg::LEVEL_W-1:0] level;
    logic [15:0]                 row;
    logic [ery_pkg::SLOT_W-1:0]  slot;
    logic                        lane;
    logic [READ_ADDR_W-1:0]      read_addr;
    logic [1:0]                  inject_count;
    logic [POS_W-1:0]            inject_pos0;
    logic [POS_W-1:0]            inject_pos1;
    logic [PAYLOAD_W-1:0]        payload;
  } checked_t;

  typedef struct packed {
    logic [INDEX_W-1:0]          index;
    logic [15:0]                 cmd_id;
    logic [6:0]                  opcode;
    ery_pkg::cpl_status_e        status;
    logic                        push;
    logic                        commit;
    logic                        rollback;
    logic                        barrier;
    logic                        held;
    logic                        pair;
    logic                        read;
    ery_pkg::token_op_e          token_op;
    logic [ery_pkg::TREE_W-1:0]  tree;
    logic [ery_pkg::LEVEL_W-1:0] level;
    logic [15:0]                 row;
    logic [ery_pkg::SLOT_W-1:0]  slot;
    logic                        lane;
    logic [READ_ADDR_W-1:0]      read_addr;
    logic [1:0]                  inject_count;
    logic [POS_W-1:0]            inject_pos0;
    logic [POS_W-1:0]            inject_pos1;
    logic [CW_W-1:0]             codeword;
  } encoded_t;

  // stage handshakes
  logic s1_valid_q;
  logic s2_valid_q;
  logic s3_valid_q;
  logic s1_ready;
  logic s2_ready;
  logic s3_ready;
  logic s4_ready;
  logic s1_load;
  logic s1_first;
  logic s1_advance;
  logic s2_load;
  logic s3_load;

  // input stage
  logic s1_bus_error;
  logic is_ovf;
  logic is_mask;
  logic mask_reserved_set;
  logic [KEY_W-1:0] mask_field;
  checks_t checks;
  checked_t checked;

  // first half of an overflow write
  logic first_valid_q;
  checks_t first_checks_q;
  checked_t first_q;
  checks_t pair_checks;
  checked_t pair;
  logic [PAYLOAD_W-1:0] pair_payload;
  logic [OVF_PARTS-1:0][CW_W-1:0] part_codeword;

  // check stage
  checks_t s2_checks_q;
  checked_t s2_q;
  logic [OVF_PARTS-1:0][CHECK_W-1:0] s2_part_check_q;
  checks_t s2_checks;
  ery_pkg::cpl_status_e check_status;
  ery_pkg::cpl_status_e status;
  logic batch_open;
  logic chain_kept;
  logic passed;
  logic issues;
  logic held;
  logic [BATCH_W-1:0] batch_tokens_q;
  logic batch_failed_q;
  logic [ery_pkg::NODE_CW_W-1:0] node_codeword;
  logic [ery_pkg::RULE_CW_W-1:0] rule_codeword;
  logic [CHECK_W-1:0] ovf_check;
  logic [CW_W-1:0] s2_codeword;

  // encode stage
  encoded_t s3_q;
  logic token_busy;

  // stage flow
  // an overflow write's first entry leaves the input stage for the first-half register without
  // waiting for the check stage, so its OVF_MASK can follow it in the next cycle
  assign s3_ready = !s3_valid_q || s4_ready;
  assign s2_ready = !s2_valid_q || s3_ready;
  assign s1_first = s1_valid_q && !first_valid_q && is_ovf && !s1_bus_error;
  assign s2_load = s1_valid_q && !s1_first && s2_ready;
  assign s1_advance = s1_first || s2_load;
  assign s1_ready = !s1_valid_q || s1_advance;
  assign s1_load = cmd_valid && s1_ready;
  assign s3_load = s2_valid_q && s3_ready;
  assign cmd_ready = s1_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q    <= 1'b0;
      first_valid_q <= 1'b0;
      s2_valid_q    <= 1'b0;
      s3_valid_q    <= 1'b0;
    end else begin
      if (s1_ready) begin
        s1_valid_q <= cmd_valid;
      end
      if (s1_first) begin
        first_valid_q <= 1'b1;
      end else if (s2_load) begin
        first_valid_q <= 1'b0;
      end
      if (s2_ready) begin
        s2_valid_q <= s1_valid_q && !s1_first;
      end
      if (s3_ready) begin
        s3_valid_q <= s2_valid_q;
      end
    end
  end

  // input register, field decode and checks
  ery_cmd_check #(
      .CFG      (CFG),
      .checks_t (checks_t),
      .checked_t(checked_t)
  ) u_check (
      .clk              (clk),
      .rst_n            (rst_n),
      .load             (s1_load),
      .cmd_data         (cmd_data),
      .cmd_index        (cmd_index),
      .cmd_bus_error    (cmd_bus_error),
      .inject_en        (inject_en),
      .bus_error        (s1_bus_error),
      .checks           (checks),
      .checked          (checked),
      .is_ovf           (is_ovf),
      .is_mask          (is_mask),
      .mask_reserved_set(mask_reserved_set),
      .mask_field       (mask_field)
  );

  // first half of an overflow write
  // the entry after an OVF_WR is always taken as its OVF_MASK, whatever it holds, and the pair
  // goes on as one command with the first entry's fields
  always_ff @(posedge clk) begin
    if (s1_first) begin
      first_checks_q <= checks;
      first_q        <= checked;
    end
  end

  assign pair_payload = {first_q.payload[PAYLOAD_W-1:KEY_W], mask_field};

  always_comb begin
    pair_checks            = first_checks_q;
    pair_checks.bus_error  = s1_bus_error;
    pair_checks.bad_opcode = !is_mask;
    pair_checks.reserved   = first_checks_q.reserved || mask_reserved_set;

    pair                   = first_q;
    pair.pair              = 1'b1;
    pair.payload           = pair_payload;
  end

  // overflow check bits, first half of the sum
  for (genvar part = 0; part < OVF_PARTS; part++) begin : g_ovf_part
    ery_secded_enc #(
        .DATA_W(PAYLOAD_W)
    ) u_enc (
        .data    (pair_payload & PART_MASK[part]),
        .codeword(part_codeword[part])
    );
  end

  always_ff @(posedge clk) begin
    if (s2_load) begin
      s2_checks_q <= first_valid_q ? pair_checks : checks;
      s2_q        <= first_valid_q ? pair : checked;
      for (int unsigned part = 0; part < OVF_PARTS; part++) begin
        s2_part_check_q[part] <= part_codeword[part][CW_W-1:PAYLOAD_W];
      end
    end
  end

  // status, first failing check wins
  // a read is never part of a batch, so it fails with BAD_BATCH behind an open batch and never
  // counts towards its length
  always_comb begin
    s2_checks = s2_checks_q;
    s2_checks.batch_too_long = s2_q.issues_token && !s2_q.read && (batch_tokens_q == BATCH_FULL);
    s2_checks.bad_batch = s2_checks_q.bad_batch || (s2_q.read && batch_open);
  end

  always_comb begin
    priority casez (s2_checks)
      14'b1?????????????: check_status = ery_pkg::ST_BUS_ERROR;
      14'b01????????????: check_status = ery_pkg::ST_BAD_OPCODE;
      14'b001???????????: check_status = ery_pkg::ST_RESERVED;
      14'b0001??????????: check_status = ery_pkg::ST_BAD_TREE;
      14'b00001?????????: check_status = ery_pkg::ST_BAD_LEVEL;
      14'b000001????????: check_status = ery_pkg::ST_BAD_ROW;
      14'b0000001???????: check_status = ery_pkg::ST_BAD_SLOT;
      14'b00000001??????: check_status = ery_pkg::ST_BAD_NODE;
      14'b000000001?????: check_status = ery_pkg::ST_BAD_CHILD;
      14'b0000000001????: check_status = ery_pkg::ST_BAD_PREFIX;
      14'b00000000001???: check_status = ery_pkg::ST_BAD_FLOW;
      14'b000000000001??: check_status = ery_pkg::ST_BAD_INJECT;
      14'b0000000000001?: check_status = ery_pkg::ST_BATCH_TOO_LONG;
      14'b00000000000001: check_status = ery_pkg::ST_BAD_BATCH;
      default: check_status = ery_pkg::ST_OK;
    endcase
  end

  // batch state
  // a failed fetch is taken as if its chain flag were set, so the rest of the host's batch is
  // aborted too and never lands on its own. The commands after a failing one are not checked
  // until the batch ends.
  assign chain_kept = s2_q.chain || s2_checks_q.bus_error;
  assign status = (batch_failed_q && !s2_checks_q.bus_error) ? ery_pkg::ST_BATCH_ABORTED
      : check_status;
  assign passed = (status == ery_pkg::ST_OK);
  assign issues = passed && s2_q.issues_token;
  assign held = passed && chain_kept;
  assign batch_open = (batch_tokens_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      batch_tokens_q <= '0;
      batch_failed_q <= 1'b0;
    end else if (s3_load) begin
      batch_tokens_q <= held ? batch_tokens_q + BATCH_W'(issues) : '0;
      batch_failed_q <= !passed && chain_kept;
    end
  end

  // codewords
  ery_secded_enc #(
      .DATA_W(ery_pkg::NODE_W)
  ) u_node_enc (
      .data    (s2_q.payload[ery_pkg::NODE_W-1:0]),
      .codeword(node_codeword)
  );

  ery_secded_enc #(
      .DATA_W(ery_pkg::RULE_W)
  ) u_rule_enc (
      .data    (s2_q.payload[ery_pkg::RULE_W-1:0]),
      .codeword(rule_codeword)
  );

  always_comb begin
    ovf_check = '0;
    for (int unsigned part = 0; part < OVF_PARTS; part++) begin
      ovf_check ^= s2_part_check_q[part];
    end
  end

  // map, fence, read and flush tokens carry their field as it is, with no check bits
  assign s2_codeword = s2_q.node_write ? CW_W'(node_codeword)
      : s2_q.slot_write ? CW_W'(rule_codeword)
      : s2_q.pair ? {ovf_check, s2_q.payload} : CW_W'(s2_q.payload);

  always_ff @(posedge clk) begin
    if (s3_load) begin
      s3_q <= '{
          index: s2_q.index,
          cmd_id: s2_checks_q.bus_error ? '0 : s2_q.cmd_id,
          opcode: s2_checks_q.bus_error ? '0 : s2_q.opcode[6:0],
          status: status,
          push: issues,
          commit: passed && !chain_kept && (issues || batch_open),
          rollback: !passed && batch_open,
          barrier: issues && s2_q.barrier,
          held: held,
          pair: s2_q.pair,
          read: s2_q.read,
          token_op: s2_q.token_op,
          tree: s2_q.tree,
          level: s2_q.level,
          row: s2_q.row,
          slot: s2_q.slot,
          lane: s2_q.lane,
          read_addr: s2_q.read_addr,
          inject_count: s2_q.inject_count,
          inject_pos0: s2_q.inject_pos0,
          inject_pos1: s2_q.inject_pos1,
          codeword: s2_codeword
      };
    end
  end

  // token, mask, read request and completion record
  ery_cmd_token #(
      .CFG      (CFG),
      .encoded_t(encoded_t)
  ) u_token (
      .clk           (clk),
      .rst_n         (rst_n),
      .enc_valid     (s3_valid_q),
      .enc_ready     (s4_ready),
      .enc           (s3_q),
      .barrier_done  (barrier_done),
      .tok_push      (tok_push),
      .tok_token     (tok_token),
      .tok_space     (tok_space),
      .tok_commit    (tok_commit),
      .tok_rollback  (tok_rollback),
      .mask_push     (mask_push),
      .mask_data     (mask_data),
      .mask_space    (mask_space),
      .read_req_valid(read_req_valid),
      .read_req_ready(read_req_ready),
      .read_req      (read_req),
      .cpl_valid     (cpl_valid),
      .cpl_ready     (cpl_ready),
      .cpl_data      (cpl_data),
      .busy          (token_busy)
  );

  assign idle = !s1_valid_q && !first_valid_q && !s2_valid_q && !s3_valid_q && !token_busy;

  logic unused_codeword;
  assign unused_codeword = ^{part_codeword, s2_q.opcode[7]};

`ifndef SYNTHESIS
  logic [2:0] in_flight_q;
  logic [2:0] stage_entries;

  // ring entries held in the stages, two for a stage that holds an overflow write
  assign stage_entries = 3'(s1_valid_q) + 3'(first_valid_q)
      + (s2_valid_q ? 3'd1 + 3'(s2_q.pair) : 3'd0)
      + (s3_valid_q ? 3'd1 + 3'(s3_q.pair) : 3'd0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + 3'(cmd_valid && cmd_ready)
          - ((s3_valid_q && s4_ready) ? 3'd1 + 3'(s3_q.pair) : 3'd0);
    end
  end

  // every accepted entry is counted in a stage until the token stage takes it
  nothing_lost :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight_q == stage_entries);

  s1_held :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid_q && !s1_advance |=> $stable(
      {s1_valid_q, checked, s1_bus_error}
  ));

  first_held :
  assert property (@(posedge clk) disable iff (!rst_n) first_valid_q && !s2_load |=> $stable(
      {first_valid_q, first_q, first_checks_q}
  ));

  first_is_overflow_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_valid_q |-> first_q.opcode == ery_pkg::OP_OVF_WR && !first_checks_q.bus_error);

  s2_held :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid_q && !s3_ready |=> $stable(
      {s2_valid_q, s2_q, s2_checks_q, s2_part_check_q}
  ));

  s3_held :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid_q && !s4_ready |=> $stable(
      {s3_valid_q, s3_q}
  ));

  batch_within_largest :
  assert property (@(posedge clk) disable iff (!rst_n) batch_tokens_q <= BATCH_FULL);
`endif

endmodule
