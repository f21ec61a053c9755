module ery_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = ery_pkg::clog2_min1(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  T                   push_data,
    output logic               full,
    input  logic               pop,
    output T                   pop_data,
    output logic               empty,
    output logic [COUNT_W-1:0] count
);

  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] COUNT_FULL = COUNT_W'(DEPTH);

  T                    entries     [DEPTH];
  logic [   PTR_W-1:0] write_ptr_q;
  logic [   PTR_W-1:0] read_ptr_q;
  logic [ COUNT_W-1:0] count_q;
  logic [$bits(T)-1:0] head_bits;

  assign full  = (count_q == COUNT_FULL);
  assign empty = (count_q == '0);
  assign count = count_q;

  // head select, written as a mux so that no read indexes past the last entry
  always_comb begin
    head_bits = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (read_ptr_q == PTR_W'(i)) begin
        head_bits = entries[i];
      end
    end
  end

  assign pop_data = T'(head_bits);

  // storage
  always_ff @(posedge clk) begin
    if (push) begin
      entries[write_ptr_q] <= push_data;
    end
  end

  // pointers and occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == LAST) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == LAST) ? '0 : read_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // assertions
  if (DEPTH < 1) begin : g_depth_check
    $error("ery_fifo: DEPTH must be at least 1");
  end

`ifndef SYNTHESIS
  push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) !(push && full))
  else $error("ery_fifo: push while full");

  pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && empty))
  else $error("ery_fifo: pop while empty");
`endif

endmodule
