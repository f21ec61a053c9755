module ery_lane #(
    parameter ery_pkg::ery_cfg_t CFG = ery_pkg::CFG_FULL,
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
    output logic                  [ery_pkg::MAX_TREES_C-1:0] live_mask_o,
    output ery_pkg::lane_events_t                            events_o
);

  localparam int unsigned STAGES = CFG.levels + 2;
  localparam int unsigned TREE_CYCLES = 2 + 3 * CFG.levels + 4;

  // a tree stage writes or starts its read in its first cycle and selects the key's field in
  // its second, while the root does both in its first
  function automatic int unsigned read_position(int unsigned stage);
    return (stage == 0) ? 0 : 3 * stage - 1;
  endfunction

  function automatic int unsigned key_position(int unsigned stage);
    return 3 * stage;
  endfunction

  slot_t slot_pipe[TREE_CYCLES+1];
  ery_pkg::slot_kind_e kind_q[TREE_CYCLES];
  logic [ery_pkg::PAYLOAD_W-1:0] payload_q[TREE_CYCLES];

  slot_t stage_slot[STAGES];
  ery_pkg::key_t stage_key[STAGES];
  ery_pkg::tree_res_t [CFG.trees-1:0] tree_res;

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
      payload_q[position] <= slot_pipe[position].payload;
    end

    assign slot_pipe[position+1].kind = kind_q[position];
    assign slot_pipe[position+1].payload = payload_q[position];
  end

  // stage taps
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage_taps
    ery_pkg::key_slot_t key_slot;
    logic unused_key_slot;

    assign key_slot = ery_pkg::slot_key(slot_pipe[key_position(stage)]);
    assign stage_slot[stage] = slot_pipe[read_position(stage)];
    assign stage_key[stage] = key_slot.key;
    assign unused_key_slot = ^{key_slot.length, key_slot.tag, key_slot.stamp};
  end

  // trees
  for (genvar tree = 0; tree < CFG.trees; tree++) begin : g_tree
    ery_tree #(
        .CFG       (CFG),
        .TREE      (tree),
        .slot_t    (slot_t),
        .tree_res_t(ery_pkg::tree_res_t)
    ) u_tree (
        .clk         (clk),
        .rst_n       (rst_n),
        .stage_slot_i(stage_slot),
        .stage_key_i (stage_key),
        .tree_res_o  (tree_res[tree])
    );
  end

  // merger
  ery_merge #(
      .CFG       (CFG),
      .slot_t    (slot_t),
      .tree_res_t(ery_pkg::tree_res_t),
      .result_t  (result_t)
  ) u_merge (
      .clk              (clk),
      .rst_n            (rst_n),
      .slot_i           (slot_pipe[TREE_CYCLES]),
      .tree_res_i       (tree_res),
      .m_res_tvalid     (m_res_tvalid),
      .m_res_tready     (m_res_tready),
      .m_res_tdata      (m_res_tdata),
      .res_credit_return(res_credit_return),
      .release_valid    (release_valid),
      .release_o        (release_o),
      .live_mask_o      (live_mask_o),
      .events_o         (events_o)
  );

`ifndef SYNTHESIS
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

  for (genvar tree = 0; tree < CFG.trees; tree++) begin : g_result_checks
    result_only_for_keys :
    assert property (@(posedge clk) disable iff (!rst_n)
        (tree_res[tree].hit || tree_res[tree].ecc_err)
            |-> slot_pipe[TREE_CYCLES].kind == ery_pkg::SLOT_KEY);
  end
`endif

endmodule
