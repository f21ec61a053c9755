module ery_merge_sva #(
    parameter ery_pkg::ery_cfg_t CFG = ery_pkg::CFG_FULL
) (
    input logic clk,
    input logic rst_n,
    input logic barrier,
    input logic m_res_tready,
    input logic release_valid
);

  localparam int unsigned FENCE_BOUND = ery_pkg::lane_latency(CFG) + 1;

  logic        waiting_q;
  logic        ready_kept_q;
  logic [15:0] waited_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q    <= 1'b0;
      ready_kept_q <= 1'b0;
      waited_q     <= '0;
    end else if (barrier) begin
      waiting_q    <= 1'b1;
      ready_kept_q <= m_res_tready;
      waited_q     <= 16'd1;
    end else if (waiting_q) begin
      waiting_q    <= !release_valid;
      ready_kept_q <= ready_kept_q && m_res_tready;
      waited_q     <= (waited_q == '1) ? waited_q : waited_q + 1'b1;
    end
  end

  // a fence or flush is released within LAT + 1 cycles of the merger while the output stays ready
  fence_released_in_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting_q && ready_kept_q && !release_valid |-> waited_q < 16'(FENCE_BOUND));

  fence_released_once :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> waiting_q);

endmodule

bind ery_merge ery_merge_sva #(
    .CFG(CFG)
) u_merge_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .barrier      (barrier),
    .m_res_tready (m_res_tready),
    .release_valid(release_valid)
);
