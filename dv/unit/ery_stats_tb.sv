module ery_stats_tb #(
    parameter int unsigned SIZE = 1,
    parameter int unsigned LANE = 1
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      phase_i,
    input  logic [                              31:0] timestamp_i,
    input  logic [    $bits(ery_pkg::stats_op_t)-1:0] stats_op_i,
    output logic                                      init_done,
    input  logic                                      sweep_req_valid,
    output logic                                      sweep_req_ready,
    input  logic [   $bits(ery_pkg::sweep_req_t)-1:0] sweep_req,
    output logic                                      sweep_rsp_valid,
    output logic [   $bits(ery_pkg::sweep_rsp_t)-1:0] sweep_rsp,
    output logic                                      flush_busy,
    output logic [               ery_pkg::FLOW_W-1:0] flush_flow,
    output logic                                      flush_gap_req,
    output logic                                      flush_gap_bank,
    output logic                                      flush_rsp_valid,
    output logic [$bits(ery_pkg::flush_counts_t)-1:0] flush_rsp,
    output logic                                      err_valid,
    output logic [    $bits(ery_pkg::elog_loc_t)-1:0] err_loc,
    output logic                                      counter_read_valid,
    output logic [$bits(ery_pkg::counter_read_t)-1:0] counter_read
);

  localparam ery_pkg::ery_cfg_t CFG = ery_pkg::cfg_of(SIZE);

  ery_pkg::sweep_rsp_t sweep_rsp_s;
  ery_pkg::flush_counts_t flush_rsp_s;
  ery_pkg::elog_loc_t err_loc_s;
  ery_pkg::counter_read_t counter_read_s;

  ery_stats #(
      .CFG (CFG),
      .LANE(LANE)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .phase_i           (phase_i),
      .timestamp_i       (timestamp_i),
      .stats_op_i        (ery_pkg::stats_op_t'(stats_op_i)),
      .init_done         (init_done),
      .sweep_req_valid   (sweep_req_valid),
      .sweep_req_ready   (sweep_req_ready),
      .sweep_req         (ery_pkg::sweep_req_t'(sweep_req)),
      .sweep_rsp_valid   (sweep_rsp_valid),
      .sweep_rsp         (sweep_rsp_s),
      .flush_busy        (flush_busy),
      .flush_flow        (flush_flow),
      .flush_gap_req     (flush_gap_req),
      .flush_gap_bank    (flush_gap_bank),
      .flush_rsp_valid   (flush_rsp_valid),
      .flush_rsp         (flush_rsp_s),
      .err_valid         (err_valid),
      .err_loc           (err_loc_s),
      .counter_read_valid(counter_read_valid),
      .counter_read      (counter_read_s)
  );

  assign sweep_rsp = sweep_rsp_s;
  assign flush_rsp = flush_rsp_s;
  assign err_loc = err_loc_s;
  assign counter_read = counter_read_s;

endmodule
