module ery_overflow_match #(
    parameter ery_pkg::ery_cfg_t CFG = ery_pkg::CFG_FULL,
    parameter type tree_res_t = ery_pkg::tree_res_t,
    parameter logic [ery_pkg::OVF_R-1:0][ery_pkg::OVF_W-1:0] MASKS = '0,
    parameter logic [ery_pkg::OVF_R-1:0] LAST_COLUMN = '0
) (
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    input  logic                                                          key_valid,
    input  ery_pkg::key_t                                                 key,
    input  logic          [ery_pkg::PROFILE_W-1:0]                        profile,
    input  logic          [   CFG.ovf_entries-1:0][ery_pkg::OVF_CW_W-1:0] entries,
    input  logic          [   CFG.ovf_entries-1:0]                        bad,
    output tree_res_t                                                     res
);

  localparam int unsigned ENTRIES = CFG.ovf_entries;
  localparam int unsigned INDEX_W = ery_pkg::clog2_min1(ENTRIES);
  localparam int unsigned KEY_W = ery_pkg::KEY_W;
  localparam int unsigned FLOW_W = ery_pkg::FLOW_W;
  localparam int unsigned ROW_W = ery_pkg::ROW_W;
  localparam int unsigned DATA_W = ery_pkg::OVF_W;
  localparam int unsigned CHECK_R = ery_pkg::OVF_R;
  localparam int unsigned CW_W = ery_pkg::OVF_CW_W;

  // the compare and the parity trees are cut into groups that are reduced in the next cycle
  localparam int unsigned MATCH_GROUPS = 4;
  localparam int unsigned MATCH_GROUP_W = (KEY_W + MATCH_GROUPS - 1) / MATCH_GROUPS;
  localparam int unsigned GROUP_W = 64;
  localparam int unsigned CW_GROUPS = (CW_W + GROUP_W - 1) / GROUP_W;
  localparam int unsigned DATA_GROUPS = (DATA_W + GROUP_W - 1) / GROUP_W;

  // the lowest failing entry is found within groups of 16 entries, then among the groups
  localparam int unsigned FAIL_GROUP_W = (ENTRIES < 16) ? ENTRIES : 16;
  localparam int unsigned FAIL_GROUPS = (ENTRIES + FAIL_GROUP_W - 1) / FAIL_GROUP_W;
  localparam int unsigned FAIL_INDEX_W = ery_pkg::clog2_min1(FAIL_GROUP_W);

  logic [ENTRIES-1:0][MATCH_GROUPS-1:0] miss_part;
  logic [ENTRIES-1:0][CW_GROUPS-1:0] parity_part;
  logic [ENTRIES-1:0][FLOW_W-1:0] flow;

  logic key_a_q;
  logic [ENTRIES-1:0][MATCH_GROUPS-1:0] miss_part_q;
  logic [ENTRIES-1:0][CW_GROUPS-1:0] parity_part_q;
  logic [ENTRIES-1:0][CHECK_R-1:0][DATA_GROUPS-1:0] check_part;
  logic [ENTRIES-1:0][CHECK_R-1:0][DATA_GROUPS-1:0] check_part_q;
  logic [ENTRIES-1:0][FLOW_W-1:0] flow_q;
  logic [ENTRIES-1:0] bad_a_q;

  logic [ENTRIES-1:0] hit;
  logic [ENTRIES-1:0] failed;
  logic [FLOW_W-1:0] flow_or;
  logic [FLOW_W-1:0] flow_and;

  logic key_b_q;
  logic hit_b_q;
  logic [FLOW_W-1:0] flow_or_q;
  logic [FLOW_W-1:0] flow_and_q;
  logic [FAIL_GROUPS-1:0] group_failed;
  logic [FAIL_GROUPS-1:0][FAIL_INDEX_W-1:0] group_first;
  logic [FAIL_GROUPS-1:0] group_first_bad;
  logic [ENTRIES-1:0] entry_uncorrectable;
  logic [ENTRIES-1:0] failed_q;
  logic [ENTRIES-1:0] uncorrectable_q;
  logic key_c_q;
  logic hit_c_q;
  logic [FLOW_W-1:0] flow_or_c_q;
  logic [FLOW_W-1:0] flow_and_c_q;
  logic [FAIL_GROUPS-1:0] group_failed_q;
  logic [FAIL_GROUPS-1:0][FAIL_INDEX_W-1:0] group_first_q;
  logic [FAIL_GROUPS-1:0] group_first_bad_q;

  logic [INDEX_W-1:0] failed_index;
  logic failed_bad;

  // group compare and parity
  // every partial is taken from the table in the key's own cycle, so a write one slot behind the key
  // cannot reach any part of its result
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_compare
    ery_pkg::ovf_entry_t stored;
    logic [MATCH_GROUPS*MATCH_GROUP_W-1:0] differ;
    logic [CW_GROUPS*GROUP_W-1:0] padded;

    assign stored = ery_pkg::ovf_entry_t'(entries[entry][DATA_W-1:0]);
    assign differ = (MATCH_GROUPS * MATCH_GROUP_W)'((key ^ stored.value) & stored.mask);
    assign padded = (CW_GROUPS * GROUP_W)'(entries[entry]);
    assign flow[entry] = stored.flow;

    for (genvar group = 0; group < MATCH_GROUPS; group++) begin : g_match
      if (group == 0) begin : g_valid
        assign miss_part[entry][group] = (|differ[group*MATCH_GROUP_W+:MATCH_GROUP_W])
            || !stored.valid || (stored.profile != profile);
      end else begin : g_key
        assign miss_part[entry][group] = |differ[group*MATCH_GROUP_W+:MATCH_GROUP_W];
      end
    end

    for (genvar group = 0; group < CW_GROUPS; group++) begin : g_parity
      assign parity_part[entry][group] = ^padded[group*GROUP_W+:GROUP_W];
    end

    // syndrome partials, with the stored check bit folded into the first group
    for (genvar i = 0; i < CHECK_R; i++) begin : g_check
      logic [DATA_GROUPS*GROUP_W-1:0] covered_data;

      assign covered_data = (DATA_GROUPS * GROUP_W)'(entries[entry][DATA_W-1:0] & MASKS[i]);

      for (genvar group = 0; group < DATA_GROUPS; group++) begin : g_group
        if (group == 0) begin : g_stored
          assign check_part[entry][i][group] = (^covered_data[group*GROUP_W+:GROUP_W])
              ^ entries[entry][DATA_W+i];
        end else begin : g_data
          assign check_part[entry][i][group] = ^covered_data[group*GROUP_W+:GROUP_W];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_a_q <= 1'b0;
    end else begin
      key_a_q <= key_valid;
    end
  end

  always_ff @(posedge clk) begin
    miss_part_q <= miss_part;
    parity_part_q <= parity_part;
    check_part_q <= check_part;
    flow_q <= flow;
    bad_a_q <= bad;
  end

  // entry reduce
  // an entry fails on any nonzero syndrome, odd parity or bad mark, and it is uncorrectable when marked
  // or when its syndrome names no single bit
  always_comb begin
    logic [CHECK_R-1:0] syndrome;
    logic odd;
    flow_or  = '0;
    flow_and = '1;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      for (int unsigned i = 0; i < CHECK_R; i++) begin
        syndrome[i] = ^check_part_q[entry][i];
      end
      odd = ^parity_part_q[entry];
      hit[entry] = !(|miss_part_q[entry]);
      failed[entry] = (|syndrome) || odd || bad_a_q[entry];
      entry_uncorrectable[entry] = bad_a_q[entry] || ((|syndrome) && !odd)
          || (odd && (syndrome > LAST_COLUMN) && ((syndrome & (syndrome - 1'b1)) != '0));
      flow_or = flow_or | (hit[entry] ? flow_q[entry] : '0);
      flow_and = flow_and & (hit[entry] ? flow_q[entry] : '1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_b_q <= 1'b0;
      key_c_q <= 1'b0;
    end else begin
      key_b_q <= key_a_q;
      key_c_q <= key_b_q;
    end
  end

  always_ff @(posedge clk) begin
    hit_b_q <= |hit;
    flow_or_q <= flow_or;
    flow_and_q <= flow_and;
    failed_q <= failed;
    uncorrectable_q <= entry_uncorrectable;
  end

  // group search
  always_comb begin
    for (int group = 0; group < FAIL_GROUPS; group++) begin
      group_failed[group] = 1'b0;
      group_first[group] = '0;
      group_first_bad[group] = 1'b0;
      for (int index = FAIL_GROUP_W - 1; index >= 0; index--) begin
        if (group * FAIL_GROUP_W + index < ENTRIES && failed_q[group*FAIL_GROUP_W+index]) begin
          group_failed[group] = 1'b1;
          group_first[group] = FAIL_INDEX_W'(index);
          group_first_bad[group] = uncorrectable_q[group*FAIL_GROUP_W+index];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    hit_c_q <= hit_b_q;
    flow_or_c_q <= flow_or_q;
    flow_and_c_q <= flow_and_q;
    group_failed_q <= group_failed;
    group_first_q <= group_first;
    group_first_bad_q <= group_first_bad;
  end

  // table reduce
  always_comb begin
    failed_index = '0;
    failed_bad   = 1'b0;
    for (int group = FAIL_GROUPS - 1; group >= 0; group--) begin
      if (group_failed_q[group]) begin
        failed_index = INDEX_W'(group * FAIL_GROUP_W) | INDEX_W'(group_first_q[group]);
        failed_bad   = group_first_bad_q[group];
      end
    end
  end

  always_comb begin
    res = '0;
    if (key_c_q) begin
      res.hit = hit_c_q;
      res.flow = flow_or_c_q;
      res.conflict = hit_c_q && (flow_or_c_q != flow_and_c_q);
      res.ecc_err = |group_failed_q;
      res.err_level = ery_pkg::READ_LEVEL_OVERFLOW;
      res.err_row = ROW_W'(failed_index);
      res.err_uncorrectable = failed_bad;
    end
  end

`ifndef SYNTHESIS
  key_reaches_reduce :
  assert property (@(posedge clk) disable iff (!rst_n) key_valid |-> ##3 key_c_q);

  bubble_reaches_reduce :
  assert property (@(posedge clk) disable iff (!rst_n) !key_valid |-> ##3 !key_c_q);

  result_only_for_keys :
  assert property (@(posedge clk) disable iff (!rst_n) !key_c_q |-> res == '0);

  conflict_is_hit :
  assert property (@(posedge clk) disable iff (!rst_n) res.conflict |-> res.hit);

  uncorrectable_is_error :
  assert property (@(posedge clk) disable iff (!rst_n) res.err_uncorrectable |-> res.ecc_err);
`endif

endmodule
