module ery_pce_top #(
    parameter int unsigned SIZE = 0
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              s0_key_tvalid,
    output logic                              s0_key_tready,
    input  logic [        ery_pkg::KEY_W-1:0] s0_key_tdata,
    input  logic [      ery_pkg::TUSER_W-1:0] s0_key_tuser,
    input  logic                              s1_key_tvalid,
    output logic                              s1_key_tready,
    input  logic [        ery_pkg::KEY_W-1:0] s1_key_tdata,
    input  logic [      ery_pkg::TUSER_W-1:0] s1_key_tuser,
    output logic                              m0_res_tvalid,
    input  logic                              m0_res_tready,
    output logic [     ery_pkg::RESULT_W-1:0] m0_res_tdata,
    output logic                              m1_res_tvalid,
    input  logic                              m1_res_tready,
    output logic [     ery_pkg::RESULT_W-1:0] m1_res_tdata,
    output logic [     ery_pkg::AXI_ID_W-1:0] m_axi_awid,
    output logic [   ery_pkg::AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [                       7:0] m_axi_awlen,
    output logic [                       2:0] m_axi_awsize,
    output logic [                       1:0] m_axi_awburst,
    output logic                              m_axi_awlock,
    output logic [                       3:0] m_axi_awcache,
    output logic [                       2:0] m_axi_awprot,
    output logic                              m_axi_awvalid,
    input  logic                              m_axi_awready,
    output logic [   ery_pkg::AXI_DATA_W-1:0] m_axi_wdata,
    output logic [   ery_pkg::AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                              m_axi_wlast,
    output logic                              m_axi_wvalid,
    input  logic                              m_axi_wready,
    input  logic [     ery_pkg::AXI_ID_W-1:0] m_axi_bid,
    input  logic [                       1:0] m_axi_bresp,
    input  logic                              m_axi_bvalid,
    output logic                              m_axi_bready,
    output logic [     ery_pkg::AXI_ID_W-1:0] m_axi_arid,
    output logic [   ery_pkg::AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [                       7:0] m_axi_arlen,
    output logic [                       2:0] m_axi_arsize,
    output logic [                       1:0] m_axi_arburst,
    output logic                              m_axi_arlock,
    output logic [                       3:0] m_axi_arcache,
    output logic [                       2:0] m_axi_arprot,
    output logic                              m_axi_arvalid,
    input  logic                              m_axi_arready,
    input  logic [     ery_pkg::AXI_ID_W-1:0] m_axi_rid,
    input  logic [   ery_pkg::AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [                       1:0] m_axi_rresp,
    input  logic                              m_axi_rlast,
    input  logic                              m_axi_rvalid,
    output logic                              m_axi_rready,
    input  logic [  ery_pkg::AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [                       2:0] s_axil_awprot,
    input  logic                              s_axil_awvalid,
    output logic                              s_axil_awready,
    input  logic [  ery_pkg::AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [ery_pkg::AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input  logic                              s_axil_wvalid,
    output logic                              s_axil_wready,
    output logic [                       1:0] s_axil_bresp,
    output logic                              s_axil_bvalid,
    input  logic                              s_axil_bready,
    input  logic [  ery_pkg::AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [                       2:0] s_axil_arprot,
    input  logic                              s_axil_arvalid,
    output logic                              s_axil_arready,
    output logic [  ery_pkg::AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [                       1:0] s_axil_rresp,
    output logic                              s_axil_rvalid,
    input  logic                              s_axil_rready,
    output logic                              irq
);

  localparam ery_pkg::ery_cfg_t CFG = ery_pkg::cfg_of(SIZE);
  localparam int unsigned LANES = 2;
  localparam int unsigned WRITE_CLIENTS = 3;
  localparam int unsigned CLIENT_CPL = 0;
  localparam int unsigned CLIENT_READ = 1;
  localparam int unsigned CLIENT_EXPORT = 2;

  // reset copies, shared units first, then each lane's units
  localparam int unsigned RESET_REGS = 0;
  localparam int unsigned RESET_TIMESTAMP = 1;
  localparam int unsigned RESET_FETCH = 2;
  localparam int unsigned RESET_PARSE = 3;
  localparam int unsigned RESET_CPL = 4;
  localparam int unsigned RESET_READ_BACK = 5;
  localparam int unsigned RESET_EXPORT = 6;
  localparam int unsigned RESET_WRITE_ARB = 7;
  localparam int unsigned RESET_ERR_LOG = 8;
  localparam int unsigned RESET_SHARED = 9;
  localparam int unsigned RESET_TOKENS = 0;
  localparam int unsigned RESET_MASKS = 1;
  localparam int unsigned RESET_ADMIT = 2;
  localparam int unsigned RESET_LANE = 3;
  localparam int unsigned RESET_STATS = 4;
  localparam int unsigned RESET_PER_LANE = 5;
  localparam int unsigned RESET_COPIES = RESET_SHARED + LANES * RESET_PER_LANE;

  // port gates
  localparam int unsigned GATE_AXIL = 0;
  localparam int unsigned GATE_FETCH = 1;
  localparam int unsigned GATE_WRITE = 2;
  localparam int unsigned GATE_KEY = 3;
  localparam int unsigned GATE_RES = GATE_KEY + LANES;
  localparam int unsigned GATES = GATE_RES + LANES;

  if (!ery_pkg::cfg_ok(CFG)) begin : g_bad_config
    $error("ery_pce_top: configuration for SIZE %0d fails its checks", SIZE);
  end

  logic [RESET_COPIES-1:0] unit_rst_n;
  logic [GATES-1:0] gate_rst_n;
  // kept apart like the reset copies, one gate for each port group
  (* keep *) logic [GATES-1:0] port_open_q;

  ery_pkg::reg_cfg_t reg_cfg;
  ery_pkg::reg_status_t reg_status;
  ery_pkg::lane_events_t [LANES-1:0] lane_events;
  logic cmd_doorbell;
  logic cpl_doorbell;

  logic cmd_valid;
  logic cmd_ready;
  logic [ery_pkg::CMD_W-1:0] cmd_data;
  logic [15:0] cmd_index;
  logic cmd_bus_error;
  logic fetch_idle;
  logic parse_idle;
  logic cpl_idle;
  logic cpl_valid;
  logic cpl_ready;
  ery_pkg::cpl_t cpl_data;
  logic [15:0] cpl_credit;
  logic cpl_accepted;
  logic cpl_write_error;
  logic [15:0] cpl_write_error_index;
  logic [15:0] cmd_head;
  logic [15:0] cpl_tail;
  logic cpl_written;
  logic cmd_rejected;

  logic barrier_done;

  logic tok_push;
  ery_pkg::token_t tok_token;
  logic tok_space;
  logic tok_commit;
  logic tok_rollback;
  logic mask_push;
  logic [ery_pkg::KEY_W-1:0] mask_data;
  logic mask_space;
  logic read_req_valid;
  logic read_req_ready;
  ery_pkg::read_req_t read_req;
  logic read_done_valid;
  logic [ery_pkg::CPL_TAG_W-1:0] read_done_tag;
  logic read_done_error;
  logic read_write_error;

  logic [LANES-1:0] init_done;
  logic all_init_done;
  logic [LANES-1:0] lane_tok_space;
  logic [LANES-1:0] lane_mask_space;
  logic [LANES-1:0] release_valid;
  ery_pkg::token_exit_t [LANES-1:0] release_token;
  logic [ery_pkg::MAX_TREES_C-1:0] live_mask[LANES];

  logic [LANES-1:0] key_tvalid;
  logic [LANES-1:0] key_tready_held;
  logic [ery_pkg::KEY_W-1:0] key_tdata[LANES];
  logic [ery_pkg::TUSER_W-1:0] key_tuser[LANES];
  logic [LANES-1:0] res_tvalid_held;
  logic [LANES-1:0] res_tready;
  logic [ery_pkg::RESULT_W-1:0] res_tdata[LANES];

  logic s_axil_awready_held;
  logic s_axil_wready_held;
  logic s_axil_bvalid_held;
  logic s_axil_arready_held;
  logic s_axil_rvalid_held;
  logic m_axi_arvalid_held;
  logic m_axi_rready_held;
  logic m_axi_awvalid_held;
  logic m_axi_wvalid_held;
  logic m_axi_bready_held;
  logic unused_status;

  logic [31:0] timestamp_q;
  logic [31:0] prescale_q;
  logic elog_pop;
  ery_pkg::elog_status_t elog_status;

  ery_pkg::stats_op_t [LANES-1:0] stats_op;
  logic [LANES-1:0] stats_init_done;
  logic [LANES-1:0] lookup_event_valid;
  ery_pkg::elog_loc_t [LANES-1:0] lookup_event_loc;
  logic [LANES-1:0] scrub_event_valid;
  ery_pkg::elog_loc_t [LANES-1:0] scrub_event_loc;
  logic [LANES-1:0] scrub_corrected;
  logic [LANES-1:0] stats_event_valid;
  ery_pkg::elog_loc_t [LANES-1:0] stats_event_loc;
  logic [LANES-1:0] counter_read_valid;
  ery_pkg::counter_read_t [LANES-1:0] counter_read;
  logic [LANES-1:0] read_exit_valid;
  ery_pkg::token_exit_t [LANES-1:0] read_exit;
  logic [LANES-1:0] ovf_read_valid;
  ery_pkg::ovf_read_t [LANES-1:0] ovf_read;
  logic read_event_valid;
  ery_pkg::elog_loc_t read_event_loc;

  logic [LANES-1:0] sweep_req_valid;
  logic [LANES-1:0] sweep_req_ready;
  ery_pkg::sweep_req_t [LANES-1:0] sweep_req;
  logic [LANES-1:0] sweep_rsp_valid;
  ery_pkg::sweep_rsp_t [LANES-1:0] sweep_rsp;
  logic [LANES-1:0] flush_busy;
  logic [LANES-1:0][ery_pkg::FLOW_W-1:0] flush_flow;
  logic [LANES-1:0] flush_rsp_valid;
  ery_pkg::flush_counts_t [LANES-1:0] flush_rsp;
  logic [LANES-1:0] flush_gap_req;
  logic [LANES-1:0] flush_gap_bank;
  logic [LANES-1:0] gap_req;
  logic [LANES-1:0] gap_bank;
  logic [LANES-1:0] gap_grant;
  logic flush_done_valid;
  ery_pkg::flush_counts_t flush_done_counts;
  logic [15:0] exp_tail;
  logic record_written;
  logic export_idle;
  logic exp_write_error;
  logic [ery_pkg::FLOW_W-1:0] exp_write_error_flow;

  ery_pkg::axi_aw_t [WRITE_CLIENTS-1:0] client_aw;
  logic [WRITE_CLIENTS-1:0] client_awvalid;
  logic [WRITE_CLIENTS-1:0] client_awready;
  ery_pkg::axi_w_t [WRITE_CLIENTS-1:0] client_w;
  logic [WRITE_CLIENTS-1:0] client_wvalid;
  logic [WRITE_CLIENTS-1:0] client_wready;
  ery_pkg::axi_b_t client_b;
  logic [WRITE_CLIENTS-1:0] client_bvalid;
  logic [WRITE_CLIENTS-1:0] client_bready;
  ery_pkg::axi_aw_t write_aw;
  ery_pkg::axi_w_t write_w;

  // reset
  ery_rst_sync #(
      .COPIES(RESET_COPIES)
  ) u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(unit_rst_n)
  );

  // registers
  ery_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk           (clk),
      .rst_n         (unit_rst_n[RESET_REGS]),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready_held),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready_held),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid_held),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready_held),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid_held),
      .s_axil_rready (s_axil_rready),
      .cfg_o         (reg_cfg),
      .cmd_doorbell  (cmd_doorbell),
      .cpl_doorbell  (cpl_doorbell),
      .elog_pop      (elog_pop),
      .status_i      (reg_status),
      .lane_events_i (lane_events),
      .irq           (irq)
  );

  // register status
  // both lanes initialize in lockstep from one reset, and the block counts as initialized once
  // both are done
  assign all_init_done = &init_done;

  always_comb begin
    reg_status = '0;
    reg_status.init_done = all_init_done;
    reg_status.cmd_head = cmd_head;
    reg_status.cpl_tail = cpl_tail;
    reg_status.cpl_written = cpl_written;
    reg_status.cmd_rejected = cmd_rejected;
    reg_status.cmd_completed = cpl_written;
    reg_status.cpl_write_error = cpl_write_error;
    reg_status.cpl_write_error_index = cpl_write_error_index;
    reg_status.cmd_idle = fetch_idle && parse_idle && cpl_idle;
    reg_status.live_mask0 = live_mask[0];
    reg_status.live_mask1 = live_mask[1];
    reg_status.exp_tail = exp_tail;
    reg_status.export_idle = export_idle;
    reg_status.record_written = record_written;
    reg_status.exp_write_error = exp_write_error;
    reg_status.exp_write_error_flow = exp_write_error_flow;
    reg_status.read_write_error = read_write_error;
    reg_status.elog_entries = elog_status.entries;
    reg_status.elog_dropped = elog_status.dropped;
    reg_status.elog_loc = elog_status.loc;
    reg_status.elog_count = elog_status.count;
    reg_status.elog_time = elog_status.time_stamp;
    reg_status.ecc_corrected = elog_status.ecc_corrected;
    reg_status.ecc_uncorrected = elog_status.ecc_uncorrected;
    reg_status.elog_event = elog_status.irq_event;
  end

  // timestamp
  always_ff @(posedge clk or negedge unit_rst_n[RESET_TIMESTAMP]) begin
    if (!unit_rst_n[RESET_TIMESTAMP]) begin
      timestamp_q <= '0;
      prescale_q  <= '0;
    end else if (prescale_q >= reg_cfg.ts_prescale) begin
      timestamp_q <= timestamp_q + 1'b1;
      prescale_q  <= '0;
    end else begin
      prescale_q <= prescale_q + 1'b1;
    end
  end

  // command fetch
  ery_cmd_fetch #(
      .CFG(CFG)
  ) u_cmd_fetch (
      .clk          (clk),
      .rst_n        (unit_rst_n[RESET_FETCH]),
      .reg_cfg      (reg_cfg),
      .init_done    (all_init_done),
      .cpl_credit   (cpl_credit),
      .cpl_accepted (cpl_accepted),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid_held),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready_held),
      .cmd_valid    (cmd_valid),
      .cmd_ready    (cmd_ready),
      .cmd_data     (cmd_data),
      .cmd_index    (cmd_index),
      .cmd_bus_error(cmd_bus_error),
      .cmd_head     (cmd_head),
      .idle         (fetch_idle)
  );

  // command parse
  ery_cmd_parse #(
      .CFG(CFG)
  ) u_cmd_parse (
      .clk           (clk),
      .rst_n         (unit_rst_n[RESET_PARSE]),
      .inject_en     (reg_cfg.inject_en),
      .cmd_valid     (cmd_valid),
      .cmd_ready     (cmd_ready),
      .cmd_data      (cmd_data),
      .cmd_index     (cmd_index),
      .cmd_bus_error (cmd_bus_error),
      .barrier_done  (barrier_done),
      .tok_push      (tok_push),
      .tok_token     (tok_token),
      .tok_space     (tok_space),
      .tok_commit    (tok_commit),
      .tok_rollback  (tok_rollback),
      .mask_push     (mask_push),
      .mask_data     (mask_data),
      .mask_space    (mask_space),
      .read_req_valid(read_req_valid),
      .read_req_ready(read_req_ready),
      .read_req      (read_req),
      .cpl_valid     (cpl_valid),
      .cpl_ready     (cpl_ready),
      .cpl_data      (cpl_data),
      .idle          (parse_idle)
  );

  // completions
  ery_cmd_cpl #(
      .CFG(CFG)
  ) u_cmd_cpl (
      .clk                  (clk),
      .rst_n                (unit_rst_n[RESET_CPL]),
      .reg_cfg              (reg_cfg),
      .cpl_valid            (cpl_valid),
      .cpl_ready            (cpl_ready),
      .cpl_data             (cpl_data),
      .release_valid        (release_valid),
      .release_i            (release_token),
      .flush_done_valid     (flush_done_valid),
      .flush_done_counts    (flush_done_counts),
      .read_done_valid      (read_done_valid),
      .read_done_tag        (read_done_tag),
      .read_done_error      (read_done_error),
      .barrier_done         (barrier_done),
      .m_axi_awid           (client_aw[CLIENT_CPL].id),
      .m_axi_awaddr         (client_aw[CLIENT_CPL].addr),
      .m_axi_awlen          (client_aw[CLIENT_CPL].len),
      .m_axi_awsize         (client_aw[CLIENT_CPL].size),
      .m_axi_awburst        (client_aw[CLIENT_CPL].burst),
      .m_axi_awlock         (client_aw[CLIENT_CPL].lock),
      .m_axi_awcache        (client_aw[CLIENT_CPL].cache),
      .m_axi_awprot         (client_aw[CLIENT_CPL].prot),
      .m_axi_awvalid        (client_awvalid[CLIENT_CPL]),
      .m_axi_awready        (client_awready[CLIENT_CPL]),
      .m_axi_wdata          (client_w[CLIENT_CPL].data),
      .m_axi_wstrb          (client_w[CLIENT_CPL].strb),
      .m_axi_wlast          (client_w[CLIENT_CPL].last),
      .m_axi_wvalid         (client_wvalid[CLIENT_CPL]),
      .m_axi_wready         (client_wready[CLIENT_CPL]),
      .m_axi_bid            (client_b.id),
      .m_axi_bresp          (client_b.resp),
      .m_axi_bvalid         (client_bvalid[CLIENT_CPL]),
      .m_axi_bready         (client_bready[CLIENT_CPL]),
      .cpl_credit           (cpl_credit),
      .cpl_accepted         (cpl_accepted),
      .cpl_tail             (cpl_tail),
      .cpl_written          (cpl_written),
      .cmd_rejected         (cmd_rejected),
      .cpl_write_error      (cpl_write_error),
      .cpl_write_error_index(cpl_write_error_index),
      .idle                 (cpl_idle)
  );

  // read-back
  ery_read_back #(
      .CFG(CFG)
  ) u_read_back (
      .clk               (clk),
      .rst_n             (unit_rst_n[RESET_READ_BACK]),
      .read_req_valid    (read_req_valid),
      .read_req_ready    (read_req_ready),
      .read_req          (read_req),
      .read_exit_valid   (read_exit_valid),
      .read_exit         (read_exit),
      .ovf_read_valid    (ovf_read_valid),
      .ovf_read          (ovf_read),
      .counter_read_valid(counter_read_valid),
      .counter_read      (counter_read),
      .m_aw              (client_aw[CLIENT_READ]),
      .m_awvalid         (client_awvalid[CLIENT_READ]),
      .m_awready         (client_awready[CLIENT_READ]),
      .m_w               (client_w[CLIENT_READ]),
      .m_wvalid          (client_wvalid[CLIENT_READ]),
      .m_wready          (client_wready[CLIENT_READ]),
      .m_b               (client_b),
      .m_bvalid          (client_bvalid[CLIENT_READ]),
      .m_bready          (client_bready[CLIENT_READ]),
      .read_done_valid   (read_done_valid),
      .read_done_tag     (read_done_tag),
      .read_done_error   (read_done_error),
      .write_error       (read_write_error),
      .err_valid         (read_event_valid),
      .err_loc           (read_event_loc)
  );

  // statistics export
  ery_export #(
      .CFG(CFG)
  ) u_export (
      .clk              (clk),
      .rst_n            (unit_rst_n[RESET_EXPORT]),
      .enable           (reg_cfg.enable),
      .init_done        (all_init_done),
      .sweep_period     (reg_cfg.sweep_period),
      .exp_base         (reg_cfg.exp_base),
      .exp_size_log2    (reg_cfg.exp_size_log2),
      .exp_head         (reg_cfg.exp_head),
      .exp_tail         (exp_tail),
      .record_written   (record_written),
      .idle             (export_idle),
      .sweep_req_valid  (sweep_req_valid),
      .sweep_req_ready  (sweep_req_ready),
      .sweep_req        (sweep_req),
      .sweep_rsp_valid  (sweep_rsp_valid),
      .sweep_rsp        (sweep_rsp),
      .flush_busy       (flush_busy),
      .flush_flow       (flush_flow),
      .flush_rsp_valid  (flush_rsp_valid),
      .flush_rsp        (flush_rsp),
      .flush_gap_req    (flush_gap_req),
      .flush_gap_bank   (flush_gap_bank),
      .gap_req          (gap_req),
      .gap_bank         (gap_bank),
      .gap_grant        (gap_grant),
      .flush_done_valid (flush_done_valid),
      .flush_done_counts(flush_done_counts),
      .m_aw             (client_aw[CLIENT_EXPORT]),
      .m_awvalid        (client_awvalid[CLIENT_EXPORT]),
      .m_awready        (client_awready[CLIENT_EXPORT]),
      .m_w              (client_w[CLIENT_EXPORT]),
      .m_wvalid         (client_wvalid[CLIENT_EXPORT]),
      .m_wready         (client_wready[CLIENT_EXPORT]),
      .m_b              (client_b),
      .m_bvalid         (client_bvalid[CLIENT_EXPORT]),
      .m_bready         (client_bready[CLIENT_EXPORT]),
      .write_error      (exp_write_error),
      .write_error_flow (exp_write_error_flow)
  );

  // write channel
  ery_axi_wr_arb #(
      .CLIENTS(WRITE_CLIENTS)
  ) u_axi_wr_arb (
      .clk           (clk),
      .rst_n         (unit_rst_n[RESET_WRITE_ARB]),
      .client_aw     (client_aw),
      .client_awvalid(client_awvalid),
      .client_awready(client_awready),
      .client_w      (client_w),
      .client_wvalid (client_wvalid),
      .client_wready (client_wready),
      .client_b      (client_b),
      .client_bvalid (client_bvalid),
      .client_bready (client_bready),
      .m_aw          (write_aw),
      .m_awvalid     (m_axi_awvalid_held),
      .m_awready     (m_axi_awready),
      .m_w           (write_w),
      .m_wvalid      (m_axi_wvalid_held),
      .m_wready      (m_axi_wready),
      .m_b           ('{id: m_axi_bid, resp: m_axi_bresp}),
      .m_bvalid      (m_axi_bvalid),
      .m_bready      (m_axi_bready_held)
  );

  assign m_axi_awid = write_aw.id;
  assign m_axi_awaddr = write_aw.addr;
  assign m_axi_awlen = write_aw.len;
  assign m_axi_awsize = write_aw.size;
  assign m_axi_awburst = write_aw.burst;
  assign m_axi_awlock = write_aw.lock;
  assign m_axi_awcache = write_aw.cache;
  assign m_axi_awprot = write_aw.prot;
  assign m_axi_wdata = write_w.data;
  assign m_axi_wstrb = write_w.strb;
  assign m_axi_wlast = write_w.last;

  // error log
  ery_err_log #(
      .PORTS(3 * LANES + 1),
      .LANES(LANES)
  ) u_err_log (
      .clk        (clk),
      .rst_n      (unit_rst_n[RESET_ERR_LOG]),
      .event_valid({read_event_valid, stats_event_valid, scrub_event_valid, lookup_event_valid}),
      .event_loc  ({read_event_loc, stats_event_loc, scrub_event_loc, lookup_event_loc}),
      .corrected  (scrub_corrected),
      .timestamp  (timestamp_q),
      .pop        (elog_pop),
      .status_o   (elog_status)
  );

  // token fifo pair
  // the parser sees space only when both fifos have it, so every token lands in both lanes in
  // the same cycle, and commit and rollback act on both together. the mask fifos of overflow
  // writes follow the token fifos in the same way.
  assign tok_space = &lane_tok_space;
  assign mask_space = &lane_mask_space;

  // lane ports
  assign key_tvalid = {s1_key_tvalid, s0_key_tvalid};
  assign key_tdata[0] = s0_key_tdata;
  assign key_tdata[1] = s1_key_tdata;
  assign key_tuser[0] = s0_key_tuser;
  assign key_tuser[1] = s1_key_tuser;
  assign res_tready = {m1_res_tready, m0_res_tready};
  assign m0_res_tdata = res_tdata[0];
  assign m1_res_tdata = res_tdata[1];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int unsigned LANE_RESET = RESET_SHARED + lane * RESET_PER_LANE;

    logic                                 tok_valid;
    ery_pkg::token_t                      tok_head;
    logic                                 tok_pop;
    ery_pkg::slot_t                       lane_slot;
    logic                                 res_credit_return;
    logic                                 phase;
    logic                                 scrub_valid;
    logic                                 scrub_urgent;
    ery_pkg::slot_t                       scrub_slot;
    logic                                 scrub_ready;
    logic                                 mask_valid;
    logic            [ery_pkg::KEY_W-1:0] mask_head;
    logic                                 mask_pop;

    // tokens
    ery_token_fifo #(
        .CFG(CFG)
    ) u_tokens (
        .clk       (clk),
        .rst_n     (unit_rst_n[LANE_RESET+RESET_TOKENS]),
        .push_valid(tok_push),
        .push_token(tok_token),
        .push_ready(lane_tok_space[lane]),
        .commit    (tok_commit),
        .rollback  (tok_rollback),
        .head_valid(tok_valid),
        .head      (tok_head),
        .pop       (tok_pop)
    );

    // overflow masks
    ery_ovf_mask_fifo #(
        .CFG(CFG)
    ) u_masks (
        .clk       (clk),
        .rst_n     (unit_rst_n[LANE_RESET+RESET_MASKS]),
        .push_valid(mask_push),
        .push_mask (mask_data),
        .push_ready(lane_mask_space[lane]),
        .commit    (tok_commit),
        .rollback  (tok_rollback),
        .head_valid(mask_valid),
        .head      (mask_head),
        .pop       (mask_pop)
    );

    // admission
    ery_admit #(
        .CFG(CFG)
    ) u_admit (
        .clk              (clk),
        .rst_n            (unit_rst_n[LANE_RESET+RESET_ADMIT]),
        .s_key_tvalid     (key_tvalid[lane]),
        .s_key_tready     (key_tready_held[lane]),
        .s_key_tdata      (key_tdata[lane]),
        .s_key_tuser      (key_tuser[lane]),
        .tok_valid        (tok_valid),
        .tok_head         (tok_head),
        .tok_pop          (tok_pop),
        .res_credit_return(res_credit_return),
        .token_share      (reg_cfg.token_share),
        .maint_share      (reg_cfg.maint_share),
        .tables_init_done (&stats_init_done),
        .init_done        (init_done[lane]),
        .scrub_valid      (scrub_valid),
        .scrub_urgent     (scrub_urgent),
        .scrub_slot       (scrub_slot),
        .scrub_ready      (scrub_ready),
        .gap_req          (gap_req[lane]),
        .gap_bank         (gap_bank[lane]),
        .gap_grant        (gap_grant[lane]),
        .phase_o          (phase),
        .slot_out         (lane_slot)
    );

    // pipeline
    ery_lane #(
        .CFG (CFG),
        .LANE(lane)
    ) u_lane (
        .clk               (clk),
        .rst_n             (unit_rst_n[LANE_RESET+RESET_LANE]),
        .slot_i            (lane_slot),
        .m_res_tvalid      (res_tvalid_held[lane]),
        .m_res_tready      (res_tready[lane]),
        .m_res_tdata       (res_tdata[lane]),
        .res_credit_return (res_credit_return),
        .release_valid     (release_valid[lane]),
        .release_o         (release_token[lane]),
        .read_exit_valid   (read_exit_valid[lane]),
        .read_exit_o       (read_exit[lane]),
        .ovf_mask_valid    (mask_valid),
        .ovf_mask          (mask_head),
        .ovf_mask_pop      (mask_pop),
        .ovf_read_valid    (ovf_read_valid[lane]),
        .ovf_read_o        (ovf_read[lane]),
        .live_mask_o       (live_mask[lane]),
        .events_o          (lane_events[lane]),
        .scrub_period      (reg_cfg.scrub_period),
        .scrub_walk        (reg_cfg.scrub_walk),
        .init_done         (init_done[lane]),
        .scrub_valid       (scrub_valid),
        .scrub_urgent      (scrub_urgent),
        .scrub_slot        (scrub_slot),
        .scrub_ready       (scrub_ready),
        .scrub_event_valid (scrub_event_valid[lane]),
        .scrub_event_loc   (scrub_event_loc[lane]),
        .scrub_corrected   (scrub_corrected[lane]),
        .stats_op_o        (stats_op[lane]),
        .lookup_event_valid(lookup_event_valid[lane]),
        .lookup_event_loc  (lookup_event_loc[lane])
    );

    // flow counters
    ery_stats #(
        .CFG (CFG),
        .LANE(lane)
    ) u_stats (
        .clk               (clk),
        .rst_n             (unit_rst_n[LANE_RESET+RESET_STATS]),
        .phase_i           (phase),
        .timestamp_i       (timestamp_q),
        .stats_op_i        (stats_op[lane]),
        .init_done         (stats_init_done[lane]),
        .sweep_req_valid   (sweep_req_valid[lane]),
        .sweep_req_ready   (sweep_req_ready[lane]),
        .sweep_req         (sweep_req[lane]),
        .sweep_rsp_valid   (sweep_rsp_valid[lane]),
        .sweep_rsp         (sweep_rsp[lane]),
        .flush_busy        (flush_busy[lane]),
        .flush_flow        (flush_flow[lane]),
        .flush_gap_req     (flush_gap_req[lane]),
        .flush_gap_bank    (flush_gap_bank[lane]),
        .flush_rsp_valid   (flush_rsp_valid[lane]),
        .flush_rsp         (flush_rsp[lane]),
        .err_valid         (stats_event_valid[lane]),
        .err_loc           (stats_event_loc[lane]),
        .counter_read_valid(counter_read_valid[lane]),
        .counter_read      (counter_read[lane])
    );
  end

  // port gates
  // each gate is cleared with the unit behind its port and set on the first edge after the release,
  // so that no output is driven through a reset net
  assign gate_rst_n[GATE_AXIL]  = unit_rst_n[RESET_REGS];
  assign gate_rst_n[GATE_FETCH] = unit_rst_n[RESET_FETCH];
  assign gate_rst_n[GATE_WRITE] = unit_rst_n[RESET_WRITE_ARB];
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_gate
    localparam int unsigned LANE_RESET = RESET_SHARED + lane * RESET_PER_LANE;

    assign gate_rst_n[GATE_KEY+lane] = unit_rst_n[LANE_RESET+RESET_ADMIT];
    assign gate_rst_n[GATE_RES+lane] = unit_rst_n[LANE_RESET+RESET_LANE];
  end

  for (genvar gate = 0; gate < GATES; gate++) begin : g_gate
    always_ff @(posedge clk or negedge gate_rst_n[gate]) begin
      if (!gate_rst_n[gate]) begin
        port_open_q[gate] <= 1'b0;
      end else begin
        port_open_q[gate] <= 1'b1;
      end
    end
  end

  // port handshakes
  assign s_axil_awready = s_axil_awready_held && port_open_q[GATE_AXIL];
  assign s_axil_wready  = s_axil_wready_held && port_open_q[GATE_AXIL];
  assign s_axil_bvalid  = s_axil_bvalid_held && port_open_q[GATE_AXIL];
  assign s_axil_arready = s_axil_arready_held && port_open_q[GATE_AXIL];
  assign s_axil_rvalid  = s_axil_rvalid_held && port_open_q[GATE_AXIL];
  assign m_axi_arvalid  = m_axi_arvalid_held && port_open_q[GATE_FETCH];
  assign m_axi_rready   = m_axi_rready_held && port_open_q[GATE_FETCH];
  assign m_axi_awvalid  = m_axi_awvalid_held && port_open_q[GATE_WRITE];
  assign m_axi_wvalid   = m_axi_wvalid_held && port_open_q[GATE_WRITE];
  assign m_axi_bready   = m_axi_bready_held && port_open_q[GATE_WRITE];
  assign s0_key_tready  = key_tready_held[0] && port_open_q[GATE_KEY];
  assign s1_key_tready  = key_tready_held[1] && port_open_q[GATE_KEY+1];
  assign m0_res_tvalid  = res_tvalid_held[0] && port_open_q[GATE_RES];
  assign m1_res_tvalid  = res_tvalid_held[1] && port_open_q[GATE_RES+1];

  // fetch and completions follow the ring indices in reg_cfg and need no doorbell pulse
  assign unused_status  = ^{cmd_doorbell, cpl_doorbell};

`ifndef SYNTHESIS
  tokens_enter_both_lanes :
  assert property (@(posedge clk) disable iff (!unit_rst_n[RESET_PARSE]) tok_push |-> &lane_tok_space);

  masks_enter_both_lanes :
  assert property (@(posedge clk) disable iff (!unit_rst_n[RESET_PARSE])
      mask_push |-> tok_push && &lane_mask_space && &lane_tok_space);

  lanes_initialize_together :
  assert property (@(posedge clk) disable iff (!unit_rst_n[RESET_PARSE]) init_done[0] == init_done[1]);
`endif

endmodule
