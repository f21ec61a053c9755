module ery_ovf_mask_fifo_tb #(
    parameter int unsigned SIZE = 1
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      push_valid,
    input  logic [ery_pkg::KEY_W-1:0] push_mask,
    output logic                      push_ready,
    input  logic                      commit,
    input  logic                      rollback,
    output logic                      head_valid,
    output logic [ery_pkg::KEY_W-1:0] head,
    input  logic                      pop
);

  ery_ovf_mask_fifo #(
      .CFG(ery_pkg::cfg_of(SIZE))
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_mask (push_mask),
      .push_ready(push_ready),
      .commit    (commit),
      .rollback  (rollback),
      .head_valid(head_valid),
      .head      (head),
      .pop       (pop)
  );

endmodule
