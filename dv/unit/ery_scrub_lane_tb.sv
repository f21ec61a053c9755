module ery_scrub_lane_tb #(
    parameter int unsigned SIZE = 1
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic [$bits(ery_pkg::slot_t)-1:0] slot_i,
    input  logic [                      31:0] scrub_period,
    output logic                              scrub_valid,
    output logic                              scrub_urgent,
    output logic [$bits(ery_pkg::slot_t)-1:0] scrub_slot,
    input  logic                              scrub_ready,
    input  logic                              ovf_mask_valid,
    input  logic [        ery_pkg::KEY_W-1:0] ovf_mask,
    output logic                              ovf_mask_pop,
    output logic                              scrub_event_valid,
    output logic [                      31:0] scrub_event_loc,
    output logic                              scrub_corrected
);

  localparam ery_pkg::ery_cfg_t CFG = ery_pkg::cfg_of(SIZE);

  ery_pkg::slot_t scrub_slot_out;
  ery_pkg::elog_loc_t event_loc;
  ery_pkg::result_t res_tdata;
  ery_pkg::token_exit_t release_token;
  ery_pkg::lane_events_t events;
  ery_pkg::stats_op_t stats_op;
  ery_pkg::elog_loc_t lookup_loc;
  ery_pkg::token_exit_t read_exit;
  ery_pkg::ovf_read_t ovf_read;
  logic [ery_pkg::MAX_TREES_C-1:0] live_mask;
  logic res_tvalid;
  logic credit_return;
  logic release_valid;
  logic lookup_valid;
  logic read_exit_valid;
  logic ovf_read_valid;

  ery_lane #(
      .CFG (CFG),
      .LANE(0)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .slot_i            (ery_pkg::slot_t'(slot_i)),
      .m_res_tvalid      (res_tvalid),
      .m_res_tready      (1'b1),
      .m_res_tdata       (res_tdata),
      .res_credit_return (credit_return),
      .release_valid     (release_valid),
      .release_o         (release_token),
      .read_exit_valid   (read_exit_valid),
      .read_exit_o       (read_exit),
      .ovf_mask_valid    (ovf_mask_valid),
      .ovf_mask          (ovf_mask),
      .ovf_mask_pop      (ovf_mask_pop),
      .ovf_read_valid    (ovf_read_valid),
      .ovf_read_o        (ovf_read),
      .live_mask_o       (live_mask),
      .events_o          (events),
      .scrub_period      (scrub_period),
      .scrub_walk        (scrub_period != '0),
      .init_done         (1'b1),
      .scrub_valid       (scrub_valid),
      .scrub_urgent      (scrub_urgent),
      .scrub_slot        (scrub_slot_out),
      .scrub_ready       (scrub_ready),
      .scrub_event_valid (scrub_event_valid),
      .scrub_event_loc   (event_loc),
      .scrub_corrected   (scrub_corrected),
      .stats_op_o        (stats_op),
      .lookup_event_valid(lookup_valid),
      .lookup_event_loc  (lookup_loc)
  );

  assign scrub_slot = scrub_slot_out;
  assign scrub_event_loc = event_loc;

endmodule
