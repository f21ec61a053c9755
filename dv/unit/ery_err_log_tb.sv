module ery_err_log_tb #(
    parameter int unsigned PORTS = 7
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [   PORTS-1:0] event_valid,
    input  logic [32*PORTS-1:0] event_loc,
    input  logic [         1:0] corrected,
    input  logic [        31:0] timestamp,
    input  logic                pop,
    output logic [         4:0] entries,
    output logic [        15:0] dropped,
    output logic [        31:0] head_loc,
    output logic [        15:0] head_count,
    output logic [        31:0] head_time,
    output logic [        31:0] ecc_corrected,
    output logic [        31:0] ecc_uncorrected,
    output logic                irq_event
);

  ery_pkg::elog_loc_t [PORTS-1:0] locs;
  ery_pkg::elog_status_t status;

  assign locs = event_loc;

  ery_err_log #(
      .PORTS(PORTS),
      .LANES(2)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .event_valid(event_valid),
      .event_loc  (locs),
      .corrected  (corrected),
      .timestamp  (timestamp),
      .pop        (pop),
      .status_o   (status)
  );

  assign entries = status.entries;
  assign dropped = status.dropped;
  assign head_loc = status.loc;
  assign head_count = status.count;
  assign head_time = status.time_stamp;
  assign ecc_corrected = status.ecc_corrected;
  assign ecc_uncorrected = status.ecc_uncorrected;
  assign irq_event = status.irq_event;

endmodule
