module ery_cmd_fetch_tb #(
    parameter int unsigned SIZE = 1
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      enable,
    input  logic                      init_done,
    input  logic [              63:0] cmd_base,
    input  logic [               4:0] cmd_size_log2,
    input  logic [              15:0] cmd_tail,
    input  logic [              15:0] cpl_credit,
    input  logic                      cpl_accepted,
    output logic [               3:0] arid,
    output logic [              63:0] araddr,
    output logic [               7:0] arlen,
    output logic [               2:0] arsize,
    output logic [               1:0] arburst,
    output logic                      arvalid,
    input  logic                      arready,
    input  logic [               3:0] rid,
    input  logic [             255:0] rdata,
    input  logic [               1:0] rresp,
    input  logic                      rlast,
    input  logic                      rvalid,
    output logic                      rready,
    output logic                      cmd_valid,
    input  logic                      cmd_ready,
    output logic [ery_pkg::CMD_W-1:0] cmd_data,
    output logic [              15:0] cmd_index,
    output logic                      cmd_bus_error,
    output logic [              15:0] cmd_head,
    output logic                      idle
);

  localparam ery_pkg::ery_cfg_t CFG = ery_pkg::cfg_of(SIZE);

  ery_pkg::reg_cfg_t       reg_cfg;
  logic                    arlock;
  logic              [3:0] arcache;
  logic              [2:0] arprot;

  always_comb begin
    reg_cfg               = '0;
    reg_cfg.enable        = enable;
    reg_cfg.cmd_base      = cmd_base;
    reg_cfg.cmd_size_log2 = cmd_size_log2;
    reg_cfg.cmd_tail      = cmd_tail;
  end

  ery_cmd_fetch #(
      .CFG(CFG)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_cfg      (reg_cfg),
      .init_done    (init_done),
      .cpl_credit   (cpl_credit),
      .cpl_accepted (cpl_accepted),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_arlock (arlock),
      .m_axi_arcache(arcache),
      .m_axi_arprot (arprot),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid    (rid),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready),
      .cmd_valid    (cmd_valid),
      .cmd_ready    (cmd_ready),
      .cmd_data     (cmd_data),
      .cmd_index    (cmd_index),
      .cmd_bus_error(cmd_bus_error),
      .cmd_head     (cmd_head),
      .idle         (idle)
  );

endmodule
