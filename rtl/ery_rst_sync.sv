module ery_rst_sync #(
    parameter int unsigned COPIES = 1
) (
    input  logic              clk,
    input  logic              rst_n_in,
    output logic [COPIES-1:0] rst_n_out
);

  logic first_q;

  // second stage, one copy per unit
  // keep stops synthesis from joining the equal copies back into one net across the die
  // downstream assertions sample the released reset in disable iff, a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  (* keep *) logic [COPIES-1:0] copy_q;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      first_q <= 1'b0;
    end else begin
      first_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      copy_q <= '0;
    end else begin
      copy_q <= {COPIES{first_q}};
    end
  end

  assign rst_n_out = copy_q;

`ifndef SYNTHESIS
  released_only_after_input :
  assert property (@(posedge clk) |rst_n_out |-> rst_n_in);

  release_after_input_held :
  assert property (@(posedge clk) $rose(rst_n_out[0]) |-> $past(rst_n_in));

  copies_release_together :
  assert property (@(posedge clk) rst_n_out == '0 || rst_n_out == '1);
`endif

endmodule
