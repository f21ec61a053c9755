module ery_tree #(
    parameter ery_pkg::ery_cfg_t CFG = ery_pkg::CFG_FULL,
    parameter int unsigned LANE = 0,
    parameter int unsigned TREE = 0,
    parameter type slot_t = ery_pkg::slot_t,
    parameter type tree_res_t = ery_pkg::tree_res_t,
    parameter type scrub_check_t = ery_pkg::scrub_check_t,
    parameter type read_capture_t = ery_pkg::read_capture_t,
    localparam int unsigned STAGES = CFG.levels + 2
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  slot_t                                  stage_slot_i   [STAGES],
    input  ery_pkg::key_t                          stage_key_i    [STAGES],
    input  logic          [ery_pkg::PROFILE_W-1:0] stage_profile_i[STAGES],
    output tree_res_t                              tree_res_o,
    output scrub_check_t                           scrub_check_o  [STAGES],
    output read_capture_t                          read_capture_o [STAGES]
);

  if (LANE >= CFG.lanes) begin : g_bad_lane
    $error("ery_tree: lane %0d outside the configured %0d lanes", LANE, CFG.lanes);
  end

  ery_pkg::walk_t walk[STAGES-1];

  // root
  ery_root_stage #(
      .CFG           (CFG),
      .LANE          (LANE),
      .TREE          (TREE),
      .slot_t        (slot_t),
      .walk_t        (ery_pkg::walk_t),
      .scrub_check_t (scrub_check_t),
      .read_capture_t(read_capture_t)
  ) u_root (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_i        (stage_slot_i[0]),
      .key_i         (stage_key_i[0]),
      .profile_i     (stage_profile_i[0]),
      .walk_o        (walk[0]),
      .scrub_check_o (scrub_check_o[0]),
      .read_capture_o(read_capture_o[0])
  );

  // sram levels
  for (genvar level = 1; level <= CFG.levels; level++) begin : g_level
    ery_node_stage #(
        .CFG           (CFG),
        .LANE          (LANE),
        .TREE          (TREE),
        .LEVEL         (level),
        .slot_t        (slot_t),
        .walk_t        (ery_pkg::walk_t),
        .scrub_check_t (scrub_check_t),
        .read_capture_t(read_capture_t)
    ) u_level (
        .clk           (clk),
        .rst_n         (rst_n),
        .slot_i        (stage_slot_i[level]),
        .walk_i        (walk[level-1]),
        .key_i         (stage_key_i[level]),
        .profile_i     (stage_profile_i[level]),
        .walk_o        (walk[level]),
        .scrub_check_o (scrub_check_o[level]),
        .read_capture_o(read_capture_o[level])
    );
  end

  // leaf rows
  ery_leaf_stage #(
      .CFG           (CFG),
      .LANE          (LANE),
      .TREE          (TREE),
      .slot_t        (slot_t),
      .walk_t        (ery_pkg::walk_t),
      .tree_res_t    (tree_res_t),
      .scrub_check_t (scrub_check_t),
      .read_capture_t(read_capture_t)
  ) u_leaf (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_i        (stage_slot_i[STAGES-1]),
      .walk_i        (walk[STAGES-2]),
      .key_i         (stage_key_i[STAGES-1]),
      .profile_i     (stage_profile_i[STAGES-1]),
      .tree_res_o    (tree_res_o),
      .scrub_check_o (scrub_check_o[STAGES-1]),
      .read_capture_o(read_capture_o[STAGES-1])
  );

`ifndef SYNTHESIS
  for (genvar stage = 0; stage < STAGES - 1; stage++) begin : g_walk_checks
    error_not_below_key :
    assert property (@(posedge clk) disable iff (!rst_n)
        walk[stage].ecc_err |-> walk[stage].err_level <= ery_pkg::LEVEL_W'(stage));
  end
`endif

endmodule
