module ery_lane_props #(
    parameter int unsigned SIZE = ery_pkg::SIZE_FORMAL
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input ery_pkg::slot_t                        slot_i,
    input logic                                  m_res_tready,
    input logic                                  ovf_mask_valid,
    input logic           [  ery_pkg::KEY_W-1:0] ovf_mask,
    input logic           [                31:0] scrub_period,
    input logic                                  init_done,
    input logic                                  scrub_ready
);

  localparam ery_pkg::ery_cfg_t CFG = ery_pkg::cfg_of(SIZE);
  localparam int unsigned STAGES = CFG.levels + 2;

  logic                                             m_res_tvalid;
  ery_pkg::result_t                                 m_res_tdata;
  logic                                             res_credit_return;
  logic                                             release_valid;
  ery_pkg::token_exit_t                             release_o;
  logic                                             read_exit_valid;
  ery_pkg::token_exit_t                             read_exit_o;
  logic                                             ovf_mask_pop;
  logic                                             ovf_read_valid;
  ery_pkg::ovf_read_t                               ovf_read_o;
  logic                  [ery_pkg::MAX_TREES_C-1:0] live_mask_o;
  ery_pkg::lane_events_t                            events_o;
  logic                                             scrub_valid;
  logic                                             scrub_urgent;
  ery_pkg::slot_t                                   scrub_slot;
  logic                                             scrub_event_valid;
  ery_pkg::elog_loc_t                               scrub_event_loc;
  logic                                             scrub_corrected;
  ery_pkg::stats_op_t                               stats_op_o;
  logic                                             lookup_event_valid;
  ery_pkg::elog_loc_t                               lookup_event_loc;

  ery_lane #(
      .CFG (CFG),
      .LANE(0)
  ) u_lane (
      .clk               (clk),
      .rst_n             (rst_n),
      .slot_i            (slot_i),
      .m_res_tvalid      (m_res_tvalid),
      .m_res_tready      (m_res_tready),
      .m_res_tdata       (m_res_tdata),
      .res_credit_return (res_credit_return),
      .release_valid     (release_valid),
      .release_o         (release_o),
      .read_exit_valid   (read_exit_valid),
      .read_exit_o       (read_exit_o),
      .ovf_mask_valid    (ovf_mask_valid),
      .ovf_mask          (ovf_mask),
      .ovf_mask_pop      (ovf_mask_pop),
      .ovf_read_valid    (ovf_read_valid),
      .ovf_read_o        (ovf_read_o),
      .live_mask_o       (live_mask_o),
      .events_o          (events_o),
      .scrub_period      (scrub_period),
      .scrub_walk        (scrub_period != '0),
      .init_done         (init_done),
      .scrub_valid       (scrub_valid),
      .scrub_urgent      (scrub_urgent),
      .scrub_slot        (scrub_slot),
      .scrub_ready       (scrub_ready),
      .scrub_event_valid (scrub_event_valid),
      .scrub_event_loc   (scrub_event_loc),
      .scrub_corrected   (scrub_corrected),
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

  // every stage of every tree reads for a key only beside that key's own slot. The slot stream is
  // free, so a walk that ran a cycle ahead of or behind its slot would meet a slot of another kind.
  for (genvar tree = 0; tree < CFG.trees; tree++) begin : g_tree
    for (genvar stage = 1; stage < STAGES; stage++) begin : g_stage
      ery_pkg::walk_t walk;

      assign walk = u_lane.g_tree[tree].u_tree.walk[stage-1];

      always_comb begin
        if (rst_n) begin
          walk_beside_key :
          assert (!(walk.walking || walk.at_leaf || walk.ecc_err)
              || u_lane.stage_slot[stage].kind == ery_pkg::SLOT_KEY);
        end
      end
    end
  end

  // every stage selects on the profile that its key was admitted with. A stage takes its key three
  // cycles per level after admission.
  logic [ery_pkg::PROFILE_W-1:0] profile_line_q[3*STAGES];

  assign profile_line_q[0] = ery_pkg::slot_key(slot_i).profile;

  always_ff @(posedge clk) begin
    for (int position = 1; position < 3 * STAGES; position++) begin
      profile_line_q[position] <= profile_line_q[position-1];
    end
  end

  for (genvar stage = 1; stage < STAGES; stage++) begin : g_profile
    always_comb begin
      if (rst_n) begin
        profile_beside_key :
        assert (u_lane.slot_pipe[3*stage].kind != ery_pkg::SLOT_KEY
            || u_lane.stage_profile[stage] == profile_line_q[3*stage]);
      end
    end
  end

  // reachability, for the cover run: a key that reaches a leaf row of both trees
  always_comb begin
    if (rst_n) begin
      leaf_read : cover (u_lane.g_tree[0].u_tree.walk[STAGES-2].at_leaf
          && u_lane.g_tree[1].u_tree.walk[STAGES-2].at_leaf);
    end
  end

endmodule
