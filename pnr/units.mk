# units laid out one by one, largest first: the instance path of each below ery_pce_top, and the units that are taken
# out of it (HOLLOW) because they have layouts of their own
PNR_UNITS := overflow tree export lane read_back cmd_cpl cmd_parse err_log stats merge scrub \
  cmd_fetch regs tokens admit masks axi_wr_arb top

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

# lane 0 stands for both lanes, and its tree 0 for every tree, because the copies differ only in the
# constant lane and tree numbers that they compare tokens with and put in error locations
tokens_PATH := g_lane[0].u_tokens
masks_PATH := g_lane[0].u_masks
admit_PATH := g_lane[0].u_admit
stats_PATH := g_lane[0].u_stats
lane_PATH := g_lane[0].u_lane
lane_HOLLOW := 1
tree_PATH := g_lane[0].u_lane/g_tree[0].u_tree
overflow_PATH := g_lane[0].u_lane/u_overflow
scrub_PATH := g_lane[0].u_lane/u_scrub
merge_PATH := g_lane[0].u_lane/u_merge
