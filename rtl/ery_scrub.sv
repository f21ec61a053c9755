module ery_scrub #(
    parameter ery_pkg::ery_cfg_t CFG = ery_pkg::CFG_FULL,
    parameter int unsigned LANE = 0,
    parameter type slot_t = ery_pkg::slot_t,
    parameter type scrub_check_t = ery_pkg::scrub_check_t,
    parameter type ovf_check_t = ery_pkg::ovf_check_t,
    localparam int unsigned STAGES = CFG.levels + 2
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic               [              31:0] scrub_period,
    input  logic                                    scrub_walk,
    input  logic                                    init_done,
    output logic                                    scrub_valid,
    output logic                                    scrub_urgent,
    output slot_t                                   scrub_slot,
    input  logic                                    scrub_ready,
    input  slot_t                                   admit_slot_i,
    input  scrub_check_t                            check_i     [CFG.trees][STAGES],
    input  ovf_check_t                              ovf_check_i,
    input  slot_t                                   end_slot_i,
    input  logic                                    hint_valid,
    input  logic               [ery_pkg::ROW_W-1:0] hint_row,
    output logic                                    event_valid,
    output ery_pkg::elog_loc_t                      event_loc,
    output logic                                    corrected
);

  localparam int unsigned TREES = CFG.trees;
  localparam int unsigned SLOTS = ery_pkg::LEAF_SLOTS_C;
  localparam int unsigned ROW_W = ery_pkg::ROW_W;
  localparam int unsigned NODE_W = ery_pkg::NODE_W;
  localparam int unsigned RULE_W = ery_pkg::RULE_W;
  localparam int unsigned NODE_CW_W = ery_pkg::NODE_CW_W;
  localparam int unsigned RULE_CW_W = ery_pkg::RULE_CW_W;
  localparam int unsigned LAST_LEVEL_ROWS = ery_pkg::level_rows(CFG, CFG.levels);
  localparam int unsigned NODE_ROWS_MAX =
      (LAST_LEVEL_ROWS > CFG.level_rows_max) ? CFG.level_rows_max : LAST_LEVEL_ROWS;
  localparam int unsigned TABLE_ROWS =
      (CFG.leaf_rows > NODE_ROWS_MAX) ? CFG.leaf_rows : NODE_ROWS_MAX;
  localparam int unsigned ROWS = (CFG.ovf_entries > TABLE_ROWS) ? CFG.ovf_entries : TABLE_ROWS;
  localparam logic [ROW_W-1:0] ROW_LAST = ROW_W'(ROWS - 1);
  localparam int unsigned GROUPS = STAGES * TREES;
  localparam int unsigned ERRORS = GROUPS * SLOTS;

  if (ROWS > (1 << ROW_W) || TREES > ery_pkg::MAX_TREES_C) begin : g_bad_config
    $error("ery_scrub: %0d rows or %0d trees outside the slot format", ROWS, TREES);
  end

  typedef enum logic [2:0] {
    SCRUB_IDLE,
    SCRUB_READ_REQ,
    SCRUB_READ,
    SCRUB_DECODE,
    SCRUB_ENCODE,
    SCRUB_WRITE_REQ,
    SCRUB_WRITE
  } scrub_state_e;

  scrub_state_e                              state_q;
  logic                                      transfer;
  logic                                      read_sent;
  logic                                      write_sent;

  logic               [                31:0] elapsed_q;
  logic               [                31:0] waited_q;
  logic                                      due_q;
  logic                                      overdue_q;

  logic               [           ROW_W-1:0] row_q;
  logic               [           ROW_W-1:0] next_row_q;
  logic                                      hint_pending_q;
  logic               [           ROW_W-1:0] hint_row_q;
  logic                                      hint_read_q;
  logic                                      hint_take;
  logic                                      hint_switch;
  logic               [           ROW_W-1:0] read_row;

  logic                                      row_hit;
  logic                                      cancel_q;
  logic                                      cancel_now;
  logic                                      window_open;

  ery_pkg::scrub_rd_t                        read_out;
  ery_pkg::scrub_rd_t                        read_end;
  logic                                      read_done;
  logic                                      write_done;
  logic                                      fix_leaf;
  ery_pkg::scrub_rd_t                        fix_q;

  logic               [          RULE_W-1:0] rule_data;
  logic               [   ery_pkg::RULE_R:0] rule_syndrome;
  logic               [   ery_pkg::NODE_R:0] node_syndrome;
  logic               [                 2:0] rule_err;
  logic               [                 2:0] node_err;
  logic               [          NODE_W-1:0] node_data;
  logic               [          RULE_W-1:0] fixed_data_q;
  logic               [       RULE_CW_W-1:0] rule_codeword;
  logic               [       NODE_CW_W-1:0] node_codeword;
  logic               [       RULE_CW_W-1:0] fixed_codeword_q;
  ery_pkg::token_t                           write_token;

  logic               [          ERRORS-1:0] pending_q;
  logic               [          ERRORS-1:0] uncorrectable_q;
  logic               [          ERRORS-1:0] reported;
  logic               [          ERRORS-1:0] reported_uncorrectable;
  logic                                      any_pending;
  logic                                      tree_drain;
  logic               [          ERRORS-1:0] pending_next;
  logic               [          ERRORS-1:0] taken;
  logic               [          GROUPS-1:0] group_any_q;
  logic               [          GROUPS-1:0] group_any_next;
  logic               [          GROUPS-1:0] group_first;
  logic                                      group_load;
  logic               [           SLOTS-1:0] load_bits;
  logic               [           SLOTS-1:0] load_uncorrectable;
  logic               [ery_pkg::LEVEL_W-1:0] load_level;
  logic               [ ery_pkg::TREE_W-1:0] load_tree;
  logic               [           SLOTS-1:0] drain_bits_q;
  logic               [           SLOTS-1:0] drain_uncorrectable_q;
  logic               [ery_pkg::LEVEL_W-1:0] drain_level_q;
  logic               [ ery_pkg::TREE_W-1:0] drain_tree_q;
  logic               [           SLOTS-1:0] drain_slot;
  logic               [           SLOTS-1:0] drain_left;
  logic                                      drain_emit;
  ery_pkg::elog_loc_t                        drain_loc;
  ery_pkg::elog_loc_t                        ovf_loc;

  logic                                      ovf_wait_q;
  logic                                      ovf_pending_q;
  logic                                      ovf_uncorrectable_q;

  // error position in the pending vectors: stage, then tree, then slot
  function automatic int unsigned error_index(int unsigned stage, int unsigned tree,
                                              int unsigned slot);
    return (stage * TREES + tree) * SLOTS + slot;
  endfunction

  function automatic logic [GROUPS-1:0] group_flags(logic [ERRORS-1:0] bits);
    for (int unsigned group = 0; group < GROUPS; group++) begin
      group_flags[group] = |bits[group*SLOTS+:SLOTS];
    end
  endfunction

  function automatic logic [ery_pkg::LEVEL_W-1:0] stage_level(int unsigned stage);
    return (stage == STAGES - 1) ? ery_pkg::ELOG_LEVEL_LEAF : ery_pkg::LEVEL_W'(stage);
  endfunction

  // pacing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elapsed_q <= '0;
      waited_q  <= '0;
      due_q     <= 1'b0;
      overdue_q <= 1'b0;
    end else begin
      if (read_sent && !hint_read_q) begin
        elapsed_q <= 32'd1;
      end else if (elapsed_q != '1) begin
        elapsed_q <= elapsed_q + 1'b1;
      end

      if (state_q != SCRUB_READ_REQ) begin
        waited_q <= '0;
      end else if (waited_q != '1) begin
        waited_q <= waited_q + 1'b1;
      end

      due_q     <= scrub_walk && (elapsed_q >= scrub_period);
      overdue_q <= (state_q == SCRUB_READ_REQ) && (waited_q >= scrub_period);
    end
  end

  // cancel window
  // any write aimed at the row index cancels, whatever its table, from the cycle after the scrub
  // read left admission up to the cycle in which the scrub write would leave it
  assign row_hit = ery_pkg::slot_writes_row(admit_slot_i, row_q);
  assign window_open = state_q inside {SCRUB_READ, SCRUB_DECODE, SCRUB_ENCODE, SCRUB_WRITE_REQ};
  assign cancel_now = cancel_q || (window_open && row_hit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_q <= 1'b0;
    end else if (read_sent) begin
      cancel_q <= 1'b0;
    end else if (window_open && row_hit) begin
      cancel_q <= 1'b1;
    end
  end

  // lookup hints
  // a key that met a correctable row names its index, which is scrubbed next, ahead of the walk and
  // whatever SCRUB_PERIOD holds, so that one upset in a row that every key reads does not fail the
  // lane's keys for a whole pass. a hint for the row of the scrub in progress is dropped.
  assign hint_take = hint_valid && !hint_pending_q
      && !((state_q != SCRUB_IDLE) && !(state_q == SCRUB_READ_REQ && !hint_read_q)
           && (hint_row == row_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hint_pending_q <= 1'b0;
    end else if (read_sent && hint_read_q) begin
      hint_pending_q <= 1'b0;
    end else if (hint_take) begin
      hint_pending_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (hint_take && !(read_sent && hint_read_q)) begin
      hint_row_q <= hint_row;
    end
  end

  // a hint takes over a walk read that still waits for its slot, which has sent nothing yet
  assign hint_switch = (state_q == SCRUB_READ_REQ) && !read_sent && !hint_read_q && hint_pending_q;

  // requests towards admission
  assign read_row = hint_read_q ? hint_row_q : next_row_q;
  assign read_out = '{
          found: 1'b0,
          tree: '0,
          level: '0,
          slot: '0,
          codeword: '0,
          row: read_row
      };

  assign write_token = '{
          op: fix_leaf ? ery_pkg::TOK_SLOT_WR : ery_pkg::TOK_NODE_WR,
          tree: fix_q.tree,
          level: fix_leaf ? '0 : fix_q.level,
          row: row_q,
          slot: fix_leaf ? fix_q.slot : '0,
          data: fixed_codeword_q,
          cpl_tag: '0,
          last: 1'b1,
          batch_len: '0
      };

  always_comb begin
    scrub_valid  = 1'b0;
    scrub_urgent = 1'b0;
    scrub_slot   = ery_pkg::make_scrub_rd_slot(read_out);
    if (state_q == SCRUB_READ_REQ) begin
      scrub_valid  = hint_read_q || scrub_walk;
      scrub_urgent = hint_read_q || overdue_q;
    end else if (state_q == SCRUB_WRITE_REQ) begin
      // the write is offered until sent or cancelled. admission itself holds it back behind a token
      // that writes its row, so that the request reaches admission from registers and not through the
      // cancel compare here
      scrub_valid  = 1'b1;
      scrub_urgent = 1'b1;
      scrub_slot   = ery_pkg::make_scrub_wr_slot(write_token);
    end
  end

  assign transfer   = scrub_valid && scrub_ready;
  assign read_sent  = transfer && (state_q == SCRUB_READ_REQ);
  assign write_sent = transfer && (state_q == SCRUB_WRITE_REQ);

  // end of the lane
  assign read_end   = ery_pkg::slot_scrub_rd(end_slot_i);
  assign read_done  = (state_q == SCRUB_READ) && (end_slot_i.kind == ery_pkg::SLOT_SCRUB_RD);
  assign write_done = (state_q == SCRUB_WRITE) && (end_slot_i.kind == ery_pkg::SLOT_SCRUB_WR);

  always_ff @(posedge clk) begin
    if (read_done) begin
      fix_q <= read_end;
    end
  end

  // correction
  // the codeword is decoded and encoded again, so a flipped check bit is rewritten as well
  assign fix_leaf = (fix_q.level == ery_pkg::ELOG_LEVEL_LEAF);

  ery_secded_dec #(
      .DATA_W(RULE_W)
  ) u_rule_dec (
      .codeword  (fix_q.codeword),
      .data      (rule_data),
      .syndrome  (rule_syndrome),
      .err_any   (rule_err[0]),
      .err_single(rule_err[1]),
      .err_double(rule_err[2])
  );

  ery_secded_dec #(
      .DATA_W(NODE_W)
  ) u_node_dec (
      .codeword  (fix_q.codeword[NODE_CW_W-1:0]),
      .data      (node_data),
      .syndrome  (node_syndrome),
      .err_any   (node_err[0]),
      .err_single(node_err[1]),
      .err_double(node_err[2])
  );

  always_ff @(posedge clk) begin
    if (state_q == SCRUB_DECODE) begin
      fixed_data_q <= fix_leaf ? rule_data : RULE_W'(node_data);
    end
  end

  ery_secded_enc #(
      .DATA_W(RULE_W)
  ) u_rule_enc (
      .data    (fixed_data_q),
      .codeword(rule_codeword)
  );

  ery_secded_enc #(
      .DATA_W(NODE_W)
  ) u_node_enc (
      .data    (fixed_data_q[NODE_W-1:0]),
      .codeword(node_codeword)
  );

  always_ff @(posedge clk) begin
    if (state_q == SCRUB_ENCODE) begin
      fixed_codeword_q <= fix_leaf ? rule_codeword : RULE_CW_W'(node_codeword);
    end
  end

  // sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SCRUB_IDLE;
      row_q <= '0;
      next_row_q <= '0;
      hint_read_q <= 1'b0;
      corrected <= 1'b0;
    end else begin
      corrected <= write_done || (ovf_check_i.valid && ovf_check_i.corrected);
      unique case (state_q)
        SCRUB_IDLE: begin
          if (init_done && !any_pending && (hint_pending_q || due_q)) begin
            state_q <= SCRUB_READ_REQ;
            hint_read_q <= hint_pending_q;
          end
        end
        SCRUB_READ_REQ: begin
          if (read_sent) begin
            state_q <= SCRUB_READ;
            row_q   <= read_row;
            if (!hint_read_q) begin
              next_row_q <= (next_row_q == ROW_LAST) ? '0 : next_row_q + 1'b1;
            end
          end else if (hint_switch) begin
            hint_read_q <= 1'b1;
          end else if (!hint_read_q && !scrub_walk) begin
            state_q <= SCRUB_IDLE;
          end
        end
        SCRUB_READ: begin
          if (read_done) begin
            state_q <= (read_end.found && !cancel_now) ? SCRUB_DECODE : SCRUB_IDLE;
          end
        end
        SCRUB_DECODE: begin
          state_q <= cancel_now ? SCRUB_IDLE : SCRUB_ENCODE;
        end
        SCRUB_ENCODE: begin
          state_q <= cancel_now ? SCRUB_IDLE : SCRUB_WRITE_REQ;
        end
        SCRUB_WRITE_REQ: begin
          if (write_sent) begin
            state_q <= SCRUB_WRITE;
          end else if (cancel_now) begin
            state_q <= SCRUB_IDLE;
          end
        end
        SCRUB_WRITE: begin
          if (write_done) begin
            state_q <= SCRUB_IDLE;
          end
        end
        default: state_q <= SCRUB_IDLE;
      endcase
    end
  end

  // error reports
  // one scrub read is in the lane at a time and each stage reports once, so the reports of a read
  // gather in one vector that drains one event per cycle before the next read is sent
  always_comb begin
    reported = '0;
    reported_uncorrectable = '0;
    for (int unsigned stage = 0; stage < STAGES; stage++) begin
      for (int unsigned tree = 0; tree < TREES; tree++) begin
        for (int unsigned slot = 0; slot < SLOTS; slot++) begin
          if (check_i[tree][stage].valid) begin
            reported[error_index(stage, tree, slot)] = check_i[tree][stage].single[slot] ||
                check_i[tree][stage].uncorrectable[slot];
            reported_uncorrectable[error_index(stage, tree, slot)] =
                check_i[tree][stage].uncorrectable[slot];
          end
        end
      end
    end
  end

  // overflow report
  // the overflow entry is checked beside the table and reports after the root has, so the tree
  // events of the read wait for it, which keeps the overflow event first in the log
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovf_wait_q <= 1'b0;
      ovf_pending_q <= 1'b0;
      ovf_uncorrectable_q <= 1'b0;
    end else begin
      if (read_sent) begin
        ovf_wait_q <= 1'b1;
      end else if (ovf_check_i.valid) begin
        ovf_wait_q <= 1'b0;
      end

      if (ovf_check_i.valid) begin
        ovf_pending_q <= ovf_check_i.single || ovf_check_i.uncorrectable;
        ovf_uncorrectable_q <= ovf_check_i.uncorrectable;
      end else begin
        ovf_pending_q <= 1'b0;
      end
    end
  end

  assign ovf_loc = '{
          row: 16'(row_q),
          zero: 1'b0,
          slot: '0,
          level: ery_pkg::ELOG_LEVEL_OVERFLOW,
          tree: '0,
          lane: 1'(LANE),
          uncorrectable: ovf_uncorrectable_q,
          source: ery_pkg::ELOG_SCRUB
      };

  assign tree_drain = !ovf_wait_q && !ovf_pending_q;
  assign any_pending = (|group_any_q) || (|drain_bits_q) || ovf_wait_q || ovf_pending_q;

  // drain in two levels
  // the first pending group (stage and tree) is found from registered flags and moved whole into the
  // drain register, which gives one event per cycle. the next group is moved in the cycle in which
  // the last event of the drain register leaves, so groups follow each other without a gap.
  always_comb begin
    drain_slot = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (drain_bits_q[slot]) begin
        drain_slot = '0;
        drain_slot[slot] = 1'b1;
      end
    end
  end

  assign drain_emit = tree_drain && (|drain_bits_q);
  assign drain_left = drain_emit ? (drain_bits_q & ~drain_slot) : drain_bits_q;
  assign group_load = tree_drain && (|group_any_q) && !(|drain_left);

  always_comb begin
    group_first = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (group_any_q[group]) begin
        group_first = '0;
        group_first[group] = 1'b1;
      end
    end
  end

  always_comb begin
    load_bits = '0;
    load_uncorrectable = '0;
    load_level = '0;
    load_tree = '0;
    for (int unsigned stage = 0; stage < STAGES; stage++) begin
      for (int unsigned tree = 0; tree < TREES; tree++) begin
        if (group_first[stage*TREES+tree]) begin
          load_bits |= pending_q[error_index(stage, tree, 0)+:SLOTS];
          load_uncorrectable |= uncorrectable_q[error_index(stage, tree, 0)+:SLOTS];
          load_level |= stage_level(stage);
          load_tree |= ery_pkg::TREE_W'(tree);
        end
      end
    end
  end

  always_comb begin
    taken = '0;
    for (int unsigned group = 0; group < GROUPS; group++) begin
      taken[group*SLOTS+:SLOTS] = {SLOTS{group_load && group_first[group]}};
    end
    pending_next   = (pending_q & ~taken) | reported;
    group_any_next = group_flags(pending_next);
  end

  always_comb begin
    drain_loc = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (drain_slot[slot]) begin
        drain_loc.slot |= ery_pkg::SLOT_W'(slot);
      end
    end
    drain_loc.uncorrectable = |(drain_uncorrectable_q & drain_slot);
    drain_loc.tree = drain_tree_q;
    drain_loc.level = drain_level_q;
    drain_loc.source = ery_pkg::ELOG_SCRUB;
    drain_loc.lane = 1'(LANE);
    drain_loc.row = 16'(row_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      uncorrectable_q <= '0;
      group_any_q <= '0;
      drain_bits_q <= '0;
      event_valid <= 1'b0;
    end else begin
      pending_q <= pending_next;
      uncorrectable_q <= (uncorrectable_q & ~taken) | reported_uncorrectable;
      group_any_q <= group_any_next;
      drain_bits_q <= group_load ? load_bits : drain_left;
      event_valid <= ovf_pending_q || drain_emit;
    end
  end

  always_ff @(posedge clk) begin
    if (group_load) begin
      drain_uncorrectable_q <= load_uncorrectable;
      drain_level_q <= load_level;
      drain_tree_q <= load_tree;
    end
  end

  always_ff @(posedge clk) begin
    if (ovf_pending_q) begin
      event_loc <= ovf_loc;
    end else if (drain_emit) begin
      event_loc <= drain_loc;
    end
  end

  logic unused_scrub;
  assign unused_scrub = ^{
    fix_q.found,
    fix_q.row,
    rule_syndrome,
    node_syndrome,
    rule_err,
    node_err,
    read_end.row,
    admit_slot_i.payload,
    end_slot_i.payload
  };

