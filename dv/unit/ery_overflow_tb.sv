module ery_overflow_tb #(
    parameter int unsigned SIZE = 1,
    parameter int unsigned LANE = 0,
    parameter int unsigned RESULT_DELAY = 4
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic [    $bits(ery_pkg::slot_t)-1:0] slot_i,
    input  logic                                  mask_valid,
    input  logic [            ery_pkg::KEY_W-1:0] mask_i,
    output logic                                  mask_pop,
    output logic [$bits(ery_pkg::tree_res_t)-1:0] res,
    output logic                                  read_valid,
    output logic [$bits(ery_pkg::ovf_read_t)-1:0] read_data,
    output logic [                           3:0] check
);

  localparam ery_pkg::ery_cfg_t CFG = ery_pkg::cfg_of(SIZE);

  ery_pkg::slot_t admit_slot;
  ery_pkg::slot_t slot_q;
  ery_pkg::tree_res_t res_out;
  ery_pkg::ovf_read_t read_out;
  ery_pkg::ovf_check_t check_out;

  // first register of the lane's slot chain
  assign admit_slot = ery_pkg::slot_t'(slot_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q.kind <= ery_pkg::SLOT_BUBBLE;
    end else begin
      slot_q.kind <= admit_slot.kind;
    end
  end

  always_ff @(posedge clk) begin
    slot_q.payload <= admit_slot.payload;
  end

  ery_overflow #(
      .CFG         (CFG),
      .LANE        (LANE),
      .RESULT_DELAY(RESULT_DELAY)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .admit_slot_i(admit_slot),
      .slot_i      (slot_q),
      .mask_valid  (mask_valid),
      .mask_i      (mask_i),
      .mask_pop    (mask_pop),
      .res_o       (res_out),
      .read_valid  (read_valid),
      .read_o      (read_out),
      .check_o     (check_out)
  );

  assign res = res_out;
  assign read_data = read_out;
  assign check = check_out;

endmodule
