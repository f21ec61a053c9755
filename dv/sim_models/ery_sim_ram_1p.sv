module ery_sim_ram_1p #(
    parameter string NAME = "fakeram",
    parameter int unsigned BITS = 32,
    parameter int unsigned WORD_DEPTH = 256,
    parameter int unsigned ADDR_WIDTH = 8
) (
    input  logic                  clk,
    input  logic                  ce_in,
    input  logic                  we_in,
    input  logic [ADDR_WIDTH-1:0] addr_in,
    input  logic [      BITS-1:0] wd_in,
    output logic [      BITS-1:0] rd_out
);

  logic [BITS-1:0] mem[WORD_DEPTH];

  // the output only changes on a read and holds through writes and idle cycles
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

  // an unknown control would corrupt the whole array, so it is reported
  always @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in === 1'b1 && ($isunknown(we_in) || $isunknown(addr_in)))) begin
      $error("%s %m: unknown control ce_in=%b we_in=%b addr_in=%h", NAME, ce_in, we_in, addr_in);
    end
  end

endmodule
