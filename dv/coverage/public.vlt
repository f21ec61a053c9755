`verilator_config

// ports of the top, driven and sampled by the testbench
public_flat_rw -module "ery_pce_top" -var "clk"
public_flat_rw -module "ery_pce_top" -var "rst_n"
public_flat_rw -module "ery_pce_top" -var "s0_key_tvalid"
public_flat_rw -module "ery_pce_top" -var "s0_key_tdata"
public_flat_rw -module "ery_pce_top" -var "s0_key_tuser"
public_flat_rw -module "ery_pce_top" -var "s1_key_tvalid"
public_flat_rw -module "ery_pce_top" -var "s1_key_tdata"
public_flat_rw -module "ery_pce_top" -var "s1_key_tuser"
public_flat_rw -module "ery_pce_top" -var "m0_res_tready"
public_flat_rw -module "ery_pce_top" -var "m1_res_tready"
public_flat_rw -module "ery_pce_top" -var "m_axi_awready"
public_flat_rw -module "ery_pce_top" -var "m_axi_wready"
public_flat_rw -module "ery_pce_top" -var "m_axi_bid"
public_flat_rw -module "ery_pce_top" -var "m_axi_bresp"
public_flat_rw -module "ery_pce_top" -var "m_axi_bvalid"
public_flat_rw -module "ery_pce_top" -var "m_axi_arready"
public_flat_rw -module "ery_pce_top" -var "m_axi_rid"
public_flat_rw -module "ery_pce_top" -var "m_axi_rdata"
public_flat_rw -module "ery_pce_top" -var "m_axi_rresp"
public_flat_rw -module "ery_pce_top" -var "m_axi_rlast"
public_flat_rw -module "ery_pce_top" -var "m_axi_rvalid"
public_flat_rw -module "ery_pce_top" -var "s_axil_awaddr"
public_flat_rw -module "ery_pce_top" -var "s_axil_awprot"
public_flat_rw -module "ery_pce_top" -var "s_axil_awvalid"
public_flat_rw -module "ery_pce_top" -var "s_axil_wdata"
public_flat_rw -module "ery_pce_top" -var "s_axil_wstrb"
public_flat_rw -module "ery_pce_top" -var "s_axil_wvalid"
public_flat_rw -module "ery_pce_top" -var "s_axil_bready"
public_flat_rw -module "ery_pce_top" -var "s_axil_araddr"
public_flat_rw -module "ery_pce_top" -var "s_axil_arprot"
public_flat_rw -module "ery_pce_top" -var "s_axil_arvalid"
public_flat_rw -module "ery_pce_top" -var "s_axil_rready"
public_flat_rd -module "ery_pce_top" -var "s0_key_tready"
public_flat_rd -module "ery_pce_top" -var "s1_key_tready"
public_flat_rd -module "ery_pce_top" -var "m0_res_tvalid"
public_flat_rd -module "ery_pce_top" -var "m0_res_tdata"
public_flat_rd -module "ery_pce_top" -var "m1_res_tvalid"
public_flat_rd -module "ery_pce_top" -var "m1_res_tdata"
public_flat_rd -module "ery_pce_top" -var "m_axi_awid"
public_flat_rd -module "ery_pce_top" -var "m_axi_awaddr"
public_flat_rd -module "ery_pce_top" -var "m_axi_awlen"
public_flat_rd -module "ery_pce_top" -var "m_axi_awsize"
public_flat_rd -module "ery_pce_top" -var "m_axi_awburst"
public_flat_rd -module "ery_pce_top" -var "m_axi_awlock"
public_flat_rd -module "ery_pce_top" -var "m_axi_awcache"
public_flat_rd -module "ery_pce_top" -var "m_axi_awprot"
public_flat_rd -module "ery_pce_top" -var "m_axi_awvalid"
public_flat_rd -module "ery_pce_top" -var "m_axi_wdata"
public_flat_rd -module "ery_pce_top" -var "m_axi_wstrb"
public_flat_rd -module "ery_pce_top" -var "m_axi_wlast"
public_flat_rd -module "ery_pce_top" -var "m_axi_wvalid"
public_flat_rd -module "ery_pce_top" -var "m_axi_bready"
public_flat_rd -module "ery_pce_top" -var "m_axi_arid"
public_flat_rd -module "ery_pce_top" -var "m_axi_araddr"
public_flat_rd -module "ery_pce_top" -var "m_axi_arlen"
public_flat_rd -module "ery_pce_top" -var "m_axi_arsize"
public_flat_rd -module "ery_pce_top" -var "m_axi_arburst"
public_flat_rd -module "ery_pce_top" -var "m_axi_arlock"
public_flat_rd -module "ery_pce_top" -var "m_axi_arcache"
public_flat_rd -module "ery_pce_top" -var "m_axi_arprot"
public_flat_rd -module "ery_pce_top" -var "m_axi_arvalid"
public_flat_rd -module "ery_pce_top" -var "m_axi_rready"
public_flat_rd -module "ery_pce_top" -var "s_axil_awready"
public_flat_rd -module "ery_pce_top" -var "s_axil_wready"
public_flat_rd -module "ery_pce_top" -var "s_axil_bresp"
public_flat_rd -module "ery_pce_top" -var "s_axil_bvalid"
public_flat_rd -module "ery_pce_top" -var "s_axil_arready"
public_flat_rd -module "ery_pce_top" -var "s_axil_rdata"
public_flat_rd -module "ery_pce_top" -var "s_axil_rresp"
public_flat_rd -module "ery_pce_top" -var "s_axil_rvalid"
public_flat_rd -module "ery_pce_top" -var "irq"
public_flat_rd -module "ery_pce_top" -var "SIZE"

// units that the cover probes find by their ports
public_flat_rd -module "ery_token_fifo" -var "push_token"
public_flat_rd -module "ery_token_fifo" -var "commit"
public_flat_rd -module "ery_token_fifo" -var "rollback"
public_flat_rd -module "ery_token_fifo" -var "push_ready"
public_flat_rd -module "ery_ovf_mask_fifo" -var "push_mask"
public_flat_rd -module "ery_ovf_mask_fifo" -var "commit"
public_flat_rd -module "ery_ovf_mask_fifo" -var "rollback"
public_flat_rd -module "ery_ovf_mask_fifo" -var "push_ready"
public_flat_rd -module "ery_cmd_cpl" -var "cpl_credit"
public_flat_rd -module "ery_cmd_cpl" -var "barrier_done"
public_flat_rd -module "ery_cmd_cpl" -var "cpl_ready"
public_flat_rd -module "ery_read_back" -var "read_req_ready"
public_flat_rd -module "ery_read_back" -var "read_done_tag"
public_flat_rd -module "ery_read_back" -var "counter_read_valid"
public_flat_rd -module "ery_admit" -var "gap_grant"
public_flat_rd -module "ery_admit" -var "scrub_ready"
public_flat_rd -module "ery_admit" -var "phase_o"
public_flat_rd -module "ery_admit" -var "tok_pop"
public_flat_rd -module "ery_admit" -var "scrub_valid"
public_flat_rd -module "ery_admit" -var "gap_req"
public_flat_rd -module "ery_admit" -var "gap_bank"
public_flat_rd -module "ery_lane" -var "scrub_corrected"
public_flat_rd -module "ery_lane" -var "stats_op_o"
public_flat_rd -module "ery_lane" -var "live_mask_o"
public_flat_rd -module "ery_lane" -var "scrub_event_valid"
public_flat_rd -module "ery_lane" -var "scrub_event_loc"
public_flat_rd -module "ery_regs" -var "lane_events_i"
public_flat_rd -module "ery_regs" -var "cmd_doorbell"
public_flat_rd -module "ery_regs" -var "elog_pop"
public_flat_rd -module "ery_err_log" -var "event_loc"
public_flat_rd -module "ery_err_log" -var "corrected"
public_flat_rd -module "ery_err_log" -var "status_o"
public_flat_rd -module "ery_err_log" -var "pop"
public_flat_rd -module "ery_stats" -var "stats_op_i"
public_flat_rd -module "ery_stats" -var "sweep_req_ready"
public_flat_rd -module "ery_stats" -var "flush_gap_bank"
public_flat_rd -module "ery_stats" -var "counter_read"
public_flat_rd -module "ery_stats" -var "phase_i"
public_flat_rd -module "ery_stats" -var "sweep_req_valid"
public_flat_rd -module "ery_stats" -var "sweep_req"
public_flat_rd -module "ery_stats" -var "LANE"

// registers that tests plant near their limits
public_flat_rw -module "ery_admit" -var "stamp_q"
public_flat_rw -module "ery_regs" -var "lane_count_q"
public_flat_rw -module "ery_regs" -var "cmd_count_q"
public_flat_rw -module "ery_regs" -var "cmd_errors_q"
public_flat_rw -module "ery_err_log" -var "entry_count_q"
public_flat_rw -module "ery_err_log" -var "dropped_q"
public_flat_rw -module "ery_err_log" -var "ecc_uncorrected_q"
public_flat_rw -module "ery_stats" -var "model_check_en"
public_flat_rw -module "ery_overflow" -var "table_q"

// macro models, written to plant counts and ECC errors
public_flat_rd -module "ery_ram_sp" -var "TILE_W"
public_flat_rd -module "ery_ram_sp" -var "TILE_D"
public_flat_rd -module "ery_ram_sp" -var "COLS"
public_flat_rw -module "ery_sim_ram_1p" -var "mem"
public_flat_rw -module "ery_sim_ram_2p" -var "mem"

// unit testbenches, whose own signals the unit tests drive; a genvar declared in a loop header would be
// public too and turn its generate array into a plain scope, so the testbenches declare theirs apart
public_flat_rw -module "ery_*_tb" -var "*"

// one constant of the package keeps its scope, and with it the coverage points of its functions
public_flat_rd -module "ery_pkg" -var "KEY_W"
