module ery_axi_wr_arb_sva #(
    parameter int unsigned CLIENTS = 3,
    parameter logic [CLIENTS-1:0][ery_pkg::AXI_ID_W-1:0] CLIENT_IDS = '0,
    localparam int unsigned INDEX_W = ery_pkg::clog2_min1(CLIENTS),
    localparam int unsigned ID_W = ery_pkg::AXI_ID_W
) (
    input logic               clk,
    input logic               rst_n,
    input logic               take_w,
    input logic [INDEX_W-1:0] owner,
    input logic               m_awvalid,
    input logic               m_awready,
    input logic [   ID_W-1:0] m_awid,
    input logic               m_wvalid,
    input logic               m_wready,
    input logic               m_wlast
);

  // the id of the client whose beat is in the data register, and the ids of the address and data
  // bursts in the order they leave, paired oldest first
  logic [ID_W-1:0] w_id_q;
  logic [ID_W-1:0] aw_ids       [$];
  logic [ID_W-1:0] w_ids        [$];
  logic            pair_valid_q;
  logic [ID_W-1:0] pair_aw_q;
  logic [ID_W-1:0] pair_w_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_ids.delete();
      w_ids.delete();
      pair_valid_q <= 1'b0;
    end else begin
      if (m_awvalid && m_awready) begin
        aw_ids.push_back(m_awid);
      end
      if (m_wvalid && m_wready && m_wlast) begin
        w_ids.push_back(w_id_q);
      end
      pair_valid_q <= 1'b0;
      if (aw_ids.size() != 0 && w_ids.size() != 0) begin
        pair_valid_q <= 1'b1;
        pair_aw_q <= aw_ids.pop_front();
        pair_w_q <= w_ids.pop_front();
      end
    end
    if (take_w) begin
      w_id_q <= CLIENT_IDS[owner];
    end
  end

  data_in_address_order :
  assert property (@(posedge clk) disable iff (!rst_n) pair_valid_q |-> pair_aw_q == pair_w_q);

endmodule

bind ery_axi_wr_arb ery_axi_wr_arb_sva #(
    .CLIENTS   (CLIENTS),
    .CLIENT_IDS(CLIENT_IDS)
) u_axi_wr_arb_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .take_w   (take_w),
    .owner    (owner),
    .m_awvalid(m_awvalid),
    .m_awready(m_awready),
    .m_awid   (m_aw.id),
    .m_wvalid (m_wvalid),
    .m_wready (m_wready),
    .m_wlast  (m_w.last)
);
