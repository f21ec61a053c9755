module ery_sim_ram_2p #(
    parameter string NAME = "fakeregfile",
    parameter int unsigned BITS = 64,
    parameter int unsigned WORD_DEPTH = 64,
    parameter int unsigned ADDR_WIDTH = 6
) (
    input  logic                  rclk,
    input  logic                  ren_in,
    input  logic [ADDR_WIDTH-1:0] raddr_in,
    output logic [      BITS-1:0] rdata_out,
    input  logic                  wclk,
    input  logic                  wen_in,
    input  logic [ADDR_WIDTH-1:0] waddr_in,
    input  logic [      BITS-1:0] wdata_in,
    input  logic [      BITS-1:0] wmask_in
);

  logic [BITS-1:0] mem[WORD_DEPTH];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // a read of the address being written returns the old word
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  always @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in === 1'b1 && $isunknown(waddr_in))) begin
      $error("%s %m: unknown write control wen_in=%b waddr_in=%h", NAME, wen_in, waddr_in);
    end
  end

  always @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in === 1'b1 && $isunknown(raddr_in))) begin
      $error("%s %m: unknown read control ren_in=%b raddr_in=%h", NAME, ren_in, raddr_in);
    end
  end

endmodule
