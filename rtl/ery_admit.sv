module ery_admit #(
    parameter ery_pkg::ery_cfg_t CFG = ery_pkg::CFG_FULL,
    parameter type key_t = ery_pkg::key_t,
    parameter type token_t = ery_pkg::token_t,
    parameter type slot_t = ery_pkg::slot_t
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          s_key_tvalid,
    output logic                          s_key_tready,
    input  key_t                          s_key_tdata,
    input  logic   [ery_pkg::TUSER_W-1:0] s_key_tuser,
    input  logic                          tok_valid,
    input  token_t                        tok_head,
    output logic                          tok_pop,
    input  logic                          res_credit_return,
    input  logic   [                 7:0] token_share,
    input  logic   [                 7:0] maint_share,
    input  logic                          tables_init_done,
    output logic                          init_done,
    input  logic                          scrub_valid,
    input  logic                          scrub_urgent,
    input  slot_t                         scrub_slot,
    output logic                          scrub_ready,
    input  logic                          gap_req,
    input  logic                          gap_bank,
    output logic                          gap_grant,
    output logic                          phase_o,
    output slot_t                         slot_out
);

  localparam int unsigned TAG_W = ery_pkg::TAG_W;
  localparam int unsigned LEN_W = ery_pkg::LEN_W;
  localparam int unsigned PROFILE_W = ery_pkg::PROFILE_W;
  localparam int unsigned ROW_W = ery_pkg::ROW_W;
  localparam int unsigned STAMP_W = ery_pkg::STAMP_W;
  localparam int unsigned PAYLOAD_W = ery_pkg::PAYLOAD_W;
  localparam int unsigned KEY_SLOT_W = ery_pkg::KEY_SLOT_W;
  localparam int unsigned TOKEN_W = $bits(token_t);
  localparam int unsigned BATCH_LEN_W = ery_pkg::BATCH_LEN_W;

  localparam int unsigned CREDITS = ery_pkg::result_credits(CFG);
  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);
  localparam int unsigned TOKEN_CREDIT_W = $clog2(CFG.max_batch + 1);
  localparam int unsigned TOKEN_SUM_W =
      ((TOKEN_CREDIT_W > BATCH_LEN_W) ? TOKEN_CREDIT_W : BATCH_LEN_W) + 2;
  localparam int unsigned SHARE_W = 9;
  localparam int unsigned INIT_ROWS =
      (CFG.leaf_rows > CFG.level_rows_max) ? CFG.leaf_rows : CFG.level_rows_max;

  localparam logic [CREDIT_W-1:0] CREDITS_FULL = CREDIT_W'(CREDITS);
  localparam logic [TOKEN_SUM_W-1:0] TOKEN_CREDIT_CAP = TOKEN_SUM_W'(CFG.max_batch);
  localparam logic [ROW_W-1:0] INIT_LAST = ROW_W'(INIT_ROWS - 1);

  if (CFG.max_batch >= (1 << BATCH_LEN_W) || INIT_ROWS > (1 << ROW_W)) begin : g_bad_config
    $error(
        "ery_admit: largest batch %0d or %0d init rows outside the token and slot formats",
        CFG.max_batch,
        INIT_ROWS
    );
  end

  logic                                     accept;
  logic                                     ready_q;
  logic                                     ready_next;

  logic                [      CREDIT_W-1:0] result_credit_q;
  logic                [      CREDIT_W-1:0] result_credit_next;

  logic                [         ROW_W-1:0] init_row_q;
  logic                                     walk_done_q;
  logic                                     init_last;
  logic                                     running;
  logic                                     phase_q;

  logic                [       SHARE_W-1:0] share_count_q;
  logic                                     share_odd_q;
  logic                                     tick;
  logic                                     token_tick;

  logic                [       SHARE_W-1:0] maint_ticks_q;
  logic                [       SHARE_W-1:0] maint_every;
  logic                                     opportunity;
  logic                                     opportunity_parity_q;
  logic                [ery_pkg::ROW_W-1:0] scrub_row;
  logic                                     scrub_row_rewritten;
  logic                                     scrub_offered;
  logic                                     scrub_eligible;
  logic                                     gap_eligible;
  logic                                     maint_take;
  logic                                     maint_take_scrub;
  logic                                     maint_turn_q;
  logic                                     maint_owed_q;
  logic                                     maint_parity_q;
  logic                                     maint_scrub_q;
  logic                                     maint_start;
  logic                                     maint_hold_q;
  logic                                     in_maint_q;
  logic                                     maint_hold_scrub_q;
  logic                                     maint_hold_parity_q;
  logic                                     in_maint_scrub_q;
  logic                                     in_maint_parity_q;
  logic                                     maint_scrub_use;
  logic                                     maint_gap_use;
  logic                                     slot_free;
  logic                                     free_gap;
  logic                                     free_scrub;
  logic                                     maint_scrub_slot;
  logic                                     gap_slot;
  logic                                     gap_grant_q;

  logic                [TOKEN_CREDIT_W-1:0] token_credit_q;
  logic                [   TOKEN_SUM_W-1:0] token_credit_sum;
  logic                [TOKEN_CREDIT_W-1:0] token_credit_next;
  logic                [   TOKEN_SUM_W-1:0] spend;
  logic                                     earn_idle;

  logic                                     hold_q;
  logic                                     hold_next;
  logic                [   BATCH_LEN_W-1:0] run_left_q;
  logic                [   BATCH_LEN_W-1:0] head_len;
  logic                                     batch_head;
  logic                                     run_continue;
  logic                                     run_start;
  logic                                     key_waiting;
  logic                                     credit_ok;

  logic                                     in_key_q;
  logic                                     in_token_q;
  logic                                     in_free_q;
  logic                [     PAYLOAD_W-1:0] in_payload_q;
  ery_pkg::key_slot_t                       key_in;
  ery_pkg::key_slot_t                       key_stamped;
  logic                                     idle_pop;

  logic                [       STAMP_W-1:0] stamp_q;
  slot_t                                    slot_next;
  ery_pkg::slot_kind_e                      slot_kind_q;
  logic                [     PAYLOAD_W-1:0] slot_payload_q;

  assign accept = s_key_tvalid && ready_q;
  assign s_key_tready = ready_q;
  assign running = walk_done_q && tables_init_done;
  assign init_done = running;

  // result credits
  // a pop's credit is counted in the pop cycle with no register on the way, because
  // result_credits() sizes the loop for exactly that
  assign result_credit_next = result_credit_q - CREDIT_W'(accept) + CREDIT_W'(res_credit_return);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_credit_q <= CREDITS_FULL;
    end else begin
      result_credit_q <= result_credit_next;
    end
  end

  // init sweep
  // the other tables (the statistics banks) may take longer, so admission opens only once every
  // walk is done
  assign init_last = !walk_done_q && (init_row_q == INIT_LAST);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_row_q  <= '0;
      walk_done_q <= 1'b0;
    end else if (!walk_done_q) begin
      init_row_q  <= init_row_q + 1'b1;
      walk_done_q <= init_last;
    end
  end

  // cycle phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= !phase_q;
    end
  end

  assign phase_o = phase_q;

  // token share ticks
  // ticks fall at k*N + (k mod 2) for even N and at k*N for odd N, from init_done on, so that the
  // reserved slot alternates between even and odd cycles
  assign tick = running && (share_count_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_count_q <= '0;
      share_odd_q   <= 1'b0;
    end else if (running) begin
      if (tick) begin
        if (token_share[0]) begin
          share_count_q <= SHARE_W'(token_share) - SHARE_W'(1);
        end else begin
          share_count_q <= share_odd_q ? SHARE_W'(token_share) - SHARE_W'(2) : SHARE_W'(token_share);
        end
        share_odd_q <= !share_odd_q;
      end else begin
        share_count_q <= share_count_q - 1'b1;
      end
    end
  end

  // scrub request
  // a token in the slot ahead that writes the row of a scrub write cancels that write, which the
  // scrubber only sees from the next cycle on
  assign scrub_row = ery_pkg::slot_token(scrub_slot).row;
  assign scrub_row_rewritten = ery_pkg::slot_writes_row(slot_out, scrub_row);
  assign scrub_offered = scrub_valid
      && !((scrub_slot.kind == ery_pkg::SLOT_SCRUB_WR) && scrub_row_rewritten);

  // maintenance share
  // every M-th tick is a maintenance opportunity, and successive opportunities serve alternate
  // parities. an overdue scrub takes an opportunity of either parity, a statistics gap only one
  // of its bank's parity. a taken opportunity spends the tick's credit on a reserved slot of
  // that parity, otherwise the credit goes to tokens as usual.
  assign maint_every = SHARE_W'(maint_share);
  assign opportunity = tick && (maint_ticks_q >= maint_every - 1'b1);
  assign scrub_eligible = scrub_offered && scrub_urgent;
  assign gap_eligible = gap_req && (gap_bank == opportunity_parity_q);
  assign maint_take = opportunity && (!maint_owed_q || maint_start) && (scrub_eligible || gap_eligible);
  assign maint_take_scrub = scrub_eligible && (!gap_eligible || maint_turn_q);
  assign token_tick = tick && !maint_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maint_ticks_q <= '0;
      opportunity_parity_q <= 1'b0;
      maint_turn_q <= 1'b0;
      maint_owed_q <= 1'b0;
      maint_parity_q <= 1'b0;
      maint_scrub_q <= 1'b0;
    end else begin
      if (opportunity) begin
        maint_ticks_q <= '0;
        opportunity_parity_q <= !opportunity_parity_q;
      end else if (tick && maint_ticks_q != '1) begin
        maint_ticks_q <= maint_ticks_q + 1'b1;
      end

      if (maint_take) begin
        maint_owed_q   <= 1'b1;
        maint_parity_q <= opportunity_parity_q;
        maint_scrub_q  <= maint_take_scrub;
        if (scrub_eligible && gap_eligible) begin
          maint_turn_q <= !maint_turn_q;
        end
      end else if (maint_start) begin
        maint_owed_q <= 1'b0;
      end
    end
  end

  // a reservation made now holds tready low in the next cycle and reaches slot_out two cycles
  // later, three phase toggles from now
  assign maint_start = maint_owed_q && (!phase_q == maint_parity_q) && !run_continue;

  // the started slot keeps its own owner, because the next opportunity may already reserve again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maint_hold_q <= 1'b0;
      in_maint_q <= 1'b0;
      maint_hold_scrub_q <= 1'b0;
      maint_hold_parity_q <= 1'b0;
      in_maint_scrub_q <= 1'b0;
      in_maint_parity_q <= 1'b0;
    end else begin
      maint_hold_q <= maint_start;
      in_maint_q <= maint_hold_q;
      maint_hold_scrub_q <= maint_scrub_q;
      maint_hold_parity_q <= maint_parity_q;
      in_maint_scrub_q <= maint_hold_scrub_q;
      in_maint_parity_q <= maint_hold_parity_q;
    end
  end

  // token reservation
  // a single token is given a reserved slot only while a key waits, and not in the cycle before a
  // maintenance slot, because it can take either slot at no cost if that slot is free. a batch
  // always waits for a reservation of its whole length.
  assign batch_head = tok_head.batch_len > BATCH_LEN_W'(1);
  assign head_len = batch_head ? tok_head.batch_len : BATCH_LEN_W'(1);
  assign idle_pop = slot_free && tok_valid && !batch_head && !hold_q;
  assign tok_pop = hold_q || idle_pop;

  assign run_continue = (run_left_q != '0);
  assign key_waiting = s_key_tvalid && (result_credit_next != '0);
  assign credit_ok = TOKEN_SUM_W'(token_credit_q) >= TOKEN_SUM_W'(head_len);
  assign run_start = running && !run_continue && tok_valid && !tok_pop && credit_ok
      && !maint_owed_q && !maint_start && (batch_head || (key_waiting && !maint_hold_q));
  assign hold_next = run_continue || run_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
      run_left_q <= '0;
    end else begin
      hold_q <= hold_next;
      if (run_continue) begin
        run_left_q <= run_left_q - 1'b1;
      end else if (run_start) begin
        run_left_q <= head_len - 1'b1;
      end
    end
  end

  // token credit
  assign earn_idle = in_free_q && !idle_pop && !free_gap && !free_scrub;
  assign spend = run_start ? TOKEN_SUM_W'(head_len) : '0;
  assign token_credit_sum = TOKEN_SUM_W'(token_credit_q) + TOKEN_SUM_W'(token_tick)
      + TOKEN_SUM_W'(earn_idle) - spend;
  assign token_credit_next = (token_credit_sum > TOKEN_CREDIT_CAP) ?
      TOKEN_CREDIT_W'(CFG.max_batch) : token_credit_sum[TOKEN_CREDIT_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_credit_q <= '0;
    end else begin
      token_credit_q <= token_credit_next;
    end
  end

  // key tready
  assign ready_next = (walk_done_q || init_last) && tables_init_done && !hold_next && !maint_start
      && (result_credit_next != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ready_next;
    end
  end

  // input register
  assign key_in = '{
          profile: s_key_tuser[TAG_W+LEN_W+:PROFILE_W],
          key: s_key_tdata,
          length: s_key_tuser[TAG_W+:LEN_W],
          tag: s_key_tuser[TAG_W-1:0],
          stamp: '0
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_key_q   <= 1'b0;
      in_token_q <= 1'b0;
      in_free_q  <= 1'b0;
    end else begin
      in_key_q   <= accept;
      in_token_q <= hold_q;
      in_free_q  <= running && !hold_q && !maint_hold_q && !accept;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_q) begin
      in_payload_q <= PAYLOAD_W'(tok_head);
    end else if (accept) begin
      in_payload_q <= PAYLOAD_W'(key_in);
    end
  end

  // token stamp
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_q <= '0;
    end else if (tok_pop) begin
      stamp_q <= stamp_q + 1'b1;
    end
  end

  // maintenance slots
  // a free slot goes to a single token first, then to a gap of the coming phase, then to a scrub.
  // a reserved slot whose request has gone (served in a free slot, or a cancelled scrub write) is free,
  // but earns no token credit if it stays empty, because its tick's credit already paid for it.
  assign maint_scrub_use = in_maint_q && in_maint_scrub_q && scrub_offered;
  assign maint_gap_use = in_maint_q && !in_maint_scrub_q && gap_req && (gap_bank == in_maint_parity_q);
  assign slot_free = in_free_q || (in_maint_q && !maint_scrub_use && !maint_gap_use);
  assign free_gap = slot_free && !idle_pop && gap_req && (gap_bank == !phase_q);
  assign free_scrub = slot_free && !idle_pop && !free_gap && scrub_offered;
  assign maint_scrub_slot = maint_scrub_use || free_scrub;
  assign gap_slot = maint_gap_use || free_gap;
  assign scrub_ready = maint_scrub_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_grant_q <= 1'b0;
    end else begin
      gap_grant_q <= gap_slot && gap_req;
    end
  end

  assign gap_grant = gap_grant_q;

  // slot select
  always_comb begin
    key_stamped = ery_pkg::key_slot_t'(in_payload_q[KEY_SLOT_W-1:0]);
    key_stamped.stamp = stamp_q;

    if (in_key_q) begin
      slot_next = ery_pkg::make_key_slot(key_stamped);
    end else if (in_token_q) begin
      slot_next = ery_pkg::make_token_slot(token_t'(in_payload_q[TOKEN_W-1:0]));
    end else if (!walk_done_q) begin
      slot_next = ery_pkg::make_init_slot(init_row_q);
    end else if (maint_scrub_slot) begin
      slot_next = scrub_slot;
    end else if (idle_pop) begin
      slot_next = ery_pkg::make_token_slot(tok_head);
    end else begin
      slot_next.kind = ery_pkg::SLOT_BUBBLE;
      slot_next.payload = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_kind_q <= ery_pkg::SLOT_BUBBLE;
    end else begin
      slot_kind_q <= slot_next.kind;
    end
  end

  always_ff @(posedge clk) begin
    slot_payload_q <= slot_next.payload;
  end

  assign slot_out.kind = slot_kind_q;
  assign slot_out.payload = slot_payload_q;

`ifndef SYNTHESIS
  key_in_slot_after_two :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> ##2 (slot_out.kind == ery_pkg::SLOT_KEY)
          && (ery_pkg::slot_key(
      slot_out
  ).tag == $past(
      s_key_tuser[TAG_W-1:0], 2
  )));

  key_profile_in_slot_after_two :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> ##2 ery_pkg::slot_key(
      slot_out
  ).profile == $past(
      s_key_tuser[TAG_W+LEN_W+:PROFILE_W], 2
  ));

  ready_only_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) s_key_tready |-> running);

  maintenance_not_beside_token_run :
  assert property (@(posedge clk) disable iff (!rst_n) !(maint_hold_q && hold_q));

  maintenance_slot_at_its_parity :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      in_maint_q
  ) |-> phase_o == $past(
      in_maint_parity_q
  ));

  reservation_kept_until_started :
  assert property (@(posedge clk) disable iff (!rst_n) maint_owed_q && !maint_start |-> !maint_take);

  gap_on_its_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      gap_grant |-> phase_o == gap_bank && slot_out.kind == ery_pkg::SLOT_BUBBLE);

  scrub_slot_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_valid |-> scrub_slot.kind inside {ery_pkg::SLOT_SCRUB_RD, ery_pkg::SLOT_SCRUB_WR});

  scrub_only_into_empty_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_ready |-> !in_key_q && !in_token_q && !idle_pop && walk_done_q);

  token_credit_within_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      TOKEN_SUM_W'(token_credit_q) <= TOKEN_CREDIT_CAP);

  result_credit_within_loop :
  assert property (@(posedge clk) disable iff (!rst_n) result_credit_q <= CREDITS_FULL);

  result_credit_not_spent_twice :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> result_credit_q != '0);

  reserved_slot_has_token :
  assert property (@(posedge clk) disable iff (!rst_n) hold_q |-> tok_valid && !s_key_tready);

  reserved_slot_open_to_single_token :
  assert property (@(posedge clk) disable iff (!rst_n) in_maint_q && hold_q |-> batch_head);

  batch_enters_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      tok_pop && batch_head |-> hold_q && (run_left_q == head_len - 1'b1));

  batch_within_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      tok_valid |-> tok_head.batch_len <= BATCH_LEN_W'(CFG.max_batch));

  token_share_legal :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> token_share >= 8'd2);

  maint_share_legal :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> maint_share >= 8'd2);
`endif

endmodule
