module ery_cmd_cpl_sva (
    input logic                               clk,
    input logic                               rst_n,
    input logic        [                15:0] ring_mask,
    input logic        [ery_pkg::AXI_ADDR_W-1:0] cpl_base,
    input logic                               push,
    input logic        [                15:0] push_id,
    input logic        [                 6:0] push_opcode,
    input logic                               issue,
    input logic        [                15:0] head_id,
    input logic        [                 6:0] head_opcode,
    input logic        [                15:0] wr_ptr,
    input logic                               phase,
    input logic                               awvalid,
    input logic        [ery_pkg::AXI_ADDR_W-1:0] awaddr
);

  localparam int unsigned SEQ_W = 17;
  localparam int unsigned KEEP = 256;

  // every record taken, in order, and the count of completions issued
  logic [     15:0] kept_id    [KEEP];
  logic [      6:0] kept_opcode[KEEP];
  logic [SEQ_W-1:0] pushed_q;
  logic [SEQ_W-1:0] issued_q;
  logic [     15:0] turn_index_q;
  logic             turn_phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q     <= '0;
      issued_q     <= '0;
      turn_index_q <= '0;
      turn_phase_q <= 1'b1;
    end else begin
      if (push) begin
        kept_id[pushed_q[7:0]]     <= push_id;
        kept_opcode[pushed_q[7:0]] <= push_opcode;
      end
      pushed_q <= pushed_q + SEQ_W'(push);
      issued_q <= issued_q + SEQ_W'(issue);

      // ring order: each entry follows the one before it, and the phase turns at the wrap
      if (issue) begin
        turn_index_q <= (turn_index_q + 1'b1) & ring_mask;
        if (((turn_index_q + 1'b1) & ring_mask) == '0) begin
          turn_phase_q <= !turn_phase_q;
        end
      end
    end
  end

  // the oldest record not yet issued is the one issued, into the ring entry of its turn
  issue_has_a_record :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> issued_q != pushed_q);

  written_in_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> head_id == kept_id[issued_q[7:0]] && head_opcode == kept_opcode[issued_q[7:0]]
          && wr_ptr == turn_index_q && phase == turn_phase_q);

  address_of_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |=> awvalid && awaddr == $past(cpl_base + {44'd0, turn_index_q, 4'd0}));

  records_within_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) pushed_q - issued_q <= SEQ_W'(KEEP));

endmodule

bind ery_cmd_cpl ery_cmd_cpl_sva u_cmd_cpl_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .ring_mask  (ring_mask_q),
    .cpl_base   (reg_cfg.cpl_base),
    .push       (buf_push),
    .push_id    (cpl_data.cmd_id),
    .push_opcode(cpl_data.opcode),
    .issue      (issue),
    .head_id    (buf_head.cmd_id),
    .head_opcode(buf_head.opcode),
    .wr_ptr     (wr_ptr_q),
    .phase      (phase_q),
    .awvalid    (m_axi_awvalid),
    .awaddr     (m_axi_awaddr)
);
