module ery_cmd_cpl_tb #(
    parameter int unsigned SIZE = 1
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [ 63:0] cpl_base,
    input  logic [  4:0] cpl_size_log2,
    input  logic [ 15:0] cpl_head,
    input  logic         cpl_valid,
    output logic         cpl_ready,
    input  logic [ 15:0] cpl_cmd_id,
    input  logic [  7:0] cpl_status,
    input  logic [  6:0] cpl_opcode,
    input  logic         cpl_pair,
    input  logic         read_done_valid,
    input  logic [  6:0] read_done_tag,
    input  logic         read_done_error,
    input  logic [  1:0] release_valid,
    input  logic [  2:0] release_op,
    input  logic         flush_done_valid,
    input  logic         flush_error,
    input  logic [ 31:0] flush_packets,
    input  logic [ 63:0] flush_bytes,
    output logic         barrier_done,
    output logic [  3:0] awid,
    output logic [ 63:0] awaddr,
    output logic [  7:0] awlen,
    output logic [  2:0] awsize,
    output logic [  1:0] awburst,
    output logic         awvalid,
    input  logic         awready,
    output logic [255:0] wdata,
    output logic [ 31:0] wstrb,
    output logic         wlast,
    output logic         wvalid,
    input  logic         wready,
    input  logic [  3:0] bid,
    input  logic [  1:0] bresp,
    input  logic         bvalid,
    output logic         bready,
    output logic [ 15:0] cpl_credit,
    output logic         cpl_accepted,
    output logic [ 15:0] cpl_tail,
    output logic         cpl_written,
    output logic         cpl_write_error,
    output logic [ 15:0] cpl_write_error_index,
    output logic         idle
);

  localparam ery_pkg::ery_cfg_t CFG = ery_pkg::cfg_of(SIZE);

  ery_pkg::reg_cfg_t            reg_cfg;
  ery_pkg::cpl_t                record;
  ery_pkg::token_exit_t   [1:0] release_i;
  ery_pkg::flush_counts_t       flush_counts;
  logic                         cmd_rejected;
  logic                         awlock;
  logic                   [3:0] awcache;
  logic                   [2:0] awprot;

  always_comb begin
    reg_cfg               = '0;
    reg_cfg.cpl_base      = cpl_base;
    reg_cfg.cpl_size_log2 = cpl_size_log2;
    reg_cfg.cpl_head      = cpl_head;

    record                = '0;
    record.cmd_id         = cpl_cmd_id;
    record.status         = ery_pkg::cpl_status_e'(cpl_status);
    record.opcode         = cpl_opcode;
    record.ovf_pair       = cpl_pair;
  end

  always_comb begin
    release_i            = '0;
    release_i[0].op      = ery_pkg::token_op_e'(release_op);
    release_i[1].op      = ery_pkg::token_op_e'(release_op);
    flush_counts.error   = flush_error;
    flush_counts.packets = flush_packets;
    flush_counts.bytes   = flush_bytes;
  end

  // the testbench pushes records past cpl_credit on purpose, to check that the writer stops at a
  // full ring by itself, so the check of the fetch's promise is turned off
  initial $assertoff(0, dut.credit_never_over_ring);

  ery_cmd_cpl #(
      .CFG(CFG)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .reg_cfg              (reg_cfg),
      .cpl_valid            (cpl_valid),
      .cpl_ready            (cpl_ready),
      .cpl_data             (record),
      .release_valid        (release_valid),
      .release_i            (release_i),
      .flush_done_valid     (flush_done_valid),
      .flush_done_counts    (flush_counts),
      .read_done_valid      (read_done_valid),
      .read_done_tag        (read_done_tag),
      .read_done_error      (read_done_error),
      .barrier_done         (barrier_done),
      .m_axi_awid           (awid),
      .m_axi_awaddr         (awaddr),
      .m_axi_awlen          (awlen),
      .m_axi_awsize         (awsize),
      .m_axi_awburst        (awburst),
      .m_axi_awlock         (awlock),
      .m_axi_awcache        (awcache),
      .m_axi_awprot         (awprot),
      .m_axi_awvalid        (awvalid),
      .m_axi_awready        (awready),
      .m_axi_wdata          (wdata),
      .m_axi_wstrb          (wstrb),
      .m_axi_wlast          (wlast),
      .m_axi_wvalid         (wvalid),
      .m_axi_wready         (wready),
      .m_axi_bid            (bid),
      .m_axi_bresp          (bresp),
      .m_axi_bvalid         (bvalid),
      .m_axi_bready         (bready),
      .cpl_credit           (cpl_credit),
      .cpl_accepted         (cpl_accepted),
      .cpl_tail             (cpl_tail),
      .cpl_written          (cpl_written),
      .cmd_rejected         (cmd_rejected),
      .cpl_write_error      (cpl_write_error),
      .cpl_write_error_index(cpl_write_error_index),
      .idle                 (idle)
  );

endmodule
