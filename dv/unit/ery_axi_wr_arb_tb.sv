module ery_axi_wr_arb_tb #(
    parameter int unsigned SIZE = 1
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [  2:0] client_awvalid,
    output logic [  2:0] client_awready,
    input  logic [191:0] client_awaddr,
    input  logic [ 23:0] client_awlen,
    input  logic [  2:0] client_wvalid,
    output logic [  2:0] client_wready,
    input  logic [ 95:0] client_wdata,
    input  logic [  2:0] client_wlast,
    output logic [  2:0] client_bvalid,
    input  logic [  2:0] client_bready,
    output logic [  3:0] client_bid,
    output logic [ 63:0] awaddr,
    output logic [  3:0] awid,
    output logic [  7:0] awlen,
    output logic         awvalid,
    input  logic         awready,
    output logic [ 31:0] wdata,
    output logic         wlast,
    output logic         wvalid,
    input  logic         wready,
    input  logic [  3:0] bid,
    input  logic         bvalid,
    output logic         bready
);

  localparam int unsigned CLIENTS = 3;
  localparam logic [CLIENTS-1:0][ery_pkg::AXI_ID_W-1:0] IDS = {
    ery_pkg::AXI_ID_EXPORT, ery_pkg::AXI_ID_READ, ery_pkg::AXI_ID_CPL
  };

  ery_pkg::axi_aw_t [CLIENTS-1:0] client_aw;
  ery_pkg::axi_w_t  [CLIENTS-1:0] client_w;
  ery_pkg::axi_b_t                client_b;
  ery_pkg::axi_aw_t               aw;
  ery_pkg::axi_w_t                w;
  logic                           unused_size;

  // the genvar is declared outside the loop, because the Verilator build makes every signal of this
  // module public, and a public genvar of the loop header turns the generate array into a plain scope
  genvar client;

  for (client = 0; client < CLIENTS; client++) begin : g_client
    assign client_aw[client] = '{
            id: IDS[client],
            addr: client_awaddr[64*client+:64],
            len: client_awlen[8*client+:8],
            size: 3'd5,
            burst: 2'b01,
            lock: 1'b0,
            cache: 4'b0011,
            prot: 3'b000
        };
    assign client_w[client] = '{
            data: ery_pkg::AXI_DATA_W'(client_wdata[32*client+:32]),
            strb: '1,
            last: client_wlast[client]
        };
  end

  ery_axi_wr_arb #(
      .CLIENTS   (CLIENTS),
      .CLIENT_IDS(IDS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .client_aw     (client_aw),
      .client_awvalid(client_awvalid),
      .client_awready(client_awready),
      .client_w      (client_w),
      .client_wvalid (client_wvalid),
      .client_wready (client_wready),
      .client_b      (client_b),
      .client_bvalid (client_bvalid),
      .client_bready (client_bready),
      .m_aw          (aw),
      .m_awvalid     (awvalid),
      .m_awready     (awready),
      .m_w           (w),
      .m_wvalid      (wvalid),
      .m_wready      (wready),
      .m_b           ('{id: bid, resp: 2'b00}),
      .m_bvalid      (bvalid),
      .m_bready      (bready)
  );

  assign client_bid = client_b.id;
  assign awaddr = aw.addr;
  assign awid = aw.id;
  assign awlen = aw.len;
  assign wdata = w.data[31:0];
  assign wlast = w.last;
  assign unused_size = ^{SIZE, aw.size, aw.burst, aw.lock, aw.cache, aw.prot, w.strb,
                         w.data[ery_pkg::AXI_DATA_W-1:32], client_b.resp};

endmodule
