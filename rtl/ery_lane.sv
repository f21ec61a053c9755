module ery_lane #(
    parameter ery_pkg::ery_cfg_t CFG = ery_pkg::CFG_FULL,
    parameter int unsigned LANE = 0,
    parameter type slot_t = ery_pkg::slot_t,
    parameter type result_t = ery_pkg::result_t
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  slot_t                                            slot_i,
    output logic                                             m_res_tvalid,
    input  logic                                             m_res_tready,
    output result_t                                          m_res_tdata,
    output logic                                             res_credit_return,
    output logic                                             release_valid,
    output ery_pkg::token_exit_t                             release_o,
    output logic                                             read_exit_valid,
    output ery_pkg::token_exit_t                             read_exit_o,
    input  logic                                             ovf_mask_valid,
    input  logic                  [      ery_pkg::KEY_W-1:0] ovf_mask,
    output logic                                             ovf_mask_pop,
    output logic                                             ovf_read_valid,
    output ery_pkg::ovf_read_t                               ovf_read_o,
    output logic                  [ery_pkg::MAX_TREES_C-1:0] live_mask_o,
    output ery_pkg::lane_events_t                            events_o,
    input  logic                  [                    31:0] scrub_period,
    input  logic                                             scrub_walk,
    input  logic                                             init_done,
    output logic                                             scrub_valid,
    output logic                                             scrub_urgent,
    output slot_t                                            scrub_slot,
    input  logic                                             scrub_ready,
    output logic                                             scrub_event_valid,
    output ery_pkg::elog_loc_t                               scrub_event_loc,
    output logic                                             scrub_corrected,
    output ery_pkg::stats_op_t                               stats_op_o,
    output logic                                             lookup_event_valid,
    output ery_pkg::elog_loc_t                               lookup_event_loc
);

  localparam int unsigned STAGES = CFG.levels + 2;
  localparam int unsigned TREE_CYCLES = 2 + 3 * CFG.levels + 4;
  localparam int unsigned TREE_INDEX_W = ery_pkg::clog2_min1(CFG.trees);

  // a tree stage writes or starts its read in its first cycle and selects the key's field in
  // its second, while the root does both in its first
  function automatic int unsigned read_position(int unsigned stage);
    return (stage == 0) ? 0 : 3 * stage - 1;
  endfunction

  function automatic int unsigned key_position(int unsigned stage);
    return 3 * stage;
  endfunction

  // a stage reports its scrub check one cycle after its read at the root, two at the levels and
  // three at the leaf, where the choice of slot waits for the full syndrome
  function automatic int unsigned check_position(int unsigned stage);
    if (stage == 0) return 1;
    if (stage == STAGES - 1) return read_position(stage) + 3;
    return read_position(stage) + 2;
  endfunction

  function automatic int check_stage(int unsigned position);
    int found;
    found = -1;
    for (int unsigned stage = 0; stage < STAGES; stage++) begin
      if (check_position(stage) == position) found = int'(stage);
    end
    return found;
  endfunction

  function automatic logic [ery_pkg::LEVEL_W-1:0] stage_level(int unsigned stage);
    return (stage == STAGES - 1) ? ery_pkg::ELOG_LEVEL_LEAF : ery_pkg::LEVEL_W'(stage);
  endfunction

  if (ery_pkg::SCRUB_RD_W > ery_pkg::PAYLOAD_W || check_position(
          STAGES - 1
      ) >= TREE_CYCLES) begin : g_bad_scrub
    $error("ery_lane: the scrub read does not fit the slot or its leaf check comes too late");
  end

  slot_t slot_pipe[TREE_CYCLES+1];
  ery_pkg::slot_kind_e kind_q[TREE_CYCLES];
  logic [ery_pkg::PAYLOAD_W-1:0] payload_q[TREE_CYCLES];

  logic [ery_pkg::PAYLOAD_W-1:0] payload_in[TREE_CYCLES];

  slot_t stage_slot[STAGES];
  ery_pkg::key_t stage_key[STAGES];
  logic [ery_pkg::PROFILE_W-1:0] stage_profile[STAGES];
  ery_pkg::tree_res_t [CFG.trees-1:0] tree_res;
  ery_pkg::scrub_check_t tree_check[CFG.trees][STAGES];
  ery_pkg::read_capture_t tree_capture[CFG.trees][STAGES];
  ery_pkg::tree_res_t ovf_res;
  ery_pkg::ovf_check_t ovf_check;

  // slot chain
  // only the kind is reset, because nothing reads the payload of a bubble
  assign slot_pipe[0] = slot_i;

  for (genvar position = 0; position < TREE_CYCLES; position++) begin : g_slot_chain
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        kind_q[position] <= ery_pkg::SLOT_BUBBLE;
      end else begin
        kind_q[position] <= slot_pipe[position].kind;
      end
    end

    always_ff @(posedge clk) begin
      payload_q[position] <= payload_in[position];
    end

    assign slot_pipe[position+1].kind = kind_q[position];
    assign slot_pipe[position+1].payload = payload_q[position];
  end

  // scrub carry and read capture
  // a scrub read picks up the first correctable row at each stage's check, the lowest tree first,
  // unless an earlier stage has already filled it. A read token takes the codeword of the one stage
  // that captured for it in place of its data.
  for (genvar position = 0; position < TREE_CYCLES; position++) begin : g_scrub_carry
    localparam int STAGE_AT = check_stage(position);

    if (STAGE_AT < 0) begin : g_pass
      assign payload_in[position] = slot_pipe[position].payload;
    end else begin : g_check
      ery_pkg::scrub_rd_t carried;
      ery_pkg::scrub_rd_t filled;
      ery_pkg::token_t read_token;
      logic [ery_pkg::PAYLOAD_W-1:0] passed;
      logic [CFG.trees-1:0] captured;
      logic [ery_pkg::RULE_CW_W-1:0] captured_codeword;
      logic scrub_open;
      logic fill;
      logic [CFG.trees-1:0] fixes;
      logic [CFG.trees-1:0] first_fix;
      logic [TREE_INDEX_W-1:0] first_tree;
      logic [ery_pkg::SLOT_W-1:0] first_slot;
      logic [ery_pkg::RULE_CW_W-1:0] first_codeword;

      assign carried = ery_pkg::slot_scrub_rd(slot_pipe[position]);
      assign scrub_open = (slot_pipe[position].kind == ery_pkg::SLOT_SCRUB_RD) && !carried.found;

      for (genvar tree = 0; tree < CFG.trees; tree++) begin : g_fixes
        assign fixes[tree] = tree_check[tree][STAGE_AT].fix;
      end

      // lowest tree with a fix, as a one-hot and-or select. The fix flags arrive late from the
      // tree boundary, so they only steer the select and the last multiplexer into the payload.
      always_comb begin
        for (int tree = 0; tree < CFG.trees; tree++) begin
          first_fix[tree] = fixes[tree];
          for (int lower = 0; lower < tree; lower++) begin
            first_fix[tree] = first_fix[tree] && !fixes[lower];
          end
        end
      end

      always_comb begin
        first_tree = '0;
        first_slot = '0;
        first_codeword = '0;
        for (int tree = 0; tree < CFG.trees; tree++) begin
          if (first_fix[tree]) begin
            first_tree = first_tree | TREE_INDEX_W'(tree);
            first_slot = first_slot | tree_check[tree][STAGE_AT].fix_slot;
            first_codeword = first_codeword | tree_check[tree][STAGE_AT].fix_codeword;
          end
        end
      end

      always_comb begin
        filled = carried;
        filled.found = 1'b1;
        filled.tree = ery_pkg::TREE_W'(first_tree);
        filled.level = stage_level(STAGE_AT);
        filled.slot = first_slot;
        filled.codeword = first_codeword;
      end

      always_comb begin
        captured_codeword = '0;
        for (int tree = 0; tree < CFG.trees; tree++) begin
          captured[tree] = tree_capture[tree][STAGE_AT].valid;
          captured_codeword = captured_codeword | tree_capture[tree][STAGE_AT].codeword;
        end
      end

      always_comb begin
        read_token = ery_pkg::slot_token(slot_pipe[position]);
        read_token.data = captured_codeword;
      end

      assign passed = ((slot_pipe[position].kind == ery_pkg::SLOT_TOKEN) && (|captured)) ?
          ery_pkg::PAYLOAD_W'(read_token) : slot_pipe[position].payload;
      assign fill = scrub_open && (|fixes);
      assign payload_in[position] = fill ? ery_pkg::PAYLOAD_W'(filled) : passed;
    end
  end

  // stage taps
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage_taps
    ery_pkg::key_slot_t key_slot;
    logic unused_key_slot;

    assign key_slot = ery_pkg::slot_key(slot_pipe[key_position(stage)]);
    assign stage_slot[stage] = slot_pipe[read_position(stage)];
    assign stage_key[stage] = key_slot.key;
    assign stage_profile[stage] = key_slot.profile;
    assign unused_key_slot = ^{key_slot.length, key_slot.tag, key_slot.stamp};
  end

  // trees
  for (genvar tree = 0; tree < CFG.trees; tree++) begin : g_tree
    ery_tree #(
        .CFG       (CFG),
        .LANE      (LANE),
        .TREE      (tree),
        .slot_t    (slot_t),
        .tree_res_t(ery_pkg::tree_res_t)
    ) u_tree (
        .clk            (clk),
        .rst_n          (rst_n),
        .stage_slot_i   (stage_slot),
        .stage_key_i    (stage_key),
        .stage_profile_i(stage_profile),
        .tree_res_o     (tree_res[tree]),
        .scrub_check_o  (tree_check[tree]),
        .read_capture_o (tree_capture[tree])
    );
  end

  // overflow table
  // it takes the mask one slot ahead of the write, and its result rides beside the chain to the
  // merger input
  ery_overflow #(
      .CFG         (CFG),
      .LANE        (LANE),
      .RESULT_DELAY(TREE_CYCLES - 1),
      .slot_t      (slot_t)
  ) u_overflow (
      .clk         (clk),
      .rst_n       (rst_n),
      .admit_slot_i(slot_pipe[0]),
      .slot_i      (slot_pipe[1]),
      .mask_valid  (ovf_mask_valid),
      .mask_i      (ovf_mask),
      .mask_pop    (ovf_mask_pop),
      .res_o       (ovf_res),
      .read_valid  (ovf_read_valid),
      .read_o      (ovf_read_o),
      .check_o     (ovf_check)
  );

  // scrubber
  ery_scrub #(
      .CFG   (CFG),
      .LANE  (LANE),
      .slot_t(slot_t)
  ) u_scrub (
      .clk         (clk),
      .rst_n       (rst_n),
      .scrub_period(scrub_period),
      .scrub_walk  (scrub_walk),
      .init_done   (init_done),
      .scrub_valid (scrub_valid),
      .scrub_urgent(scrub_urgent),
      .scrub_slot  (scrub_slot),
      .scrub_ready (scrub_ready),
      .admit_slot_i(slot_i),
      .check_i     (tree_check),
      .ovf_check_i (ovf_check),
      .end_slot_i  (slot_pipe[TREE_CYCLES]),
      .hint_valid  (lookup_event_valid && !lookup_event_loc.uncorrectable),
      .hint_row    (lookup_event_loc.row[ery_pkg::ROW_W-1:0]),
      .event_valid (scrub_event_valid),
      .event_loc   (scrub_event_loc),
      .corrected   (scrub_corrected)
  );

  // merger
  ery_merge #(
      .CFG       (CFG),
      .LANE      (LANE),
      .slot_t    (slot_t),
      .tree_res_t(ery_pkg::tree_res_t),
      .result_t  (result_t)
  ) u_merge (
      .clk               (clk),
      .rst_n             (rst_n),
      .slot_i            (slot_pipe[TREE_CYCLES]),
      .tree_res_i        (tree_res),
      .ovf_res_i         (ovf_res),
      .m_res_tvalid      (m_res_tvalid),
      .m_res_tready      (m_res_tready),
      .m_res_tdata       (m_res_tdata),
      .res_credit_return (res_credit_return),
      .release_valid     (release_valid),
      .release_o         (release_o),
      .read_exit_valid   (read_exit_valid),
      .read_exit_o       (read_exit_o),
      .live_mask_o       (live_mask_o),
      .events_o          (events_o),
      .stats_op_o        (stats_op_o),
      .lookup_event_valid(lookup_event_valid),
      .lookup_event_loc  (lookup_event_loc)
  );

