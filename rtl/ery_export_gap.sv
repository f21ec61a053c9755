module ery_export_gap #(
    parameter ery_pkg::ery_cfg_t CFG = ery_pkg::CFG_FULL,
    parameter type sweep_req_t = ery_pkg::sweep_req_t,
    localparam int unsigned LANES = 2
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic       [LANES-1:0] sweep_req_valid,
    input  logic       [LANES-1:0] sweep_req_ready,
    input  sweep_req_t [LANES-1:0] sweep_req,
    input  logic       [LANES-1:0] flush_gap_req,
    input  logic       [LANES-1:0] flush_gap_bank,
    output logic       [LANES-1:0] gap_req,
    output logic       [LANES-1:0] gap_bank,
    input  logic       [LANES-1:0] gap_grant
);

  localparam int unsigned GAP_WAIT = 16;
  localparam int unsigned GAP_WAIT_W = $clog2(GAP_WAIT + 1);
  localparam int unsigned GAP_FLIGHT = ery_pkg::stats_delay(CFG) + 2;
  localparam int unsigned GAP_FLIGHT_W = $clog2(GAP_FLIGHT + 1);

  logic [LANES-1:0][GAP_WAIT_W-1:0] gap_wait_q;
  logic [LANES-1:0] gap_req_q;
  logic [LANES-1:0] gap_bank_q;
  logic [LANES-1:0][1:0][GAP_FLIGHT_W-1:0] gap_flight_q;

  // gap requests
  // a lane asks admission for an empty slot of the bank it waits for once it has waited GAP_WAIT
  // cycles, a waiting flush clear ahead of the sweep. while that gap is on its way, it asks at
  // once for one in the other bank, which the sweep needs next, so under saturated hits the sweep
  // moves at the rate that admission grants gaps. a bank is not asked for again until its last
  // grant has had time to reach the counters.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_gap
    logic       waiting;
    logic       served;
    logic       current_bank;
    logic [1:0] in_flight;
    logic       want;
    logic       want_bank;
    logic       ahead;

    assign waiting = flush_gap_req[lane] || (sweep_req_valid[lane] && !sweep_req_ready[lane]);
    assign served = sweep_req_valid[lane] && sweep_req_ready[lane] && !flush_gap_req[lane];
    assign current_bank = flush_gap_req[lane] ? flush_gap_bank[lane] : sweep_req[lane].bank;
    assign in_flight = {gap_flight_q[lane][1] != '0, gap_flight_q[lane][0] != '0};

    always_comb begin
      want = gap_wait_q[lane] == GAP_WAIT_W'(GAP_WAIT);
      want_bank = current_bank;
      ahead = 1'b0;
      if (in_flight[current_bank]) begin
        ahead = !flush_gap_req[lane] && !in_flight[!current_bank];
        want = ahead;
        want_bank = !current_bank;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        gap_wait_q[lane]   <= '0;
        gap_req_q[lane]    <= 1'b0;
        gap_bank_q[lane]   <= 1'b0;
        gap_flight_q[lane] <= '0;
      end else begin
        if (!waiting || served) begin
          gap_wait_q[lane] <= '0;
        end else if (gap_wait_q[lane] != GAP_WAIT_W'(GAP_WAIT)) begin
          gap_wait_q[lane] <= gap_wait_q[lane] + 1'b1;
        end
        if (gap_grant[lane]) begin
          gap_req_q[lane] <= 1'b0;
        end else if (!gap_req_q[lane] && waiting && want) begin
          gap_req_q[lane]  <= 1'b1;
          gap_bank_q[lane] <= want_bank;
        end
        for (int unsigned bank = 0; bank < 2; bank++) begin
          if (gap_grant[lane] && gap_bank_q[lane] == 1'(bank)) begin
            gap_flight_q[lane][bank] <= GAP_FLIGHT_W'(GAP_FLIGHT);
          end else if (gap_flight_q[lane][bank] != '0) begin
            gap_flight_q[lane][bank] <= gap_flight_q[lane][bank] - 1'b1;
          end
        end
      end
    end
  end

  assign gap_req  = gap_req_q;
  assign gap_bank = gap_bank_q;

`ifndef SYNTHESIS
  for (genvar lane = 0; lane < LANES; lane++) begin : g_request_checks
    gap_request_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        gap_req[lane] && !gap_grant[lane] |=> gap_req[lane] && $stable(
        gap_bank[lane]
    ));

    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      flight_bounded :
      assert property (@(posedge clk) disable iff (!rst_n)
          gap_flight_q[lane][bank] <= GAP_FLIGHT_W'(GAP_FLIGHT));
    end
  end
`endif

endmodule
