module ery_export_tb #(
    parameter int unsigned SIZE = 1
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        enable,
    input  logic                                        init_done,
    input  logic [                                31:0] sweep_period,
    input  logic [                                63:0] exp_base,
    input  logic [                                 4:0] exp_size_log2,
    input  logic [                                15:0] exp_head,
    output logic [                                15:0] exp_tail,
    output logic                                        record_written,
    output logic                                        idle,
    output logic [                                 1:0] sweep_req_valid,
    input  logic [                                 1:0] sweep_req_ready,
    output logic [                                 1:0] sweep_req_bank,
    output logic [                                31:0] sweep_req_flow,
    input  logic [                                 1:0] sweep_rsp_valid,
    input  logic [   2*$bits(ery_pkg::sweep_rsp_t)-1:0] sweep_rsp,
    input  logic [                                 1:0] flush_busy,
    input  logic [                                31:0] flush_flow,
    input  logic [                                 1:0] flush_rsp_valid,
    input  logic [2*$bits(ery_pkg::flush_counts_t)-1:0] flush_rsp,
    input  logic [                                 1:0] flush_gap_req,
    input  logic [                                 1:0] flush_gap_bank,
    output logic [                                 1:0] gap_req,
    output logic [                                 1:0] gap_bank,
    input  logic [                                 1:0] gap_grant,
    output logic                                        flush_done_valid,
    output logic [  $bits(ery_pkg::flush_counts_t)-1:0] flush_done_counts,
    output logic [                                63:0] awaddr,
    output logic [                                 3:0] awid,
    output logic [                                 7:0] awlen,
    output logic [                                 2:0] awsize,
    output logic                                        awvalid,
    input  logic                                        awready,
    output logic [                               255:0] wdata,
    output logic [                                31:0] wstrb,
    output logic                                        wlast,
    output logic                                        wvalid,
    input  logic                                        wready,
    input  logic [                                 3:0] bid,
    input  logic [                                 1:0] bresp,
    input  logic                                        bvalid,
    output logic                                        bready,
    output logic                                        write_error,
    output logic [                                15:0] write_error_flow
);

  localparam ery_pkg::ery_cfg_t CFG = ery_pkg::cfg_of(SIZE);

  ery_pkg::sweep_req_t    [1:0] request;
  ery_pkg::axi_aw_t             aw;
  ery_pkg::axi_w_t              w;
  ery_pkg::flush_counts_t       done_counts;

  ery_export #(
      .CFG(CFG)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .enable           (enable),
      .init_done        (init_done),
      .sweep_period     (sweep_period),
      .exp_base         (exp_base),
      .exp_size_log2    (exp_size_log2),
      .exp_head         (exp_head),
      .exp_tail         (exp_tail),
      .record_written   (record_written),
      .idle             (idle),
      .sweep_req_valid  (sweep_req_valid),
      .sweep_req_ready  (sweep_req_ready),
      .sweep_req        (request),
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
      .flush_done_counts(done_counts),
      .m_aw             (aw),
      .m_awvalid        (awvalid),
      .m_awready        (awready),
      .m_w              (w),
      .m_wvalid         (wvalid),
      .m_wready         (wready),
      .m_b              ('{id: bid, resp: bresp}),
      .m_bvalid         (bvalid),
      .m_bready         (bready),
      .write_error      (write_error),
      .write_error_flow (write_error_flow)
  );

  assign sweep_req_bank = {request[1].bank, request[0].bank};
  assign sweep_req_flow = {request[1].flow, request[0].flow};
  assign flush_done_counts = done_counts;
  assign awaddr = aw.addr;
  assign awid = aw.id;
  assign awlen = aw.len;
  assign awsize = aw.size;
  assign wdata = w.data;
  assign wstrb = w.strb;
  assign wlast = w.last;

endmodule
