module ery_merge_props #(
    parameter int unsigned SIZE = ery_pkg::SIZE_FORMAL,
    parameter bit FENCE_CHECK = 1'b0,
    parameter int unsigned FENCE_K = 1
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input ery_pkg::slot_t                                       slot_i,
    input ery_pkg::tree_res_t [ery_pkg::cfg_of(SIZE).trees-1:0] tree_res_i,
    input ery_pkg::tree_res_t                                   ovf_res_i,
    input logic                                                 m_res_tready
);

  localparam ery_pkg::ery_cfg_t CFG = ery_pkg::cfg_of(SIZE);
  localparam int unsigned CREDITS = ery_pkg::result_credits(CFG);
  localparam int unsigned COUNT_W = $clog2(CREDITS + 1) + 1;

  logic                                             m_res_tvalid;
  ery_pkg::result_t                                 m_res_tdata;
  logic                                             res_credit_return;
  logic                                             release_valid;
  ery_pkg::token_exit_t                             release_o;
  logic                                             read_exit_valid;
  ery_pkg::token_exit_t                             read_exit_o;
  logic                  [ery_pkg::MAX_TREES_C-1:0] live_mask_o;
  ery_pkg::lane_events_t                            events_o;
  ery_pkg::stats_op_t                               stats_op_o;
  logic                                             lookup_event_valid;
  ery_pkg::elog_loc_t                               lookup_event_loc;

  ery_merge #(
      .CFG (CFG),
      .LANE(0)
  ) u_merge (
      .clk               (clk),
      .rst_n             (rst_n),
      .slot_i            (slot_i),
      .tree_res_i        (tree_res_i),
      .ovf_res_i         (ovf_res_i),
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

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // environment: admission lets a key into the lane only with a credit, so a key reaches the
  // merger only while fewer results than the credit count are in the merger and its buffer,
  // counting a result accepted in the same cycle as gone
  logic               key_in;
  logic [COUNT_W-1:0] in_merger_q;

  assign key_in = (slot_i.kind == ery_pkg::SLOT_KEY);

  always_comb begin
    if (started_q) begin
      assume (!key_in || 32'(in_merger_q) - 32'(res_credit_return) < CREDITS);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_merger_q <= '0;
    end else begin
      in_merger_q <= in_merger_q + COUNT_W'(key_in) - COUNT_W'(res_credit_return);
    end
  end

  // reachability, for the cover run: a result buffer holding every credit
  always_comb begin
    if (rst_n) begin
      buffer_full : cover (32'(u_merge.queue_count) + 32'(u_merge.head_valid_q) == CREDITS);
    end
  end

  always_comb begin
    if (rst_n) begin
      // a credit returns only with an accepted result, and the result buffer never overflows and
      // never holds more than the credit count
      credit_with_result : assert (res_credit_return == (m_res_tvalid && m_res_tready));

      buffer_never_overflows : assert (!(u_merge.queue_push && u_merge.queue_full));

      buffer_within_credits :
      assert (32'(u_merge.queue_count) + 32'(u_merge.head_valid_q) <= CREDITS);

      results_match_keys :
      assert (32'(in_merger_q) == 32'(u_merge.gather_key_q) + 32'(u_merge.class_key_q)
          + 32'(u_merge.format_valid_q) + 32'(u_merge.queue_count) + 32'(u_merge.head_valid_q)
          && 32'(in_merger_q) <= CREDITS && 32'(u_merge.ahead_q) == 32'(in_merger_q));
    end
  end

  // fence bound: a fence or flush that reaches the merger while the result output stays ready is
  // released within LAT + 1 cycles, because at most LAT + 1 results are ahead of it
  localparam int unsigned LAT = ery_pkg::lane_latency(CFG);
  localparam int unsigned FENCE_BOUND = LAT + FENCE_K;

  if (FENCE_CHECK) begin : g_fence
    logic       barrier_in;
    logic       waiting_q;
    logic       ready_kept_q;
    logic [7:0] waited_q;

    assign barrier_in = (slot_i.kind == ery_pkg::SLOT_TOKEN)
        && (ery_pkg::slot_token(slot_i).op inside {ery_pkg::TOK_FENCE, ery_pkg::TOK_FLUSH});

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        waiting_q    <= 1'b0;
        ready_kept_q <= 1'b0;
        waited_q     <= '0;
      end else if (barrier_in) begin
        waiting_q    <= 1'b1;
        ready_kept_q <= m_res_tready;
        waited_q     <= 8'd1;
      end else if (waiting_q) begin
        waiting_q    <= !release_valid;
        ready_kept_q <= ready_kept_q && m_res_tready;
        waited_q     <= (waited_q == 8'hff) ? waited_q : waited_q + 1'b1;
      end
    end

    // at most one fence or flush is open, from its token FIFO write until it completes
    always_comb begin
      if (started_q) begin
        assume (!(barrier_in && waiting_q));
      end
    end

    always_comb begin
      if (rst_n) begin
        fence_waits_for_stall : cover (waiting_q && !ready_kept_q && waited_q == 8'(FENCE_BOUND + 2));
        fence_at_bound : cover (waiting_q && ready_kept_q && release_valid
            && waited_q == 8'(FENCE_BOUND));

        fence_released_in_bound :
        assert (!(waiting_q && ready_kept_q && !release_valid) || waited_q < 8'(FENCE_BOUND));

        fence_tracked :
        assert (waiting_q == (u_merge.barrier_open_q || release_valid));
      end
    end
  end

endmodule
