module ery_admit_props #(
    parameter int unsigned SIZE = ery_pkg::SIZE_FORMAL,
    localparam int unsigned TUSER_W = ery_pkg::TUSER_W,
    localparam int unsigned BATCH_LEN_W = ery_pkg::BATCH_LEN_W
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             tok_valid,
    input logic           [BATCH_LEN_W-1:0] tok_batch_len,
    input logic                             s_key_tvalid,
    input ery_pkg::key_t                    s_key_tdata,
    input logic           [    TUSER_W-1:0] s_key_tuser,
    input logic                             res_credit_return,
    input logic           [            7:0] token_share,
    input logic           [            7:0] maint_share,
    input logic                             tables_init_done,
    input logic                             scrub_valid,
    input logic                             scrub_urgent,
    input ery_pkg::slot_t                   scrub_slot,
    input logic                             gap_req,
    input logic                             gap_bank
);

  localparam ery_pkg::ery_cfg_t CFG = ery_pkg::cfg_of(SIZE);
  localparam int unsigned CREDITS = ery_pkg::result_credits(CFG);
  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1) + 1;

  // only the batch length of a token matters to admission
  typedef struct packed {logic [BATCH_LEN_W-1:0] batch_len;} token_t;

  token_t         tok_head;
  logic           tok_pop;
  logic           s_key_tready;
  logic           init_done;
  logic           scrub_ready;
  logic           gap_grant;
  logic           phase;
  ery_pkg::slot_t slot_out;

  assign tok_head = '{batch_len: tok_batch_len};

  ery_admit #(
      .CFG    (CFG),
      .token_t(token_t)
  ) u_admit (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_key_tvalid     (s_key_tvalid),
      .s_key_tready     (s_key_tready),
      .s_key_tdata      (s_key_tdata),
      .s_key_tuser      (s_key_tuser),
      .tok_valid        (tok_valid),
      .tok_head         (tok_head),
      .tok_pop          (tok_pop),
      .res_credit_return(res_credit_return),
      .token_share      (token_share),
      .maint_share      (maint_share),
      .tables_init_done (tables_init_done),
      .init_done        (init_done),
      .scrub_valid      (scrub_valid),
      .scrub_urgent     (scrub_urgent),
      .scrub_slot       (scrub_slot),
      .scrub_ready      (scrub_ready),
      .gap_req          (gap_req),
      .gap_bank         (gap_bank),
      .gap_grant        (gap_grant),
      .phase_o          (phase),
      .slot_out         (slot_out)
  );

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // environment: the token fifo as its own proof shows it (the rest of a batch waits at the
  // head behind its first token, which alone carries the length, and a head stays until popped),
  // results that return only the credits that keys took, legal share registers, and tables that
  // stay initialized
  logic   [BATCH_LEN_W-1:0] source_left_q;
  logic                     head_held_q;
  token_t                   head_last_q;
  logic   [   CREDIT_W-1:0] results_q;
  logic                     accept;
  logic                     init_seen_q;

  assign accept = s_key_tvalid && s_key_tready;

  always_comb begin
    if (started_q) begin
      assume (source_left_q == '0 || (tok_valid && tok_batch_len == '0));
      assume (source_left_q != '0 || !tok_valid
          || (tok_batch_len != '0 && 32'(tok_batch_len) <= CFG.max_batch));
      assume (!head_held_q || (tok_valid && tok_head == head_last_q));
      assume (!res_credit_return || results_q != '0);
      assume (token_share >= 8'd2);
      assume (maint_share >= 8'd2);
      assume (tables_init_done || !init_seen_q);
      assume (scrub_slot.kind inside {ery_pkg::SLOT_SCRUB_RD, ery_pkg::SLOT_SCRUB_WR});
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      source_left_q <= '0;
      results_q     <= '0;
      init_seen_q   <= 1'b0;
    end else begin
      if (tok_pop) begin
        source_left_q <= (source_left_q != '0) ? source_left_q - 1'b1
            : ((tok_batch_len > 1) ? tok_batch_len - 1'b1 : '0);
      end
      results_q   <= results_q + CREDIT_W'(accept) - CREDIT_W'(res_credit_return);
      init_seen_q <= init_seen_q || tables_init_done;
    end
    head_held_q <= rst_n && tok_valid && !tok_pop;
    head_last_q <= tok_head;
  end

  // tokens in the lane's slots: after the first token of a batch, the next slots up to its last
  // token are that batch's tokens
  logic                     token_out;
  token_t                   token_at_out;
  logic   [BATCH_LEN_W-1:0] slot_left_q;
  logic   [           31:0] popped_q;
  logic   [           31:0] entered_q;

  assign token_out = (slot_out.kind == ery_pkg::SLOT_TOKEN);
  assign token_at_out = token_t'(slot_out.payload[BATCH_LEN_W-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_left_q <= '0;
      popped_q    <= '0;
      entered_q   <= '0;
    end else begin
      if (slot_left_q != '0) begin
        slot_left_q <= slot_left_q - 1'b1;
      end else if (token_out && token_at_out.batch_len > 1) begin
        slot_left_q <= token_at_out.batch_len - 1'b1;
      end
      popped_q  <= popped_q + 32'(tok_pop);
      entered_q <= entered_q + 32'(token_out);
    end
  end

  always_comb begin
    if (rst_n) begin
      // between the first and the last token of a batch every slot is a token of that batch
      batch_enters_whole :
      assert (slot_left_q == '0 || (token_out && token_at_out.batch_len == '0));

      // a token is popped only from a valid head, and every popped token enters the lane
      pop_only_valid : assert (!tok_pop || tok_valid);

      tokens_enter : assert (popped_q - entered_q <= 32'd2);

      // the result credits stay within the loop and a key never takes one that is not there
      result_credit_bounded : assert (32'(u_admit.result_credit_q) + 32'(results_q) == CREDITS);

      key_takes_a_credit : assert (!accept || u_admit.result_credit_q != '0);
    end
  end

  // a key's profile reaches its slot unchanged, two cycles after the transfer
  localparam int unsigned PROFILE_LSB = ery_pkg::LEN_W + ery_pkg::TAG_W;

  logic [1:0]                    accept_line_q;
  logic [ery_pkg::PROFILE_W-1:0] profile_line_q[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_line_q <= '0;
    end else begin
      accept_line_q <= {accept_line_q[0], accept};
    end
    profile_line_q[0] <= s_key_tuser[PROFILE_LSB+:ery_pkg::PROFILE_W];
    profile_line_q[1] <= profile_line_q[0];
  end

  always_comb begin
    if (rst_n) begin
      key_profile_kept :
      assert (!accept_line_q[1] || (slot_out.kind == ery_pkg::SLOT_KEY
          && ery_pkg::slot_key(slot_out).profile == profile_line_q[1]));

      // invariant for the induction
      key_profile_in_flight :
      assert (u_admit.in_key_q == accept_line_q[0] && (!accept_line_q[0]
          || ery_pkg::key_slot_t'(u_admit.in_payload_q[ery_pkg::KEY_SLOT_W-1:0]).profile
          == profile_line_q[0]));
    end
  end

  // reachability of a batch in the lane beside keys, for the cover run
  always_comb begin
    if (rst_n) begin
      batch_between_keys : cover (slot_left_q != '0 && u_admit.in_key_q && results_q != '0);
    end
  end

  // invariants that make the properties inductive: the run of reserved slots matches the batch
  // being popped, and the tokens between the fifo and the slot output continue the batch that
  // the slot output has started
  token_t                   token_in;
  logic   [BATCH_LEN_W-1:0] run_left;
  logic   [           31:0] after_out;

  assign token_in = token_t'(u_admit.in_payload_q[BATCH_LEN_W-1:0]);
  assign run_left = u_admit.run_left_q;
  assign after_out = (slot_left_q != '0) ? 32'(slot_left_q) - 1
      : ((token_out && token_at_out.batch_len > 1) ? 32'(token_at_out.batch_len) - 1 : 0);

  always_comb begin
    if (rst_n) begin
      run_matches_batch :
      assert ((u_admit.hold_q || run_left == '0)
          && (source_left_q == '0 || (u_admit.hold_q && source_left_q == run_left + 1'b1))
          && (!(u_admit.hold_q && source_left_q == '0)
          || (tok_valid && tok_batch_len == run_left + 1'b1))
          && (!u_admit.hold_q || (!u_admit.ready_q && !u_admit.maint_hold_q && u_admit.running))
          && 32'(slot_left_q) < CFG.max_batch);

      tokens_in_flight :
      assert (popped_q - entered_q == 32'(u_admit.in_token_q) + 32'(token_out)
          && (!u_admit.in_token_q || !u_admit.in_key_q));

      batch_in_flight :
      assert ((after_out == 0 || (u_admit.in_token_q && token_in.batch_len == '0
          && after_out == 32'(source_left_q) + 1))
          && (after_out != 0 || !u_admit.in_token_q
          || (token_in.batch_len != '0 && 32'(token_in.batch_len) <= CFG.max_batch
          && 32'(source_left_q) == 32'(token_in.batch_len) - 1))
          && (after_out != 0 || u_admit.in_token_q || source_left_q == '0)
          && (!token_out || slot_left_q != '0 || token_at_out.batch_len != '0));
    end
  end

endmodule
