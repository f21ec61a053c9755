module ery_ram_2p #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned FLOP_MAX_BITS = 4096,
    localparam int unsigned ADDR_W = ery_pkg::clog2_min1(DEPTH)
) (
    input  logic              clk,
    input  logic              rst_n = 1'b1,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  // one-read one-write macros with liberty views in the platform
  localparam int unsigned MACROS = 3;
  localparam int unsigned MACRO_DEPTH[MACROS] = '{128, 32, 64};
  localparam int unsigned MACRO_WIDTH[MACROS] = '{64, 46, 64};

  function automatic int unsigned ceil_div(int unsigned value, int unsigned divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  // fewest wasted bits, then fewest tiles
  function automatic int unsigned pick_macro(int unsigned width, int unsigned depth);
    longint unsigned best_waste;
    longint unsigned waste;
    int unsigned best_tiles;
    int unsigned tiles;
    int unsigned best;
    best = 0;
    best_waste = '1;
    best_tiles = '1;
    for (int unsigned i = 0; i < MACROS; i++) begin
      tiles = ceil_div(width, MACRO_WIDTH[i]) * ceil_div(depth, MACRO_DEPTH[i]);
      waste = longint'(tiles) * MACRO_WIDTH[i] * MACRO_DEPTH[i] - longint'(width) * depth;
      if (waste < best_waste || (waste == best_waste && tiles < best_tiles)) begin
        best = i;
        best_waste = waste;
        best_tiles = tiles;
      end
    end
    return best;
  endfunction

  localparam bit USE_FLOPS = (WIDTH * DEPTH <= FLOP_MAX_BITS);
  localparam bit FULL_RANGE = (DEPTH == (1 << ADDR_W));

  logic wr_in_range;
  logic rd_in_range;

  if (FULL_RANGE) begin : g_full_range
    assign wr_in_range = 1'b1;
    assign rd_in_range = 1'b1;
  end else begin : g_part_range
    assign wr_in_range = ({1'b0, wr_addr} < (ADDR_W + 1)'(DEPTH));
    assign rd_in_range = ({1'b0, rd_addr} < (ADDR_W + 1)'(DEPTH));
  end

  if (USE_FLOPS) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rd_data_q;
    logic [WIDTH-1:0] read_word;

    always_ff @(posedge clk) begin
      if (wr_en && wr_in_range) begin
        mem[wr_addr] <= wr_data;
      end
    end

    // a depth that is not a power of two reads through a mux, so no index passes the end
    if (FULL_RANGE) begin : g_index
      assign read_word = mem[rd_addr];
    end else begin : g_select
      always_comb begin
        read_word = '0;
        for (int unsigned i = 0; i < DEPTH; i++) begin
          if (rd_addr == ADDR_W'(i)) begin
            read_word = mem[i];
          end
        end
      end
    end

    // a read of the address being written returns the old word
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data_q <= read_word;
      end
    end

    assign rd_data = rd_data_q;

  end else begin : g_macros

    localparam int unsigned MACRO = pick_macro(WIDTH, DEPTH);
    localparam int unsigned TILE_W = MACRO_WIDTH[MACRO];
    localparam int unsigned TILE_D = MACRO_DEPTH[MACRO];
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_D);
    localparam int unsigned COLS = ceil_div(WIDTH, TILE_W);
    localparam int unsigned ROWS = ceil_div(DEPTH, TILE_D);
    localparam int unsigned ROW_W = ery_pkg::clog2_min1(ROWS);
    localparam int unsigned FULL_ADDR_W = TILE_ADDR_W + ROW_W;

    logic [FULL_ADDR_W-1:0] wr_full_addr;
    logic [FULL_ADDR_W-1:0] rd_full_addr;
    logic [TILE_ADDR_W-1:0] wr_macro_addr;
    logic [TILE_ADDR_W-1:0] rd_macro_addr;
    logic [ROW_W-1:0] wr_row_sel;
    logic [ROW_W-1:0] rd_row_sel;
    logic [ROWS-1:0] tile_wen;
    logic [ROWS-1:0] tile_ren;
    logic [COLS-1:0][TILE_W-1:0] wr_data_cols;
    logic [COLS*TILE_W-1:0] tile_rdata[ROWS];
    logic [ROW_W-1:0] row_q;
    logic rd_in_range_q;

    assign wr_full_addr = FULL_ADDR_W'(wr_addr);
    assign rd_full_addr = FULL_ADDR_W'(rd_addr);
    assign wr_macro_addr = wr_full_addr[TILE_ADDR_W-1:0];
    assign rd_macro_addr = rd_full_addr[TILE_ADDR_W-1:0];
    assign wr_row_sel = wr_full_addr[FULL_ADDR_W-1:TILE_ADDR_W];
    assign rd_row_sel = rd_full_addr[FULL_ADDR_W-1:TILE_ADDR_W];
    assign wr_data_cols = (COLS * TILE_W)'(wr_data);

    // read row, kept for the output mux
    always_ff @(posedge clk) begin
      if (rd_en) begin
        row_q <= rd_row_sel;
        rd_in_range_q <= rd_in_range;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      assign tile_wen[row] = wr_en && wr_in_range && (wr_row_sel == ROW_W'(row));
      assign tile_ren[row] = rd_en && rd_in_range && (rd_row_sel == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        case (MACRO)
          0: begin : g_fakeregfile_128x64
            fakeregfile_128x64 u_macro (
                .rclk(clk),
                .ren_in(tile_ren[row]),
                .raddr_in(rd_macro_addr),
                .rdata_out(tile_rdata[row][col*TILE_W+:TILE_W]),
                .wclk(clk),
                .wen_in(tile_wen[row]),
                .waddr_in(wr_macro_addr),
                .wdata_in(wr_data_cols[col]),
                .wmask_in({TILE_W{1'b1}})
            );
          end
          1: begin : g_fakeregfile_32x46
            fakeregfile_32x46 u_macro (
                .rclk(clk),
                .ren_in(tile_ren[row]),
                .raddr_in(rd_macro_addr),
                .rdata_out(tile_rdata[row][col*TILE_W+:TILE_W]),
                .wclk(clk),
                .wen_in(tile_wen[row]),
                .waddr_in(wr_macro_addr),
                .wdata_in(wr_data_cols[col]),
                .wmask_in({TILE_W{1'b1}})
            );
          end
          2: begin : g_fakeregfile_64x64
            fakeregfile_64x64 u_macro (
                .rclk(clk),
                .ren_in(tile_ren[row]),
                .raddr_in(rd_macro_addr),
                .rdata_out(tile_rdata[row][col*TILE_W+:TILE_W]),
                .wclk(clk),
                .wen_in(tile_wen[row]),
                .waddr_in(wr_macro_addr),
                .wdata_in(wr_data_cols[col]),
                .wmask_in({TILE_W{1'b1}})
            );
          end
          default:
          begin : g_none
            $error("ery_ram_2p: no macro for index %0d", MACRO);
          end
        endcase
      end
    end

    // output mux
    always_comb begin
      rd_data = '0;
      for (int unsigned row = 0; row < ROWS; row++) begin
        if (rd_in_range_q && row_q == ROW_W'(row)) begin
          rd_data = tile_rdata[row][WIDTH-1:0];
        end
      end
    end

  end

  // assertions
  // rst_n serves the checks alone, and an instance that leaves it open is checked from time zero
`ifndef SYNTHESIS
  wr_addr_in_range :
  assert property (@(posedge clk) !rst_n || !wr_en || wr_in_range)
  else $error("ery_ram_2p: write address %0d outside depth %0d", wr_addr, DEPTH);

  rd_addr_in_range :
  assert property (@(posedge clk) !rst_n || !rd_en || rd_in_range)
  else $error("ery_ram_2p: read address %0d outside depth %0d", rd_addr, DEPTH);
`endif

endmodule