`ifndef SYNTHESIS
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_check_checks
    for (genvar tree = 0; tree < CFG.trees; tree++) begin : g_tree_checks
      check_beside_scrub_read :
      assert property (@(posedge clk) disable iff (!rst_n)
          tree_check[tree][stage].valid
              |-> slot_pipe[check_position(
          stage
      )].kind == ery_pkg::SLOT_SCRUB_RD);

      fix_only_when_checked :
      assert property (@(posedge clk) disable iff (!rst_n)
          tree_check[tree][stage].fix |-> tree_check[tree][stage].valid);
    end
  end

  slot_kind_legal :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(
      {
        slot_i.kind == ery_pkg::SLOT_BUBBLE,
        slot_i.kind == ery_pkg::SLOT_KEY,
        slot_i.kind == ery_pkg::SLOT_TOKEN,
        slot_i.kind == ery_pkg::SLOT_SCRUB_RD,
        slot_i.kind == ery_pkg::SLOT_SCRUB_WR,
        slot_i.kind == ery_pkg::SLOT_INIT
      }
  ));

  overflow_result_only_for_keys :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ovf_res.hit || ovf_res.ecc_err) |-> slot_pipe[TREE_CYCLES].kind == ery_pkg::SLOT_KEY);

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_capture_checks
    logic [CFG.trees-1:0] capture_valid;

    for (genvar tree = 0; tree < CFG.trees; tree++) begin : g_tree_captures
      assign capture_valid[tree] = tree_capture[tree][stage].valid;

      capture_beside_read_token :
      assert property (@(posedge clk) disable iff (!rst_n)
          tree_capture[tree][stage].valid
              |-> slot_pipe[check_position(
          stage
      )].kind == ery_pkg::SLOT_TOKEN);
    end

    one_capture_per_stage :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(capture_valid));
  end

  // stage profiles follow their keys
  // the admitted profiles are delayed in registers of their own, because the $past form of this
  // check fired in the top-level Verilator build on a run that the other simulator passed
  localparam int unsigned KEY_LAST = key_position(STAGES - 1);

  logic [ery_pkg::PROFILE_W-1:0] admitted_profile_q[KEY_LAST];

  always_ff @(posedge clk) begin
    admitted_profile_q[0] <= ery_pkg::slot_key(slot_i).profile;
    for (int position = 1; position < KEY_LAST; position++) begin
      admitted_profile_q[position] <= admitted_profile_q[position-1];
    end
  end

  for (genvar stage = 1; stage < STAGES; stage++) begin : g_profile_checks
    profile_rides_with_key :
    assert property (@(posedge clk) disable iff (!rst_n) slot_pipe[key_position(
        stage
    )].kind == ery_pkg::SLOT_KEY |-> stage_profile[stage] == admitted_profile_q[key_position(
        stage
    )-1]);
  end

  for (genvar tree = 0; tree < CFG.trees; tree++) begin : g_result_checks
    result_only_for_keys :
    assert property (@(posedge clk) disable iff (!rst_n)
        (tree_res[tree].hit || tree_res[tree].ecc_err)
            |-> slot_pipe[TREE_CYCLES].kind == ery_pkg::SLOT_KEY);
  end
`endif

endmodule
