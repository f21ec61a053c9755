ery_pkg.sv
ery_rst_sync.sv
ery_fifo.sv
ery_ram_sp.sv
ery_ram_2p.sv
ery_secded_enc.sv
ery_secded_dec.sv
ery_token_fifo.sv
ery_ovf_mask_fifo.sv
ery_admit.sv
ery_root_stage.sv
ery_node_stage.sv
ery_leaf_stage.sv
ery_tree.sv
ery_stats_select.sv
ery_stats_rmw.sv
ery_stats.sv
ery_overflow_match.sv
ery_overflow.sv
ery_merge.sv
ery_lane.sv
ery_scrub.sv
ery_err_log.sv
ery_cmd_fetch.sv
ery_cmd_check.sv
ery_cmd_token.sv
ery_cmd_parse.sv
ery_cmd_cpl.sv
ery_axi_wr_arb.sv
ery_read_back_decode.sv
ery_read_back.sv
ery_export_sum.sv
ery_export_gap.sv
ery_export_write.sv
ery_export.sv
ery_regs.sv
ery_pce_top.sv
