module ery_rst_sync (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  // downstream assertions sample the released reset in disable iff, a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  logic [1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_n_out = sync_q[1];

`ifndef SYNTHESIS
  released_only_after_input :
  assert property (@(posedge clk) rst_n_out |-> rst_n_in);

  release_after_input_held :
  assert property (@(posedge clk) $rose(rst_n_out) |-> $past(rst_n_in));
`endif

endmodule
