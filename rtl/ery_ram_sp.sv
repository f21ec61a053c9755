module ery_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256,
    parameter int unsigned FLOP_MAX_BITS = 4096,
    localparam int unsigned ADDR_W = ery_pkg::clog2_min1(DEPTH)
) (
    input  logic              clk,
    input  logic              rst_n = 1'b1,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // single-port macros with liberty views in the platform
  localparam int unsigned MACROS = 15;
  localparam int unsigned MACRO_DEPTH[MACROS] = '{
      128,
      2048,
      256,
      256,
      256,
      64,
      64,
      64,
      64,
      256,
      256,
      32,
      512,
      64,
      64
  };
  localparam int unsigned MACRO_WIDTH[MACROS] = '{
      64,
      39,
      256,
      32,
      34,
      21,
      25,
      256,
      28,
      128,
      64,
      46,
      8,
      20,
      22
  };

  function automatic int unsigned ceil_div(int unsigned value, int unsigned divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  // the macros cost about the same area per bit, so the tile count decides among those that waste
  // at most a quarter of what they allocate. where none is that close, the fewest wasted bits decide.
  function automatic int unsigned pick_macro(int unsigned width, int unsigned depth);
    longint unsigned allocated;
    longint unsigned waste;
    longint unsigned best_waste;
    int unsigned tiles;
    int unsigned best_tiles;
    int unsigned best;
    bit close;
    bit best_close;
    bit better;
    best = 0;
    best_waste = '1;
    best_tiles = '1;
    best_close = 1'b0;
    for (int unsigned i = 0; i < MACROS; i++) begin
      tiles = ceil_div(width, MACRO_WIDTH[i]) * ceil_div(depth, MACRO_DEPTH[i]);
      allocated = longint'(tiles) * MACRO_WIDTH[i] * MACRO_DEPTH[i];
      waste = allocated - longint'(width) * depth;
      close = (4 * waste <= allocated);
      if (close != best_close) begin
        better = close;
      end else if (close) begin
        better = tiles < best_tiles || (tiles == best_tiles && waste < best_waste);
      end else begin
        better = waste < best_waste || (waste == best_waste && tiles < best_tiles);
      end
      if (better) begin
        best = i;
        best_waste = waste;
        best_tiles = tiles;
        best_close = close;
      end
    end
    return best;
  endfunction

  localparam bit USE_FLOPS = (WIDTH * DEPTH <= FLOP_MAX_BITS);
  localparam bit FULL_RANGE = (DEPTH == (1 << ADDR_W));

  logic in_range;

  if (FULL_RANGE) begin : g_full_range
    assign in_range = 1'b1;
  end else begin : g_part_range
    assign in_range = ({1'b0, addr} < (ADDR_W + 1)'(DEPTH));
  end

  if (USE_FLOPS) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_q;
    logic [WIDTH-1:0] read_word;

    always_ff @(posedge clk) begin
      if (en && we && in_range) begin
        mem[addr] <= wdata;
      end
    end

    // a depth that is not a power of two reads through a mux, so no index passes the end
    if (FULL_RANGE) begin : g_index
      assign read_word = mem[addr];
    end else begin : g_select
      always_comb begin
        read_word = '0;
        for (int unsigned i = 0; i < DEPTH; i++) begin
          if (addr == ADDR_W'(i)) begin
            read_word = mem[i];
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata_q <= read_word;
      end
    end

    assign rdata = rdata_q;

  end else begin : g_macros

    localparam int unsigned MACRO = pick_macro(WIDTH, DEPTH);
    localparam int unsigned TILE_W = MACRO_WIDTH[MACRO];
    localparam int unsigned TILE_D = MACRO_DEPTH[MACRO];
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_D);
    localparam int unsigned COLS = ceil_div(WIDTH, TILE_W);
    localparam int unsigned ROWS = ceil_div(DEPTH, TILE_D);
    localparam int unsigned ROW_W = ery_pkg::clog2_min1(ROWS);
    localparam int unsigned FULL_ADDR_W = TILE_ADDR_W + ROW_W;

    logic [FULL_ADDR_W-1:0] full_addr;
    logic [TILE_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] row_sel;
    logic [ROWS-1:0] tile_ce;
    logic [COLS-1:0][TILE_W-1:0] wdata_cols;
    logic [COLS*TILE_W-1:0] tile_rdata[ROWS];
    logic [COLS*TILE_W-1:0] rdata_cols;

    // one copy of the read row per column of macros, because a single copy drove every read-data bit
    // (over 400 loads in a rule RAM) and set the slowest path of the leaf stage. keep stops synthesis
    // from joining the copies.
    (* keep *) logic [COLS-1:0][ROWS-1:0] row_select_q;

    assign full_addr = FULL_ADDR_W'(addr);
    assign macro_addr = full_addr[TILE_ADDR_W-1:0];
    assign row_sel = full_addr[FULL_ADDR_W-1:TILE_ADDR_W];
    assign wdata_cols = (COLS * TILE_W)'(wdata);

    // read row, one-hot for the output mux
    always_ff @(posedge clk) begin
      if (en && !we) begin
        for (int unsigned col = 0; col < COLS; col++) begin
          for (int unsigned row = 0; row < ROWS; row++) begin
            row_select_q[col][row] <= in_range && (row_sel == ROW_W'(row));
          end
        end
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      assign tile_ce[row] = en && in_range && (row_sel == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        case (MACRO)
          0: begin : g_fakeram7_128x64
            fakeram7_128x64 u_macro (
                .clk(clk),
                .ce_in(tile_ce[row]),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(wdata_cols[col]),
                .rd_out(tile_rdata[row][col*TILE_W+:TILE_W])
            );
          end
          1: begin : g_fakeram7_2048x39
            fakeram7_2048x39 u_macro (
                .clk(clk),
                .ce_in(tile_ce[row]),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(wdata_cols[col]),
                .rd_out(tile_rdata[row][col*TILE_W+:TILE_W])
            );
          end
          2: begin : g_fakeram7_256x256
            fakeram7_256x256 u_macro (
                .clk(clk),
                .ce_in(tile_ce[row]),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(wdata_cols[col]),
                .rd_out(tile_rdata[row][col*TILE_W+:TILE_W])
            );
          end
          3: begin : g_fakeram7_256x32
            fakeram7_256x32 u_macro (
                .clk(clk),
                .ce_in(tile_ce[row]),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(wdata_cols[col]),
                .rd_out(tile_rdata[row][col*TILE_W+:TILE_W])
            );
          end
          4: begin : g_fakeram7_256x34
            fakeram7_256x34 u_macro (
                .clk(clk),
                .ce_in(tile_ce[row]),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(wdata_cols[col]),
                .rd_out(tile_rdata[row][col*TILE_W+:TILE_W])
            );
          end
          5: begin : g_fakeram7_64x21
            fakeram7_64x21 u_macro (
                .clk(clk),
                .ce_in(tile_ce[row]),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(wdata_cols[col]),
                .rd_out(tile_rdata[row][col*TILE_W+:TILE_W])
            );
          end
          6: begin : g_fakeram7_64x25
            fakeram7_64x25 u_macro (
                .clk(clk),
                .ce_in(tile_ce[row]),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(wdata_cols[col]),
                .rd_out(tile_rdata[row][col*TILE_W+:TILE_W])
            );
          end
          7: begin : g_fakeram7_64x256
            fakeram7_64x256 u_macro (
                .clk(clk),
                .ce_in(tile_ce[row]),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(wdata_cols[col]),
                .rd_out(tile_rdata[row][col*TILE_W+:TILE_W])
            );
          end
          8: begin : g_fakeram7_64x28
            fakeram7_64x28 u_macro (
                .clk(clk),
                .ce_in(tile_ce[row]),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(wdata_cols[col]),
                .rd_out(tile_rdata[row][col*TILE_W+:TILE_W])
            );
          end
          9: begin : g_fakeram_256x128
            fakeram_256x128 u_macro (
                .clk(clk),
                .ce_in(tile_ce[row]),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(wdata_cols[col]),
                .rd_out(tile_rdata[row][col*TILE_W+:TILE_W])
            );
          end
          10: begin : g_fakeram_256x64
            fakeram_256x64 u_macro (
                .clk(clk),
                .ce_in(tile_ce[row]),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(wdata_cols[col]),
                .rd_out(tile_rdata[row][col*TILE_W+:TILE_W])
            );
          end
          11: begin : g_fakeram_32x46
            fakeram_32x46 u_macro (
                .clk(clk),
                .ce_in(tile_ce[row]),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(wdata_cols[col]),
                .rd_out(tile_rdata[row][col*TILE_W+:TILE_W])
            );
          end
          12: begin : g_fakeram_512x8
            fakeram_512x8 u_macro (
                .clk(clk),
                .ce_in(tile_ce[row]),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(wdata_cols[col]),
                .rd_out(tile_rdata[row][col*TILE_W+:TILE_W])
            );
          end
          13: begin : g_fakeram_64x20
            fakeram_64x20 u_macro (
                .clk(clk),
                .ce_in(tile_ce[row]),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(wdata_cols[col]),
                .rd_out(tile_rdata[row][col*TILE_W+:TILE_W])
            );
          end
          14: begin : g_fakeram_64x22
            fakeram_64x22 u_macro (
                .clk(clk),
                .ce_in(tile_ce[row]),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(wdata_cols[col]),
                .rd_out(tile_rdata[row][col*TILE_W+:TILE_W])
            );
          end
          default:
          begin : g_none
            $error("ery_ram_sp: no macro for index %0d", MACRO);
          end
        endcase
      end
    end

    // output mux
    always_comb begin
      rdata_cols = '0;
      for (int unsigned col = 0; col < COLS; col++) begin
        for (int unsigned row = 0; row < ROWS; row++) begin
          rdata_cols[col*TILE_W+:TILE_W] |= {TILE_W{row_select_q[col][row]}} &
              tile_rdata[row][col*TILE_W+:TILE_W];
        end
      end
    end

    assign rdata = rdata_cols[WIDTH-1:0];

  end

  // assertions
  // rst_n serves the checks alone, and an instance that leaves it open is checked from time zero
`ifndef SYNTHESIS
  addr_in_range :
  assert property (@(posedge clk) !rst_n || !en || in_range)
  else $error("ery_ram_sp: address %0d outside depth %0d", addr, DEPTH);
`endif

endmodule
