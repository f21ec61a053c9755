# units laid out one by one, largest first: the instance path of each below ery_pce_top, and the units that are taken
# out of it (HOLLOW) because they have layouts of their own
PNR_UNITS := overflow overflow_1 tree tree_0_1 tree_0_2 tree_0_3 tree_1_0 tree_1_1 tree_1_2 tree_1_3 export \
  lane lane_1 read_back cmd_cpl cmd_parse err_log stats stats_1 merge merge_1 scrub scrub_1 cmd_fetch regs \
  tokens tokens_1 admit admit_1 masks masks_1 axi_wr_arb top

# modules that synthesis keeps apart, with the ports of their text
PNR_KEEP := ery_regs ery_cmd_fetch ery_cmd_parse ery_cmd_cpl ery_read_back ery_export ery_axi_wr_arb \
  ery_err_log ery_token_fifo ery_ovf_mask_fifo ery_admit ery_stats ery_lane ery_tree ery_overflow \
  ery_scrub ery_merge

top_PATH :=
top_HOLLOW := 1
regs_PATH := u_regs
cmd_fetch_PATH := u_cmd_fetch
cmd_parse_PATH := u_cmd_parse
cmd_cpl_PATH := u_cmd_cpl
read_back_PATH := u_read_back
export_PATH := u_export
axi_wr_arb_PATH := u_axi_wr_arb
err_log_PATH := u_err_log

# Every instance has a layout of its own, also where two differ only in the constant lane and tree
# numbers. Names without a suffix are lane 0 and its tree 0, _1 marks lane 1, and a tree's suffix gives
# its lane and then its tree.
tokens_PATH := g_lane[0].u_tokens
masks_PATH := g_lane[0].u_masks
admit_PATH := g_lane[0].u_admit
stats_PATH := g_lane[0].u_stats
lane_PATH := g_lane[0].u_lane
lane_HOLLOW := 1
tree_PATH := g_lane[0].u_lane/g_tree[0].u_tree
tree_0_1_PATH := g_lane[0].u_lane/g_tree[1].u_tree
tree_0_2_PATH := g_lane[0].u_lane/g_tree[2].u_tree
tree_0_3_PATH := g_lane[0].u_lane/g_tree[3].u_tree
overflow_PATH := g_lane[0].u_lane/u_overflow
scrub_PATH := g_lane[0].u_lane/u_scrub
merge_PATH := g_lane[0].u_lane/u_merge

tokens_1_PATH := g_lane[1].u_tokens
masks_1_PATH := g_lane[1].u_masks
admit_1_PATH := g_lane[1].u_admit
stats_1_PATH := g_lane[1].u_stats
lane_1_PATH := g_lane[1].u_lane
lane_1_HOLLOW := 1
tree_1_0_PATH := g_lane[1].u_lane/g_tree[0].u_tree
tree_1_1_PATH := g_lane[1].u_lane/g_tree[1].u_tree
tree_1_2_PATH := g_lane[1].u_lane/g_tree[2].u_tree
tree_1_3_PATH := g_lane[1].u_lane/g_tree[3].u_tree
overflow_1_PATH := g_lane[1].u_lane/u_overflow
scrub_1_PATH := g_lane[1].u_lane/u_scrub
merge_1_PATH := g_lane[1].u_lane/u_merge
