module ery_ram_tb #(
    parameter int unsigned SIZE = 1
) (
    input  logic         clk,
    input  logic         en,
    input  logic         we,
    input  logic [ 15:0] addr,
    input  logic [511:0] wdata
);

  localparam int unsigned FLOP_MAX_BITS = ery_pkg::CFG_FULL.flop_ram_max_bits;

  // shapes of the block's arrays at both sizes, and some beside them
  localparam int unsigned SHAPES_SP = 10;
  localparam int unsigned SP_WIDTH[SHAPES_SP] = '{56, 56, 56, 56, 403, 403, 403, 64, 39, 128};
  localparam int unsigned SP_DEPTH[SHAPES_SP] = '{64, 128, 512, 1024, 1280, 32, 100, 65536, 2000, 256};

  localparam int unsigned SHAPES_2P = 4;
  localparam int unsigned TWO_PORT_WIDTH[SHAPES_2P] = '{512, 450, 46, 64};
  localparam int unsigned TWO_PORT_DEPTH[SHAPES_2P] = '{128, 32, 32, 200};

  // the genvar is declared outside its loops, because the Verilator build makes every signal of this
  // module public, and a public genvar of the loop header turns the generate array into a plain scope
  genvar shape;

  for (shape = 0; shape < SHAPES_SP; shape++) begin : g_sp
    localparam int unsigned WIDTH = SP_WIDTH[shape];
    localparam int unsigned DEPTH = SP_DEPTH[shape];
    localparam int unsigned ADDR_W = ery_pkg::clog2_min1(DEPTH);

    logic [WIDTH-1:0] rdata;

    ery_ram_sp #(
        .WIDTH        (WIDTH),
        .DEPTH        (DEPTH),
        .FLOP_MAX_BITS(FLOP_MAX_BITS)
    ) u_ram (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr[ADDR_W-1:0]),
        .wdata(wdata[WIDTH-1:0]),
        .rdata(rdata)
    );
  end

  for (shape = 0; shape < SHAPES_2P; shape++) begin : g_2p
    localparam int unsigned WIDTH = TWO_PORT_WIDTH[shape];
    localparam int unsigned DEPTH = TWO_PORT_DEPTH[shape];
    localparam int unsigned ADDR_W = ery_pkg::clog2_min1(DEPTH);

    logic [WIDTH-1:0] rdata;

    ery_ram_2p #(
        .WIDTH        (WIDTH),
        .DEPTH        (DEPTH),
        .FLOP_MAX_BITS(FLOP_MAX_BITS)
    ) u_ram (
        .clk    (clk),
        .wr_en  (en && we),
        .wr_addr(addr[ADDR_W-1:0]),
        .wr_data(wdata[WIDTH-1:0]),
        .rd_en  (en && !we),
        .rd_addr(addr[ADDR_W-1:0]),
        .rd_data(rdata)
    );
  end

endmodule
