module ery_cmd_token #(
    parameter ery_pkg::ery_cfg_t CFG = ery_pkg::CFG_FULL,
    parameter type encoded_t = logic
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    enc_valid,
    output logic                                    enc_ready,
    input  encoded_t                                enc,
    input  logic                                    barrier_done,
    output logic                                    tok_push,
    output ery_pkg::token_t                         tok_token,
    input  logic                                    tok_space,
    output logic                                    tok_commit,
    output logic                                    tok_rollback,
    output logic                                    mask_push,
    output logic               [ery_pkg::KEY_W-1:0] mask_data,
    input  logic                                    mask_space,
    output logic                                    read_req_valid,
    input  logic                                    read_req_ready,
    output ery_pkg::read_req_t                      read_req,
    output logic                                    cpl_valid,
    input  logic                                    cpl_ready,
    output ery_pkg::cpl_t                           cpl_data,
    output logic                                    busy
);

  localparam int unsigned INDEX_W = 16;
  localparam int unsigned KEY_W = ery_pkg::KEY_W;
  localparam int unsigned CW_W = ery_pkg::OVF_CW_W;
  localparam int unsigned BATCH_W = ery_pkg::BATCH_LEN_W;
  localparam int unsigned TAG_W = ery_pkg::CPL_TAG_W;
  localparam int unsigned READ_ADDR_LSB = 6;
  localparam logic [TAG_W-1:0] TAG_LAST = TAG_W'(CFG.cpl_entries - 1);

  // stage handshakes
  logic s4_valid_q;
  logic s5_valid_q;
  logic s4_ready;
  logic s5_ready;
  logic s4_load;
  logic s4_done;
  logic s4_wait;
  logic s4_space;

  // error injection
  logic [CW_W-1:0] flip;
  logic [CW_W-1:0] flipped;

  // token stage
  logic s4_push_q;
  logic s4_commit_q;
  logic s4_rollback_q;
  logic s4_barrier_q;
  logic s4_pair_q;
  logic s4_read_q;
  logic barrier_open_q;
  ery_pkg::token_t s4_token_q;
  logic [KEY_W-1:0] s4_mask_q;
  ery_pkg::read_req_t s4_read_req_q;
  ery_pkg::cpl_t s4_cpl_q;
  logic [INDEX_W-1:0] s4_index_q;
  logic [TAG_W-1:0] cpl_tag_q;

  // completion stage
  logic [INDEX_W-1:0] s5_index_q;

  // stage flow
  assign s5_ready  = !s5_valid_q || cpl_ready;
  assign s4_wait   = s4_barrier_q && barrier_open_q;
  assign s4_space  = tok_space && (!s4_pair_q || mask_space) && (!s4_read_q || read_req_ready);
  assign s4_done   = s4_valid_q && s5_ready && (!s4_push_q || s4_space) && !s4_wait;
  assign s4_ready  = !s4_valid_q || s4_done;
  assign s4_load   = enc_valid && s4_ready;
  assign enc_ready = s4_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
    end else begin
      if (s4_ready) begin
        s4_valid_q <= enc_valid;
      end
      if (s5_ready) begin
        s5_valid_q <= s4_done;
      end
    end
  end

  // error injection
  always_comb begin
    flip = '0;
    if (enc.inject_count != 2'd0) begin
      flip = CW_W'(1) << enc.inject_pos0;
    end
    if (enc.inject_count == 2'd2) begin
      flip ^= CW_W'(1) << enc.inject_pos1;
    end
  end

  assign flipped = enc.codeword ^ flip;

  // token, mask, read request and completion record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_push_q     <= 1'b0;
      s4_commit_q   <= 1'b0;
      s4_rollback_q <= 1'b0;
      s4_barrier_q  <= 1'b0;
      s4_pair_q     <= 1'b0;
      s4_read_q     <= 1'b0;
    end else if (s4_load) begin
      s4_push_q     <= enc.push;
      s4_commit_q   <= enc.commit;
      s4_rollback_q <= enc.rollback;
      s4_barrier_q  <= enc.barrier;
      s4_pair_q     <= enc.push && enc.pair;
      s4_read_q     <= enc.push && enc.read;
    end
  end

  always_ff @(posedge clk) begin
    if (s4_load) begin
      s4_index_q <= enc.index;
      s4_token_q <= '{
          op: enc.token_op,
          tree: enc.tree,
          level: enc.level,
          row: enc.row[ery_pkg::ROW_W-1:0],
          slot: enc.slot,
          data:
          enc.pair
          ?
          ery_pkg::RULE_CW_W'(flipped[CW_W-1:KEY_W])
          :
          flipped[ery_pkg::RULE_CW_W-1:0],
          cpl_tag: '0,
          last: enc.commit,
          batch_len: ery_pkg::BATCH_LEN_W'(1)
      };
      s4_mask_q <= flipped[KEY_W-1:0];
      s4_read_req_q <= '{
          cpl_tag: '0,
          lane: enc.lane,
          tree: enc.tree,
          level: enc.level,
          row: enc.row,
          slot: enc.slot,
          addr: {enc.read_addr, READ_ADDR_LSB'(0)}
      };
      s4_cpl_q <= '{
          cmd_id: enc.cmd_id,
          status: enc.status,
          opcode: enc.opcode,
          packets: '0,
          bytes: '0,
          batch_held: enc.held,
          batch_abort: enc.rollback,
          ovf_pair: enc.pair
      };
    end
  end

  // completion tag
  // the completion writer places every record in the next entry of its buffer, so the count of
  // records modulo the buffer size names the entry of this command's completion
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_tag_q <= '0;
    end else if (s4_done) begin
      cpl_tag_q <= (cpl_tag_q == TAG_LAST) ? '0 : cpl_tag_q + 1'b1;
    end
  end

  // token push, commit and rollback
  // a batch ended by a NOP commits without a push, and a failing command rolls back without one
  always_comb begin
    tok_token = s4_token_q;
    tok_token.cpl_tag = cpl_tag_q;
    read_req = s4_read_req_q;
    read_req.cpl_tag = cpl_tag_q;
  end

  assign tok_push = s4_done && s4_push_q;
  assign tok_commit = s4_done && s4_commit_q;
  assign tok_rollback = s4_done && s4_rollback_q;
  assign mask_push = s4_done && s4_pair_q;
  assign mask_data = s4_mask_q;
  assign read_req_valid = s4_done && s4_read_q;

  // open fence or flush
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      barrier_open_q <= 1'b0;
    end else if (tok_push && s4_barrier_q) begin
      barrier_open_q <= 1'b1;
    end else if (barrier_done) begin
      barrier_open_q <= 1'b0;
    end
  end

  // completion register, loaded as the token is committed
  always_ff @(posedge clk) begin
    if (s4_done) begin
      cpl_data   <= s4_cpl_q;
      s5_index_q <= s4_index_q;
    end
  end

  assign cpl_valid = s5_valid_q;
  assign busy = s4_valid_q || s5_valid_q;

