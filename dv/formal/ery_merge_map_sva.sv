module ery_merge_map_sva #(
    parameter ery_pkg::ery_cfg_t CFG = ery_pkg::CFG_FULL
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input ery_pkg::slot_t                                   slot_i,
    input ery_pkg::tree_res_t    [           CFG.trees-1:0] tree_res_i,
    input ery_pkg::tree_res_t                               ovf_res_i,
    input logic                  [ery_pkg::MAX_TREES_C-1:0] live_mask_o,
    input ery_pkg::lane_events_t                            events_o,
    input ery_pkg::stats_op_t                               stats_op_o,
    input logic                                             format_valid_q,
    input ery_pkg::result_t                                 format_result_q
);

  localparam int unsigned TREES = CFG.trees;
  localparam int unsigned MAX_TREES_C = ery_pkg::MAX_TREES_C;
  localparam int unsigned FLOW_W = ery_pkg::FLOW_W;

  // gather, classify and format
  localparam int unsigned MERGE_STAGES = 3;

  // live mask as the tree-map tokens wrote it, in slot order, from every tree but the spare
  ery_pkg::token_t                   token;
  logic                              map_write;
  logic            [MAX_TREES_C-1:0] shadow_q;

  assign token = ery_pkg::slot_token(slot_i);
  assign map_write = slot_i.kind == ery_pkg::SLOT_TOKEN && token.op == ery_pkg::TOK_MAP_WR;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= MAX_TREES_C'((1 << (TREES - 1)) - 1);
    end else if (map_write) begin
      shadow_q <= token.data[MAX_TREES_C-1:0];
    end
  end

  // the key's result by the classification of the specification, with the shadow mask
  logic                 [ TREES-1:0] live;
  logic                              tree_error;
  logic                              conflict;
  logic                              any_hit;
  logic                 [FLOW_W-1:0] hit_flow;
  ery_pkg::res_status_e              expect_status;
  ery_pkg::res_cause_e               expect_cause;

  assign live = shadow_q[TREES-1:0];

  always_comb begin
    tree_error = 1'b0;
    conflict = ovf_res_i.conflict;
    any_hit = ovf_res_i.hit;
    hit_flow = ovf_res_i.flow;
    for (int unsigned tree = 0; tree < TREES; tree++) begin
      if (live[tree]) begin
        tree_error = tree_error || tree_res_i[tree].ecc_err;
        conflict = conflict || tree_res_i[tree].conflict
            || (tree_res_i[tree].hit && any_hit && tree_res_i[tree].flow != hit_flow);
        if (tree_res_i[tree].hit) begin
          any_hit  = 1'b1;
          hit_flow = tree_res_i[tree].flow;
        end
      end
    end

    if (tree_error) begin
      expect_status = ery_pkg::RES_ERROR;
      expect_cause  = ery_pkg::CAUSE_ECC;
    end else if (ovf_res_i.ecc_err) begin
      expect_status = ery_pkg::RES_ERROR;
      expect_cause  = ery_pkg::CAUSE_OVF_ECC;
    end else if (conflict) begin
      expect_status = ery_pkg::RES_ERROR;
      expect_cause  = ery_pkg::CAUSE_CONFLICT;
    end else if (any_hit) begin
      expect_status = ery_pkg::RES_HIT;
      expect_cause  = ery_pkg::CAUSE_NONE;
    end else begin
      expect_status = ery_pkg::RES_MISS;
      expect_cause  = ery_pkg::CAUSE_NONE;
    end
  end

  // expected results ride beside the merger stages
  logic                 [MERGE_STAGES-1:0] key_q;
  ery_pkg::res_status_e                    status_q[MERGE_STAGES];
  ery_pkg::res_cause_e                     cause_q [MERGE_STAGES];
  logic                 [      FLOW_W-1:0] flow_q  [MERGE_STAGES];
  ery_pkg::res_status_e                    status;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_q <= '0;
    end else begin
      key_q <= {key_q[MERGE_STAGES-2:0], slot_i.kind == ery_pkg::SLOT_KEY};
    end
  end

  always_ff @(posedge clk) begin
    status_q[0] <= expect_status;
    cause_q[0]  <= expect_cause;
    flow_q[0]   <= (expect_status == ery_pkg::RES_HIT) ? hit_flow : '0;
    for (int unsigned stage = 1; stage < MERGE_STAGES; stage++) begin
      status_q[stage] <= status_q[stage-1];
      cause_q[stage]  <= cause_q[stage-1];
      flow_q[stage]   <= flow_q[stage-1];
    end
  end

  assign status = status_q[MERGE_STAGES-1];

  // the live mask changes where the tree-map token passes the merger input
  mask_in_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n) live_mask_o == shadow_q);

  // a key's result takes the live mask that every slot ahead of it wrote and nothing of the slots
  // behind it
  result_with_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      key_q[MERGE_STAGES-1] |-> events_o.key
          && events_o.hit == (status == ery_pkg::RES_HIT)
          && events_o.miss == (status == ery_pkg::RES_MISS)
          && events_o.error == (status == ery_pkg::RES_ERROR)
          && stats_op_o.valid == (status == ery_pkg::RES_HIT)
          && (!stats_op_o.valid || stats_op_o.flow == flow_q[MERGE_STAGES-1])
          && format_valid_q && format_result_q.status == status
          && format_result_q.cause == cause_q[MERGE_STAGES-1]
          && format_result_q.flow == flow_q[MERGE_STAGES-1]);

  result_only_for_keys :
  assert property (@(posedge clk) disable iff (!rst_n) events_o.key |-> key_q[MERGE_STAGES-1]);

endmodule

bind ery_merge ery_merge_map_sva #(
    .CFG(CFG)
) u_merge_map_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .slot_i         (slot_i),
    .tree_res_i     (tree_res_i),
    .ovf_res_i      (ovf_res_i),
    .live_mask_o    (live_mask_o),
    .events_o       (events_o),
    .stats_op_o     (stats_op_o),
    .format_valid_q (format_valid_q),
    .format_result_q(format_result_q)
);