`ifndef SYNTHESIS
  reports_only_while_reading :
  assert property (@(posedge clk) disable iff (!rst_n) (|reported) |-> state_q == SCRUB_READ);

  overflow_reports_once_per_read :
  assert property (@(posedge clk) disable iff (!rst_n) ovf_check_i.valid |-> ovf_wait_q);

  overflow_and_tree_corrections_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      ovf_check_i.valid && ovf_check_i.corrected |-> !write_done);

  report_never_repeats :
  assert property (@(posedge clk) disable iff (!rst_n) !(|(reported & pending_q)));

  group_flags_follow_pending :
  assert property (@(posedge clk) disable iff (!rst_n) group_any_q == group_flags(pending_q));

  drain_before_next_group :
  assert property (@(posedge clk) disable iff (!rst_n) group_load |-> !(|drain_left));

  read_only_when_drained :
  assert property (@(posedge clk) disable iff (!rst_n) read_sent |-> !any_pending);

  own_slots_only_when_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      admit_slot_i.kind == ery_pkg::SLOT_SCRUB_RD |-> $past(
      read_sent
  ));

  walk_flag_follows_period :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_walk == (scrub_period != '0));

  write_not_behind_its_row :
  assert property (@(posedge clk) disable iff (!rst_n) write_sent |-> !cancel_now);

  write_request_not_cancelled :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == SCRUB_WRITE_REQ |-> !cancel_q);

  write_only_when_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      admit_slot_i.kind == ery_pkg::SLOT_SCRUB_WR |-> $past(
      write_sent
  ));

  read_returns_its_row :
  assert property (@(posedge clk) disable iff (!rst_n) read_done |-> read_end.row == row_q);

  write_carries_single_error_fix :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_done && read_end.found |-> read_end.level <= ery_pkg::LEVEL_W'(CFG.levels)
          || read_end.level == ery_pkg::ELOG_LEVEL_LEAF);

  request_stable_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_valid && !scrub_ready && state_q == SCRUB_READ_REQ && !hint_switch
          |=> (scrub_period == '0 && !hint_read_q) || (scrub_valid && $stable(
      scrub_slot
  )));
`endif

endmodule
