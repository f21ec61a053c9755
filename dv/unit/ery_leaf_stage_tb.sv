module ery_leaf_stage_tb #(
    parameter int unsigned SIZE = 1,
    parameter int unsigned LANE = 1,
    parameter int unsigned TREE = 1
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic [        $bits(ery_pkg::slot_t)-1:0] slot_i,
    input  logic [        $bits(ery_pkg::walk_t)-1:0] walk_i,
    input  logic [                ery_pkg::KEY_W-1:0] key_i,
    input  logic [            ery_pkg::PROFILE_W-1:0] profile_i,
    output logic [    $bits(ery_pkg::tree_res_t)-1:0] tree_res_o,
    output logic [ $bits(ery_pkg::scrub_check_t)-1:0] scrub_check_o,
    output logic [$bits(ery_pkg::read_capture_t)-1:0] read_capture_o
);

  localparam ery_pkg::ery_cfg_t CFG = ery_pkg::cfg_of(SIZE);

  ery_pkg::tree_res_t tree_res;
  ery_pkg::scrub_check_t scrub_check;
  ery_pkg::read_capture_t read_capture;

  ery_leaf_stage #(
      .CFG (CFG),
      .LANE(LANE),
      .TREE(TREE)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_i        (ery_pkg::slot_t'(slot_i)),
      .walk_i        (ery_pkg::walk_t'(walk_i)),
      .key_i         (ery_pkg::key_t'(key_i)),
      .profile_i     (profile_i),
      .tree_res_o    (tree_res),
      .scrub_check_o (scrub_check),
      .read_capture_o(read_capture)
  );

  assign tree_res_o = tree_res;
  assign scrub_check_o = scrub_check;
  assign read_capture_o = read_capture;

endmodule
