module ery_read_back_tb #(
    parameter int unsigned SIZE = 1
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        read_req_valid,
    output logic                                        read_req_ready,
    input  logic [      $bits(ery_pkg::read_req_t)-1:0] read_req,
    input  logic [                                 1:0] read_exit_valid,
    input  logic [  2*$bits(ery_pkg::token_exit_t)-1:0] read_exit,
    input  logic [                                 1:0] ovf_read_valid,
    input  logic [    2*$bits(ery_pkg::ovf_read_t)-1:0] ovf_read,
    input  logic [                                 1:0] counter_read_valid,
    input  logic [2*$bits(ery_pkg::counter_read_t)-1:0] counter_read,
    output logic [               ery_pkg::AXI_ID_W-1:0] awid,
    output logic [             ery_pkg::AXI_ADDR_W-1:0] awaddr,
    output logic [                                 7:0] awlen,
    output logic [                                 2:0] awsize,
    output logic [                                 1:0] awburst,
    output logic [                                 3:0] awcache,
    output logic                                        awvalid,
    input  logic                                        awready,
    output logic [             ery_pkg::AXI_DATA_W-1:0] wdata,
    output logic [             ery_pkg::AXI_STRB_W-1:0] wstrb,
    output logic                                        wlast,
    output logic                                        wvalid,
    input  logic                                        wready,
    input  logic [               ery_pkg::AXI_ID_W-1:0] bid,
    input  logic [                                 1:0] bresp,
    input  logic                                        bvalid,
    output logic                                        bready,
    output logic                                        read_done_valid,
    output logic [              ery_pkg::CPL_TAG_W-1:0] read_done_tag,
    output logic                                        read_done_error,
    output logic                                        write_error,
    output logic                                        err_valid,
    output logic [      $bits(ery_pkg::elog_loc_t)-1:0] err_loc
);

  localparam ery_pkg::ery_cfg_t CFG = ery_pkg::cfg_of(SIZE);

  ery_pkg::axi_aw_t aw;
  ery_pkg::axi_w_t w;
  ery_pkg::elog_loc_t err_loc_s;
  logic unused_aw;

  ery_read_back #(
      .CFG(CFG)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .read_req_valid    (read_req_valid),
      .read_req_ready    (read_req_ready),
      .read_req          (ery_pkg::read_req_t'(read_req)),
      .read_exit_valid   (read_exit_valid),
      .read_exit         (read_exit),
      .ovf_read_valid    (ovf_read_valid),
      .ovf_read          (ovf_read),
      .counter_read_valid(counter_read_valid),
      .counter_read      (counter_read),
      .m_aw              (aw),
      .m_awvalid         (awvalid),
      .m_awready         (awready),
      .m_w               (w),
      .m_wvalid          (wvalid),
      .m_wready          (wready),
      .m_b               ('{id: bid, resp: bresp}),
      .m_bvalid          (bvalid),
      .m_bready          (bready),
      .read_done_valid   (read_done_valid),
      .read_done_tag     (read_done_tag),
      .read_done_error   (read_done_error),
      .write_error       (write_error),
      .err_valid         (err_valid),
      .err_loc           (err_loc_s)
  );

  assign awid = aw.id;
  assign awaddr = aw.addr;
  assign awlen = aw.len;
  assign awsize = aw.size;
  assign awburst = aw.burst;
  assign awcache = aw.cache;
  assign wdata = w.data;
  assign wstrb = w.strb;
  assign wlast = w.last;
  assign err_loc = err_loc_s;
  assign unused_aw = ^{aw.lock, aw.prot};

endmodule
