module ery_merge #(
    parameter ery_pkg::ery_cfg_t CFG = ery_pkg::CFG_FULL,
    parameter int unsigned LANE = 0,
    parameter type slot_t = ery_pkg::slot_t,
    parameter type tree_res_t = ery_pkg::tree_res_t,
    parameter type result_t = ery_pkg::result_t,
    parameter type stats_op_t = ery_pkg::stats_op_t,
    parameter type elog_loc_t = ery_pkg::elog_loc_t
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  slot_t                                            slot_i,
    input  tree_res_t             [           CFG.trees-1:0] tree_res_i,
    input  tree_res_t                                        ovf_res_i,
    output logic                                             m_res_tvalid,
    input  logic                                             m_res_tready,
    output result_t                                          m_res_tdata,
    output logic                                             res_credit_return,
    output logic                                             release_valid,
    output ery_pkg::token_exit_t                             release_o,
    output logic                                             read_exit_valid,
    output ery_pkg::token_exit_t                             read_exit_o,
    output logic                  [ery_pkg::MAX_TREES_C-1:0] live_mask_o,
    output ery_pkg::lane_events_t                            events_o,
    output stats_op_t                                        stats_op_o,
    output logic                                             lookup_event_valid,
    output elog_loc_t                                        lookup_event_loc
);

  localparam int unsigned TREES = CFG.trees;
  localparam int unsigned FLOW_W = ery_pkg::FLOW_W;
  localparam int unsigned TAG_W = ery_pkg::TAG_W;
  localparam int unsigned STAMP_W = ery_pkg::STAMP_W;
  localparam int unsigned CPL_TAG_W = ery_pkg::CPL_TAG_W;
  localparam int unsigned MAX_TREES_C = ery_pkg::MAX_TREES_C;
  localparam int unsigned CREDITS = ery_pkg::result_credits(CFG);
  localparam int unsigned QUEUE_DEPTH = CREDITS - 1;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned AHEAD_W = $clog2(CREDITS + 1);
  localparam int unsigned LEN_W = ery_pkg::LEN_W;
  localparam int unsigned TREE_W = ery_pkg::TREE_W;

  if (TREES < 1 || TREES > MAX_TREES_C || CREDITS < 2) begin : g_bad_config
    $error(
        "ery_merge: %0d trees or %0d result credits outside the supported range", TREES, CREDITS
    );
  end

  ery_pkg::token_t                           token;
  ery_pkg::key_slot_t                        key_slot;
  logic                                      is_key;
  logic                                      is_token;
  logic                                      map_write;
  logic                                      barrier;
  logic                                      is_flush;
  logic                                      is_read;
  logic                                      read_here;
  logic                                      counter_read;
  ery_pkg::read_arg_t                        read_arg;
  logic                                      unused_fields;
  logic                  [  MAX_TREES_C-1:0] live_mask_q;

  logic                  [        TREES-1:0] live;
  logic                  [        TREES-1:0] tree_hit;
  logic                  [        TREES-1:0] tree_conflict;
  logic                  [        TREES-1:0] tree_ecc;
  logic                  [        TREES-1:0] tree_read_here;

  logic                                      gather_key_q;
  logic                                      gather_token_q;
  logic                  [        TAG_W-1:0] gather_tag_q;
  logic                  [      STAMP_W-1:0] gather_stamp_q;
  logic                  [        TREES-1:0] gather_hit_q;
  logic                  [       FLOW_W-1:0] gather_flow_q         [TREES];
  logic                                      gather_ovf_hit_q;
  logic                  [       FLOW_W-1:0] gather_ovf_flow_q;
  logic                                      gather_conflict_q;
  logic                                      gather_ecc_q;
  logic                                      gather_ovf_ecc_q;
  logic                                      gather_flush_q;
  logic                                      gather_counter_read_q;
  logic                  [        LEN_W-1:0] gather_length_q;
  logic                  [       FLOW_W-1:0] gather_token_flow_q;
  logic                  [    CPL_TAG_W-1:0] gather_cpl_tag_q;
  logic                  [       TREE_W-1:0] first_error_tree;
  tree_res_t                                 first_error;
  elog_loc_t                                 first_error_loc;
  elog_loc_t                                 ovf_error_loc;
  elog_loc_t                                 gather_error_loc_q;

  logic                  [       FLOW_W-1:0] first_flow;
  logic                  [        TREES-1:0] flow_differs;
  logic                                      ovf_flow_differs;
  ery_pkg::res_status_e                      class_status;
  ery_pkg::res_cause_e                       class_cause;

  logic                                      class_key_q;
  logic                                      class_token_q;
  logic                  [        TAG_W-1:0] class_tag_q;
  logic                  [      STAMP_W-1:0] class_stamp_q;
  ery_pkg::res_status_e                      class_status_q;
  ery_pkg::res_cause_e                       class_cause_q;
  logic                  [       FLOW_W-1:0] class_flow_q;
  logic                                      class_flush_q;
  logic                                      class_counter_read_q;
  logic                  [        LEN_W-1:0] class_length_q;
  logic                  [       FLOW_W-1:0] class_token_flow_q;
  logic                  [    CPL_TAG_W-1:0] class_cpl_tag_q;
  logic                                      stats_valid_q;
  logic                                      stats_flush_q;
  logic                                      stats_read_q;
  logic                  [    CPL_TAG_W-1:0] stats_cpl_tag_q;
  logic                  [       FLOW_W-1:0] stats_flow_q;
  logic                  [        LEN_W-1:0] stats_length_q;
  logic                                      lookup_event_q;
  elog_loc_t                                 lookup_loc_q;

  logic                                      format_valid_q;
  result_t                                   format_result_q;
  ery_pkg::lane_events_t                     events_q;

  logic                                      head_valid_q;
  result_t                                   head_q;
  logic                                      head_free;
  logic                                      queue_push;
  logic                                      queue_pop;
  logic                                      queue_full;
  logic                                      queue_empty;
  result_t                                   queue_data;
  logic                  [QUEUE_COUNT_W-1:0] queue_count;

  logic                  [      AHEAD_W-1:0] ahead_q;
  logic                  [      AHEAD_W-1:0] ahead_now;
  logic                                      barrier_open_q;
  logic                  [      AHEAD_W-1:0] barrier_wait_q;
  logic                                      barrier_last;
  ery_pkg::token_op_e                        barrier_op_q;
  logic                  [    CPL_TAG_W-1:0] barrier_tag_q;

  // slot decode
  assign token = ery_pkg::slot_token(slot_i);
  assign key_slot = ery_pkg::slot_key(slot_i);
  assign is_key = (slot_i.kind == ery_pkg::SLOT_KEY);
  assign is_token = (slot_i.kind == ery_pkg::SLOT_TOKEN);
  assign map_write = is_token && (token.op == ery_pkg::TOK_MAP_WR);
  assign barrier = is_token && (token.op inside {ery_pkg::TOK_FENCE, ery_pkg::TOK_FLUSH});
  assign is_flush = is_token && (token.op == ery_pkg::TOK_FLUSH);

  // a read names this lane by the flag that every tree carries from its root, because a capture on
  // the way replaces the read argument in the token's data
  assign read_arg = ery_pkg::token_read_arg(token);
  assign is_read = is_token && (token.op == ery_pkg::TOK_READ);
  assign read_here = is_read && tree_res_i[0].read_here;
  assign counter_read = read_here && (token.level == ery_pkg::READ_LEVEL_COUNTER);

  // token targets serve the tree stages
  assign unused_fields = ^{first_error.read_here, first_error.hit, first_error.flow,
                           first_error.conflict, first_error.ecc_err, key_slot.key, token.tree,
                           token.row, token.slot, token.last, token.batch_len, read_arg,
                           ovf_res_i.read_here, ovf_res_i.err_level, ovf_res_i.err_slot,
                           tree_read_here, key_slot.profile};

  // live mask
  // the mask is written as the token passes the merger input, so keys behind it see the new
  // mask and keys ahead of it the old one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_mask_q <= ery_pkg::live_mask_reset(CFG);
    end else if (map_write) begin
      live_mask_q <= token.data[MAX_TREES_C-1:0];
    end
  end

  assign live_mask_o = live_mask_q;

  // read exit
  // a read leaves as it reaches the merger, ahead of any result still queued. A tree-map read takes
  // the mask written by every tree-map token ahead of it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_exit_valid <= 1'b0;
    end else begin
      read_exit_valid <= read_here;
    end
  end

  always_ff @(posedge clk) begin
    if (read_here) begin
      read_exit_o.op <= ery_pkg::TOK_READ;
      read_exit_o.cpl_tag <= token.cpl_tag;
      if (token.level == ery_pkg::READ_LEVEL_MAP) begin
        read_exit_o.data <= ery_pkg::RULE_CW_W'(live_mask_q);
      end else begin
        read_exit_o.data <= token.data;
      end
    end
  end

  // gather
  assign live = live_mask_q[TREES-1:0];

  for (genvar tree = 0; tree < TREES; tree++) begin : g_gather
    assign tree_hit[tree] = live[tree] && tree_res_i[tree].hit;
    assign tree_conflict[tree] = live[tree] && tree_res_i[tree].conflict;
    assign tree_ecc[tree] = live[tree] && tree_res_i[tree].ecc_err;
    assign tree_read_here[tree] = tree_res_i[tree].read_here;
  end

  // first failing row of the key, in the lowest live tree with an error
  always_comb begin
    first_error_tree = '0;
    first_error = tree_res_i[0];
    for (int tree = TREES - 1; tree >= 0; tree--) begin
      if (tree_ecc[tree]) begin
        first_error_tree = TREE_W'(tree);
        first_error = tree_res_i[tree];
      end
    end
    first_error_loc = '{
        row: 16'(first_error.err_row),
        zero: 1'b0,
        slot: (first_error.err_level == ery_pkg::ELOG_LEVEL_LEAF) ? first_error.err_slot : '0,
        level: first_error.err_level,
        tree: first_error_tree,
        lane: 1'(LANE),
        uncorrectable: first_error.err_uncorrectable,
        source: ery_pkg::ELOG_LOOKUP
    };
  end

  // an overflow error is named only when no live tree has one
  assign ovf_error_loc = '{
          row: 16'(ovf_res_i.err_row),
          zero: 1'b0,
          slot: '0,
          level: ery_pkg::ELOG_LEVEL_OVERFLOW,
          tree: '0,
          lane: 1'(LANE),
          uncorrectable: ovf_res_i.err_uncorrectable,
          source: ery_pkg::ELOG_LOOKUP
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_key_q <= 1'b0;
      gather_token_q <= 1'b0;
      gather_flush_q <= 1'b0;
      gather_counter_read_q <= 1'b0;
    end else begin
      gather_key_q <= is_key;
      gather_token_q <= is_token;
      gather_flush_q <= is_flush;
      gather_counter_read_q <= counter_read;
    end
  end

  // a flush and a counter read both carry their flow in the low bits of the token's data
  always_ff @(posedge clk) begin
    gather_tag_q <= key_slot.tag;
    gather_stamp_q <= key_slot.stamp;
    gather_hit_q <= tree_hit;
    gather_ovf_hit_q <= ovf_res_i.hit;
    gather_ovf_flow_q <= ovf_res_i.flow;
    gather_conflict_q <= (|tree_conflict) || ovf_res_i.conflict;
    gather_ecc_q <= |tree_ecc;
    gather_ovf_ecc_q <= ovf_res_i.ecc_err;
    gather_length_q <= key_slot.length;
    gather_token_flow_q <= token.data[FLOW_W-1:0];
    gather_cpl_tag_q <= token.cpl_tag;
    gather_error_loc_q <= (|tree_ecc) ? first_error_loc : ovf_error_loc;
    for (int unsigned tree = 0; tree < TREES; tree++) begin
      gather_flow_q[tree] <= tree_res_i[tree].flow;
    end
  end

  // classify
  // the overflow hit ranks after every tree, so it sets the flow only when no live tree hits
  always_comb begin
    first_flow = gather_ovf_hit_q ? gather_ovf_flow_q : '0;
    for (int tree = TREES - 1; tree >= 0; tree--) begin
      if (gather_hit_q[tree]) begin
        first_flow = gather_flow_q[tree];
      end
    end
  end

  for (genvar tree = 0; tree < TREES; tree++) begin : g_compare
    assign flow_differs[tree] = gather_hit_q[tree] && (gather_flow_q[tree] != first_flow);
  end

  assign ovf_flow_differs = gather_ovf_hit_q && (gather_ovf_flow_q != first_flow);

  always_comb begin
    if (gather_ecc_q) begin
      class_status = ery_pkg::RES_ERROR;
      class_cause  = ery_pkg::CAUSE_ECC;
    end else if (gather_ovf_ecc_q) begin
      class_status = ery_pkg::RES_ERROR;
      class_cause  = ery_pkg::CAUSE_OVF_ECC;
    end else if (gather_conflict_q || (|flow_differs) || ovf_flow_differs) begin
      class_status = ery_pkg::RES_ERROR;
      class_cause  = ery_pkg::CAUSE_CONFLICT;
    end else if ((|gather_hit_q) || gather_ovf_hit_q) begin
      class_status = ery_pkg::RES_HIT;
      class_cause  = ery_pkg::CAUSE_NONE;
    end else begin
      class_status = ery_pkg::RES_MISS;
      class_cause  = ery_pkg::CAUSE_NONE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_key_q <= 1'b0;
      class_token_q <= 1'b0;
      class_flush_q <= 1'b0;
      class_counter_read_q <= 1'b0;
      lookup_event_q <= 1'b0;
    end else begin
      class_key_q <= gather_key_q;
      class_token_q <= gather_token_q;
      class_flush_q <= gather_flush_q;
      class_counter_read_q <= gather_counter_read_q;
      lookup_event_q <= gather_key_q && (gather_ecc_q || gather_ovf_ecc_q);
    end
  end

  always_ff @(posedge clk) begin
    lookup_loc_q <= gather_error_loc_q;
  end

  assign lookup_event_valid = lookup_event_q;
  assign lookup_event_loc   = lookup_loc_q;

  always_ff @(posedge clk) begin
    class_tag_q    <= gather_tag_q;
    class_stamp_q  <= gather_stamp_q;
    class_status_q <= class_status;
    class_cause_q  <= class_cause;
    class_flow_q   <= (class_status == ery_pkg::RES_HIT) ? first_flow : '0;
    class_length_q <= gather_length_q;
    class_token_flow_q <= gather_token_flow_q;
    class_cpl_tag_q <= gather_cpl_tag_q;
  end

  // format
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      format_valid_q <= 1'b0;
      events_q <= '0;
      stats_valid_q <= 1'b0;
      stats_flush_q <= 1'b0;
      stats_read_q <= 1'b0;
    end else begin
      format_valid_q <= class_key_q;
      events_q.key <= class_key_q;
      events_q.hit <= class_key_q && (class_status_q == ery_pkg::RES_HIT);
      events_q.miss <= class_key_q && (class_status_q == ery_pkg::RES_MISS);
      events_q.error <= class_key_q && (class_status_q == ery_pkg::RES_ERROR);
      events_q.token <= class_token_q;
      stats_valid_q <= (class_key_q && (class_status_q == ery_pkg::RES_HIT)) || class_flush_q ||
          class_counter_read_q;
      stats_flush_q <= class_flush_q;
      stats_read_q <= class_counter_read_q;
    end
  end

  always_ff @(posedge clk) begin
    stats_cpl_tag_q <= class_counter_read_q ? class_cpl_tag_q : '0;
    stats_flow_q <= (class_flush_q || class_counter_read_q) ? class_token_flow_q : class_flow_q;
    stats_length_q <= (class_flush_q || class_counter_read_q) ? '0 : class_length_q;
  end

  // the statistics operation leaves with the result, stats_delay() cycles after admission
  always_comb begin
    stats_op_o.valid = stats_valid_q;
    stats_op_o.flush = stats_flush_q;
    stats_op_o.read = stats_read_q;
    stats_op_o.cpl_tag = stats_cpl_tag_q;
    stats_op_o.flow = stats_flow_q;
    stats_op_o.length = stats_length_q;
  end

  always_ff @(posedge clk) begin
    format_result_q.stamp  <= class_stamp_q;
    format_result_q.tag    <= class_tag_q;
    format_result_q.flow   <= class_flow_q;
    format_result_q.zero   <= '0;
    format_result_q.cause  <= class_cause_q;
    format_result_q.status <= class_status_q;
  end

  assign events_o   = events_q;

  // result buffer
  // the queue holds one entry less than the credit count and the head register the last one.
  // a result bypasses the queue into a free head to keep the fixed latency.
  assign head_free  = !head_valid_q || m_res_tready;
  assign queue_pop  = head_free && !queue_empty;
  assign queue_push = format_valid_q && !(head_free && queue_empty);

  ery_fifo #(
      .T    (result_t),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (queue_push),
      .push_data(format_result_q),
      .full     (queue_full),
      .pop      (queue_pop),
      .pop_data (queue_data),
      .empty    (queue_empty),
      .count    (queue_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (head_free) begin
      head_valid_q <= !queue_empty || format_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (head_free) begin
      if (!queue_empty) begin
        head_q <= queue_data;
      end else if (format_valid_q) begin
        head_q <= format_result_q;
      end
    end
  end

  assign m_res_tvalid = head_valid_q;
  assign m_res_tdata = head_q;
  assign res_credit_return = head_valid_q && m_res_tready;

  // fence and flush release
  // ahead_q counts the keys that have passed the merger input and whose results are not yet
  // accepted, in the merger stages and the result buffer. A barrier takes that count, less an
  // acceptance in its own cycle, and is released once as many results have been accepted.
  assign ahead_now = ahead_q - AHEAD_W'(res_credit_return);
  assign barrier_last = barrier_open_q && res_credit_return && (barrier_wait_q == AHEAD_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_q <= '0;
    end else begin
      ahead_q <= ahead_now + AHEAD_W'(is_key);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      barrier_open_q <= 1'b0;
      barrier_wait_q <= '0;
      release_valid  <= 1'b0;
    end else begin
      release_valid <= (barrier && ahead_now == '0) || barrier_last;
      if (barrier) begin
        barrier_open_q <= (ahead_now != '0);
        barrier_wait_q <= ahead_now;
      end else if (barrier_open_q && res_credit_return) begin
        barrier_open_q <= !barrier_last;
        barrier_wait_q <= barrier_wait_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (barrier) begin
      barrier_op_q  <= token.op;
      barrier_tag_q <= token.cpl_tag;
    end
  end

  // the completion writer takes only the op and tag of a release
  assign release_o.op = barrier_op_q;
  assign release_o.cpl_tag = barrier_tag_q;
  assign release_o.data = '0;

`ifndef SYNTHESIS
  result_buffer_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> !queue_full);

  result_buffer_within_credits :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(queue_count) + 32'(head_valid_q) <= CREDITS);

  result_held_while_stalled :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_res_tvalid && !m_res_tready |=> m_res_tvalid && $stable(
      m_res_tdata
  ));

  release_only_for_fence_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> release_o.op inside {ery_pkg::TOK_FENCE, ery_pkg::TOK_FLUSH});

  one_barrier_open :
  assert property (@(posedge clk) disable iff (!rst_n) barrier |-> !barrier_open_q && !release_valid);

  ahead_matches_stages :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(ahead_q) == 32'(gather_key_q) + 32'(class_key_q) + 32'(format_valid_q)
          + 32'(queue_count) + 32'(head_valid_q));

  barrier_waits_within_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      barrier_open_q |-> barrier_wait_q != '0 && barrier_wait_q <= ahead_q);

  tree_results_only_for_keys :
  assert property (@(posedge clk) disable iff (!rst_n) (|tree_hit || |tree_ecc) |-> is_key);

  read_flag_in_every_tree :
  assert property (@(posedge clk) disable iff (!rst_n)
      tree_read_here == '0 || tree_read_here == '1);

  read_flag_only_for_reads :
  assert property (@(posedge clk) disable iff (!rst_n) tree_res_i[0].read_here |-> is_read);

  read_flag_matches_argument :
  assert property (@(posedge clk) disable iff (!rst_n)
      (is_read && token.level inside {ery_pkg::READ_LEVEL_COUNTER, ery_pkg::READ_LEVEL_MAP,
          ery_pkg::READ_LEVEL_OVERFLOW}) |-> read_here == (read_arg.lane == 1'(LANE)));

  stats_read_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      stats_op_o.read |-> stats_op_o.valid && !stats_op_o.flush);
`endif

endmodule
