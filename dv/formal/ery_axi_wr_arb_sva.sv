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

  // first beats shown less addresses shown, and addresses shown less last beats taken
  logic aw_wait_q;
  logic w_wait_q;
  logic w_mid_q;
  int   port_lead_q;
  int   port_owed_q;
  logic aw_new;
  logic w_first_new;

  assign aw_new = m_awvalid && !aw_wait_q;
  assign w_first_new = m_wvalid && !w_wait_q && !w_mid_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_wait_q   <= 1'b0;
      w_wait_q    <= 1'b0;
      w_mid_q     <= 1'b0;
      port_lead_q <= 0;
      port_owed_q <= 0;
    end else begin
      aw_wait_q   <= m_awvalid && !m_awready;
      w_wait_q    <= m_wvalid && !m_wready;
      port_lead_q <= port_lead_q + int'(w_first_new) - int'(aw_new);
      port_owed_q <= port_owed_q + int'(aw_new) - int'(m_wvalid && m_wready && m_wlast);
      if (m_wvalid && m_wready) begin
        w_mid_q <= !m_wlast;
      end
    end
  end

  first_beat_not_after_address :
  assert property (@(posedge clk) disable iff (!rst_n) aw_new |-> w_first_new || port_lead_q > 0);

  address_after_earlier_data :
  assert property (@(posedge clk) disable iff (!rst_n) aw_new |-> port_owed_q <= 0);

  // plain compares, because Verilator takes a negative bound of an inside range as unsigned
  one_burst_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_lead_q >= 0 && port_lead_q <= 1 && port_owed_q >= -1 && port_owed_q <= 1);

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