`ifndef SYNTHESIS
  logic [INDEX_W-1:0] last_cpl_index_q;
  logic last_cpl_pair_q;
  logic cpl_seen_q;
  logic [2:0] in_flight_q;
  logic [2:0] stage_entries;
  logic [BATCH_W-1:0] uncommitted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_seen_q <= 1'b0;
      last_cpl_index_q <= '0;
      last_cpl_pair_q <= 1'b0;
    end else if (cpl_valid && cpl_ready) begin
      cpl_seen_q <= 1'b1;
      last_cpl_index_q <= s5_index_q;
      last_cpl_pair_q <= cpl_data.ovf_pair;
    end
  end

  // ring entries held in the stages, two for a stage that holds an overflow write
  assign stage_entries = (s4_valid_q ? 3'd1 + 3'(s4_cpl_q.ovf_pair) : 3'd0)
      + (s5_valid_q ? 3'd1 + 3'(cpl_data.ovf_pair) : 3'd0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + (s4_load ? 3'd1 + 3'(enc.pair) : 3'd0)
          - ((cpl_valid && cpl_ready) ? 3'd1 + 3'(cpl_data.ovf_pair) : 3'd0);
    end
  end

  // every entry taken from the encode stage is counted in a stage until its completion is taken
  nothing_lost :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight_q == stage_entries);

  s4_held :
  assert property (@(posedge clk) disable iff (!rst_n) s4_valid_q && !s4_done |=> $stable(
      {s4_valid_q, s4_push_q, s4_token_q, s4_mask_q, s4_read_req_q, s4_cpl_q}
  ));

  cpl_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && !cpl_ready |=> cpl_valid && $stable(
      cpl_data
  ));

  push_with_space :
  assert property (@(posedge clk) disable iff (!rst_n) tok_push |-> tok_space);

  mask_push_with_token :
  assert property (@(posedge clk) disable iff (!rst_n)
      mask_push |-> tok_push && mask_space && tok_token.op == ery_pkg::TOK_OVF_WR);

  overflow_token_with_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      tok_push && tok_token.op == ery_pkg::TOK_OVF_WR |-> mask_push);

  read_request_with_token :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_req_valid |-> read_req_ready && tok_push && tok_commit
      && tok_token.op == ery_pkg::TOK_READ);

  read_token_with_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      tok_push && tok_token.op == ery_pkg::TOK_READ |-> read_req_valid);

  read_alone :
  assert property (@(posedge clk) disable iff (!rst_n) read_req_valid |-> uncommitted_q == '0);

  push_only_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      tok_push |-> s4_cpl_q.status == ery_pkg::ST_OK);

  // a batch holds its uncommitted tokens until one command commits or rolls back all of them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uncommitted_q <= '0;
    end else if (tok_commit || tok_rollback) begin
      uncommitted_q <= '0;
    end else if (tok_push) begin
      uncommitted_q <= uncommitted_q + 1'b1;
    end
  end

  batch_within_largest :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(uncommitted_q) + 32'(tok_push) <= CFG.max_batch);

  commit_or_rollback :
  assert property (@(posedge clk) disable iff (!rst_n) !(tok_commit && tok_rollback));

  rollback_without_push :
  assert property (@(posedge clk) disable iff (!rst_n) tok_rollback |-> !tok_push);

  commit_has_tokens :
  assert property (@(posedge clk) disable iff (!rst_n)
      tok_commit |-> tok_push || uncommitted_q != '0);

  held_only_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && cpl_data.batch_held |-> cpl_data.status == ery_pkg::ST_OK
      && !cpl_data.batch_abort);

  one_barrier_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      tok_push && s4_barrier_q |-> !barrier_open_q);

  barrier_done_when_open :
  assert property (@(posedge clk) disable iff (!rst_n) barrier_done |-> barrier_open_q);

  cpl_in_ring_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && cpl_ready && cpl_seen_q
      |-> s5_index_q == last_cpl_index_q + 16'd1 + 16'(last_cpl_pair_q)
      || s5_index_q <= 16'(last_cpl_pair_q));
`endif

endmodule
