module ery_cmd_parse_tb #(
    parameter int unsigned SIZE = 1
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  inject_en,
    input  logic                                  cmd_valid,
    output logic                                  cmd_ready,
    input  logic [            ery_pkg::CMD_W-1:0] cmd_data,
    input  logic [                          15:0] cmd_index,
    input  logic                                  cmd_bus_error,
    input  logic                                  barrier_done,
    output logic                                  tok_push,
    output logic [   $bits(ery_pkg::token_t)-1:0] tok_token,
    input  logic                                  tok_space,
    output logic                                  tok_commit,
    output logic                                  tok_rollback,
    output logic                                  mask_push,
    output logic [            ery_pkg::KEY_W-1:0] mask_data,
    input  logic                                  mask_space,
    output logic                                  read_req_valid,
    input  logic                                  read_req_ready,
    output logic [$bits(ery_pkg::read_req_t)-1:0] read_req,
    output logic                                  cpl_valid,
    input  logic                                  cpl_ready,
    output logic [     $bits(ery_pkg::cpl_t)-2:0] cpl_data,
    output logic                                  cpl_pair,
    output logic                                  idle
);

  localparam ery_pkg::ery_cfg_t CFG = ery_pkg::cfg_of(SIZE);

  ery_pkg::token_t    token;
  ery_pkg::read_req_t request;
  ery_pkg::cpl_t      cpl;

  ery_cmd_parse #(
      .CFG(CFG)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .inject_en     (inject_en),
      .cmd_valid     (cmd_valid),
      .cmd_ready     (cmd_ready),
      .cmd_data      (cmd_data),
      .cmd_index     (cmd_index),
      .cmd_bus_error (cmd_bus_error),
      .barrier_done  (barrier_done),
      .tok_push      (tok_push),
      .tok_token     (token),
      .tok_space     (tok_space),
      .tok_commit    (tok_commit),
      .tok_rollback  (tok_rollback),
      .mask_push     (mask_push),
      .mask_data     (mask_data),
      .mask_space    (mask_space),
      .read_req_valid(read_req_valid),
      .read_req_ready(read_req_ready),
      .read_req      (request),
      .cpl_valid     (cpl_valid),
      .cpl_ready     (cpl_ready),
      .cpl_data      (cpl),
      .idle          (idle)
  );

  // the record's pair flag leaves on a port of its own, so the record keeps the layout that the
  // testbench decodes
  assign tok_token = token;
  assign read_req  = request;
  assign cpl_data  = cpl[$bits(ery_pkg::cpl_t)-1:1];
  assign cpl_pair  = cpl.ovf_pair;

endmodule
