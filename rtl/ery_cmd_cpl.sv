module ery_cmd_cpl #(
    parameter ery_pkg::ery_cfg_t CFG = ery_pkg::CFG_FULL
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  ery_pkg::reg_cfg_t                                reg_cfg,
    input  logic                                             cpl_valid,
    output logic                                             cpl_ready,
    input  ery_pkg::cpl_t                                    cpl_data,
    input  logic                   [                    1:0] release_valid,
    input  ery_pkg::token_exit_t   [                    1:0] release_i,
    input  logic                                             flush_done_valid,
    input  ery_pkg::flush_counts_t                           flush_done_counts,
    input  logic                                             read_done_valid,
    input  logic                   [ ery_pkg::CPL_TAG_W-1:0] read_done_tag,
    input  logic                                             read_done_error,
    output logic                                             barrier_done,
    output logic                   [  ery_pkg::AXI_ID_W-1:0] m_axi_awid,
    output logic                   [ery_pkg::AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic                   [                    7:0] m_axi_awlen,
    output logic                   [                    2:0] m_axi_awsize,
    output logic                   [                    1:0] m_axi_awburst,
    output logic                                             m_axi_awlock,
    output logic                   [                    3:0] m_axi_awcache,
    output logic                   [                    2:0] m_axi_awprot,
    output logic                                             m_axi_awvalid,
    input  logic                                             m_axi_awready,
    output logic                   [ery_pkg::AXI_DATA_W-1:0] m_axi_wdata,
    output logic                   [ery_pkg::AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                                             m_axi_wlast,
    output logic                                             m_axi_wvalid,
    input  logic                                             m_axi_wready,
    input  logic                   [  ery_pkg::AXI_ID_W-1:0] m_axi_bid,
    input  logic                   [                    1:0] m_axi_bresp,
    input  logic                                             m_axi_bvalid,
    output logic                                             m_axi_bready,
    output logic                   [                   15:0] cpl_credit,
    output logic                                             cpl_accepted,
    output logic                   [                   15:0] cpl_tail,
    output logic                                             cpl_written,
    output logic                                             cmd_rejected,
    output logic                                             cpl_write_error,
    output logic                   [                   15:0] cpl_write_error_index,
    output logic                                             idle
);

  localparam int unsigned INDEX_W = 16;
  localparam int unsigned ENTRY_W = ery_pkg::CPL_BYTES * 8;
  localparam int unsigned ENTRY_SHIFT = $clog2(ery_pkg::CPL_BYTES);
  localparam int unsigned PAGE_SHIFT = 12;
  localparam int unsigned PAGE_ENTRIES_W = PAGE_SHIFT - ENTRY_SHIFT;
  localparam int unsigned PAGE_W = INDEX_W - PAGE_ENTRIES_W;
  localparam int unsigned HIGH_LSB = PAGE_SHIFT + PAGE_W;
  localparam int unsigned ADDR_W = ery_pkg::AXI_ADDR_W;
  localparam int unsigned LANES = ery_pkg::AXI_DATA_W / ENTRY_W;
  localparam int unsigned ENTRY_STRB_W = ery_pkg::CPL_BYTES;
  localparam int unsigned DEPTH = CFG.cpl_entries;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned BUF_PTR_W = ery_pkg::clog2_min1(DEPTH);
  localparam logic [BUF_PTR_W-1:0] BUF_LAST = BUF_PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] BUF_FULL = COUNT_W'(DEPTH);
  localparam int unsigned LANE_COUNT = 2;
  localparam logic [6:0] FENCE_OPCODE = 7'(ery_pkg::OP_FENCE);
  localparam logic [6:0] FLUSH_OPCODE = 7'(ery_pkg::OP_FLUSH);
  localparam logic [6:0] READ_OPCODE = 7'(ery_pkg::OP_READ);

  // writes in flight are bounded only by this count. It covers a 256-cycle write response
  // latency at one completion every two cycles, the most that the fetch can deliver.
  localparam int unsigned OUTSTANDING = 128;
  localparam int unsigned OUTSTANDING_W = $clog2(OUTSTANDING + 1);
  localparam int unsigned FLAG_W = $clog2(OUTSTANDING);

  if (LANES != 2 || ENTRY_W != 128) begin : g_lanes_check
    $error("ery_cmd_cpl: a data beat must hold exactly two 16-byte completion entries");
  end

  // flush counts do not travel with the parser's record, so the buffer keeps only the first
  // dword's fields
  typedef struct packed {
    logic [15:0]          cmd_id;
    ery_pkg::cpl_status_e status;
    logic [6:0]           opcode;
  } entry_t;

  logic                                         active_q;
  logic                   [        INDEX_W-1:0] ring_mask_q;

  // buffer
  logic                                         buf_push;
  logic                                         buf_pop;
  logic                                         buf_full;
  logic                                         buf_empty;
  entry_t                                       buf_head;
  entry_t                                       entries_q        [DEPTH];
  logic                   [      BUF_PTR_W-1:0] buf_wr_ptr_q;
  logic                   [      BUF_PTR_W-1:0] buf_rd_ptr_q;
  logic                   [        COUNT_W-1:0] buf_count_q;
  logic                   [          DEPTH-1:0] held_q;
  logic                   [          DEPTH-1:0] aborted_q;
  logic                                         head_held;
  logic                                         head_aborted;

  // fence and flush
  logic                                         head_barrier;
  logic                                         head_flush;
  logic                                         barrier_ready;
  logic                   [     LANE_COUNT-1:0] released_q;
  logic                                         flush_done_q;
  ery_pkg::flush_counts_t                       counts_q;
  ery_pkg::cpl_status_e                         head_status;
  logic                                         head_read;
  logic                                         head_read_done;
  logic                                         head_read_error;
  logic                   [          DEPTH-1:0] read_done_q;
  logic                   [          DEPTH-1:0] read_error_q;
  logic                   [               31:0] head_packets;
  logic                   [               63:0] head_bytes;

  // credit
  logic                   [        INDEX_W-1:0] accept_ptr_q;
  logic                   [        INDEX_W-1:0] credit_q;
  logic                   [        INDEX_W-1:0] ring_credit;
  logic                   [        INDEX_W-1:0] buf_credit;
  logic                                         accepted_q;
  logic                                         accepted_qq;
  logic                   [        COUNT_W-1:0] owed_q;
  logic                                         owed_release;

  // write issue
  logic                   [        INDEX_W-1:0] wr_ptr_q;
  logic                   [        INDEX_W-1:0] wr_next_q;
  logic                                         phase_q;
  logic                                         ring_room;
  logic                                         slot_free;
  logic                                         issue;
  logic                   [               31:0] entry_dw0;
  logic                   [           PAGE_W:0] page_sum;
  logic                   [ADDR_W-HIGH_LSB-1:0] base_high_next_q;
  logic                   [        ENTRY_W-1:0] entry;
  logic                   [  OUTSTANDING_W-1:0] outstanding_q;
  logic                   [    OUTSTANDING-1:0] rejected_q;

  // responses
  logic                                         b_take;
  logic                   [        INDEX_W-1:0] tail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q    <= 1'b0;
      ring_mask_q <= '0;
    end else begin
      active_q    <= 1'b1;
      ring_mask_q <= ~({INDEX_W{1'b1}} << reg_cfg.cpl_size_log2);
    end
  end

  // completion buffer
  assign cpl_ready = !buf_full;
  assign buf_push  = cpl_valid && cpl_ready;
  assign buf_full  = (buf_count_q == BUF_FULL);
  assign buf_empty = (buf_count_q == '0);

  always_ff @(posedge clk) begin
    if (buf_push) begin
      entries_q[buf_wr_ptr_q] <= '{
          cmd_id: cpl_data.cmd_id,
          status: cpl_data.status,
          opcode: cpl_data.opcode
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_wr_ptr_q <= '0;
      buf_rd_ptr_q <= '0;
      buf_count_q  <= '0;
    end else begin
      if (buf_push) begin
        buf_wr_ptr_q <= (buf_wr_ptr_q == BUF_LAST) ? '0 : buf_wr_ptr_q + 1'b1;
      end
      if (buf_pop) begin
        buf_rd_ptr_q <= (buf_rd_ptr_q == BUF_LAST) ? '0 : buf_rd_ptr_q + 1'b1;
      end
      buf_count_q <= buf_count_q + COUNT_W'(buf_push) - COUNT_W'(buf_pop);
    end
  end

  // batch hold
  // the held entries are always the youngest in the buffer and belong to the one open batch. The
  // next record that is not held ends that batch, which releases them or marks them aborted.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q    <= '0;
      aborted_q <= '0;
    end else if (buf_push) begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (BUF_PTR_W'(i) == buf_wr_ptr_q) begin
          held_q[i]    <= cpl_data.batch_held;
          aborted_q[i] <= 1'b0;
        end else if (!cpl_data.batch_held) begin
          held_q[i]    <= 1'b0;
          aborted_q[i] <= aborted_q[i] || (cpl_data.batch_abort && held_q[i]);
        end
      end
    end
  end

  // head select, written as a mux so that no read indexes past the last entry
  always_comb begin
    buf_head        = '0;
    head_held       = 1'b0;
    head_aborted    = 1'b0;
    head_read_done  = 1'b0;
    head_read_error = 1'b0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (buf_rd_ptr_q == BUF_PTR_W'(i)) begin
        buf_head        = entries_q[i];
        head_held       = held_q[i];
        head_aborted    = aborted_q[i];
        head_read_done  = read_done_q[i];
        head_read_error = read_error_q[i];
      end
    end
  end

  // fence and flush completion
  // releases and the flush counts may come before the record reaches the head, in any order.
  // Only one fence or flush is open at a time, so one set of flags serves, and it is cleared
  // when the completion is issued.
  assign head_barrier = !head_aborted && (buf_head.status == ery_pkg::ST_OK)
      && (buf_head.opcode == FENCE_OPCODE || buf_head.opcode == FLUSH_OPCODE);
  assign head_flush = head_barrier && (buf_head.opcode == FLUSH_OPCODE);
  assign barrier_ready = (&released_q) && (flush_done_q || !head_flush);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_q   <= '0;
      flush_done_q <= 1'b0;
      barrier_done <= 1'b0;
    end else begin
      if (issue && head_barrier) begin
        released_q   <= '0;
        flush_done_q <= 1'b0;
      end else begin
        released_q   <= released_q | release_valid;
        flush_done_q <= flush_done_q || flush_done_valid;
      end
      barrier_done <= issue && head_barrier;
    end
  end

  always_ff @(posedge clk) begin
    if (flush_done_valid) begin
      counts_q <= flush_done_counts;
    end
  end

  // read completion
  // the parser tags a read with the buffer entry that its record takes, and the read-back unit
  // may answer before the record reaches the head, so the answer waits in that entry's flags
  assign head_read = !head_aborted && (buf_head.status == ery_pkg::ST_OK)
      && (buf_head.opcode == READ_OPCODE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_done_q  <= '0;
      read_error_q <= '0;
    end else begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (read_done_valid && read_done_tag == ery_pkg::CPL_TAG_W'(i)) begin
          read_done_q[i]  <= 1'b1;
          read_error_q[i] <= read_done_error;
        end else if (issue && head_read && buf_rd_ptr_q == BUF_PTR_W'(i)) begin
          read_done_q[i]  <= 1'b0;
          read_error_q[i] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    head_status = head_aborted ? ery_pkg::ST_BATCH_ABORTED : buf_head.status;
    if (head_read && head_read_error) begin
      head_status = ery_pkg::ST_BUS_ERROR;
    end
    head_packets = '0;
    head_bytes   = '0;
    if (head_flush) begin
      head_status  = counts_q.error ? ery_pkg::ST_COUNT_ERROR : ery_pkg::ST_OK;
      head_packets = counts_q.packets;
      head_bytes   = counts_q.bytes;
    end
  end

  // ring and buffer credit
  // the credit counts ring slots and buffer entries not yet promised to a completion, whichever
  // is fewer. It is registered, so an accepted completion leaves it two cycles later, and
  // cpl_accepted is delayed to the same cycle so that the fetch never sees the credit before the
  // matching pulse. The fetch promised both entries of an overflow write, so their one record
  // owes it a second pulse, which is sent in the next cycle without a pulse of its own.
  assign ring_credit  = ~(accept_ptr_q - reg_cfg.cpl_head) & ring_mask_q;
  assign buf_credit   = INDEX_W'(BUF_FULL - buf_count_q);

  assign owed_release = !accepted_q && (owed_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_ptr_q <= '0;
      credit_q     <= '0;
      accepted_q   <= 1'b0;
      accepted_qq  <= 1'b0;
      owed_q       <= '0;
    end else begin
      if (buf_push) begin
        accept_ptr_q <= (accept_ptr_q + 1'b1) & ring_mask_q;
      end
      credit_q    <= (buf_credit < ring_credit) ? buf_credit : ring_credit;
      accepted_q  <= buf_push;
      accepted_qq <= accepted_q || owed_release;
      owed_q <= owed_q + COUNT_W'(buf_push && cpl_data.ovf_pair) - COUNT_W'(owed_release);
    end
  end

  assign cpl_credit = credit_q;
  assign cpl_accepted = accepted_qq;

  // write issue
  assign ring_room = (wr_next_q != reg_cfg.cpl_head);
  assign slot_free = (!m_axi_awvalid || m_axi_awready) && (!m_axi_wvalid || m_axi_wready);
  assign issue = !buf_empty && ring_room && slot_free
      && (outstanding_q < OUTSTANDING_W'(OUTSTANDING))
      && !head_held && (!head_barrier || barrier_ready) && (!head_read || head_read_done);
  assign buf_pop = issue;

  assign entry_dw0 = {phase_q, buf_head.opcode, head_status, buf_head.cmd_id};
  assign entry = {head_bytes, head_packets, entry_dw0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q  <= '0;
      wr_next_q <= 16'd1;
      phase_q   <= 1'b1;
    end else if (issue) begin
      wr_ptr_q  <= wr_next_q;
      wr_next_q <= (wr_next_q + 1'b1) & ring_mask_q;
      if (wr_next_q == '0) begin
        phase_q <= !phase_q;
      end
    end
  end

  // the ring base is 4 KB aligned and a ring holds at most 1 MB, so the entry offset is added
  // to eight page bits and the carry selects a registered increment of the bits above. The
  // increment lags the base by a cycle, which is safe because the base only changes while
  // fetching is disabled.
  assign page_sum = {1'b0, reg_cfg.cpl_base[HIGH_LSB-1:PAGE_SHIFT]}
      + {1'b0, wr_ptr_q[INDEX_W-1:PAGE_ENTRIES_W]};

  always_ff @(posedge clk) begin
    base_high_next_q <= reg_cfg.cpl_base[ADDR_W-1:HIGH_LSB] + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_awvalid <= 1'b0;
      m_axi_wvalid  <= 1'b0;
    end else begin
      if (issue) begin
        m_axi_awvalid <= 1'b1;
      end else if (m_axi_awready) begin
        m_axi_awvalid <= 1'b0;
      end
      if (issue) begin
        m_axi_wvalid <= 1'b1;
      end else if (m_axi_wready) begin
        m_axi_wvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      m_axi_awaddr <= {
        page_sum[PAGE_W] ? base_high_next_q : reg_cfg.cpl_base[ADDR_W-1:HIGH_LSB],
        page_sum[PAGE_W-1:0],
        wr_ptr_q[PAGE_ENTRIES_W-1:0],
        ENTRY_SHIFT'(0)
      };
      m_axi_wdata <= {LANES{entry}};
      m_axi_wstrb <= wr_ptr_q[0] ? {{ENTRY_STRB_W{1'b1}}, {ENTRY_STRB_W{1'b0}}}
          : {{ENTRY_STRB_W{1'b0}}, {ENTRY_STRB_W{1'b1}}};
    end
  end

  assign m_axi_awid    = ery_pkg::AXI_ID_CPL;
  assign m_axi_awlen   = 8'd0;
  assign m_axi_awsize  = 3'(ENTRY_SHIFT);
  assign m_axi_awburst = 2'b01;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_wlast   = 1'b1;

  // write responses
  // responses of one ID return in order, so the oldest write is always the one answered.
  assign m_axi_bready = active_q;
  assign b_take = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      tail_q        <= '0;
    end else begin
      outstanding_q <= outstanding_q + OUTSTANDING_W'(issue) - OUTSTANDING_W'(b_take);
      if (b_take) begin
        tail_q <= (tail_q + 1'b1) & ring_mask_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      rejected_q[wr_ptr_q[FLAG_W-1:0]] <= (head_status != ery_pkg::ST_OK);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_written     <= 1'b0;
      cmd_rejected    <= 1'b0;
      cpl_write_error <= 1'b0;
    end else begin
      cpl_written     <= b_take;
      cmd_rejected    <= b_take && rejected_q[tail_q[FLAG_W-1:0]];
      cpl_write_error <= b_take && m_axi_bresp[1];
    end
  end

  always_ff @(posedge clk) begin
    if (b_take) begin
      cpl_write_error_index <= tail_q;
    end
  end

  assign cpl_tail = tail_q;
  assign idle = buf_empty && (outstanding_q == '0) && (owed_q == '0);

  logic unused_cpl;
  assign unused_cpl = ^{
    reg_cfg, cpl_data.packets, cpl_data.bytes, m_axi_bid, m_axi_bresp[0], release_i
  };

`ifndef SYNTHESIS
  logic [INDEX_W-1:0] aw_index_q;
  logic [INDEX_W-1:0] last_aw_index_q;
  logic aw_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_index_q      <= '0;
      last_aw_index_q <= '0;
      aw_seen_q       <= 1'b0;
    end else begin
      if (issue) begin
        aw_index_q <= wr_ptr_q;
      end
      if (m_axi_awvalid && m_axi_awready) begin
        last_aw_index_q <= aw_index_q;
        aw_seen_q       <= 1'b1;
      end
    end
  end

  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ));

  w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb}
  ));

  strobe_matches_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && m_axi_wvalid |-> m_axi_wstrb[ENTRY_STRB_W] == m_axi_awaddr[ENTRY_SHIFT]);

  never_into_full_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> ((wr_ptr_q + 1'b1) & ring_mask_q) != reg_cfg.cpl_head);

  writes_in_ring_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && m_axi_awready && aw_seen_q
      |-> aw_index_q == ((last_aw_index_q + 1'b1) & ring_mask_q));

  outstanding_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      outstanding_q <= OUTSTANDING_W'(OUTSTANDING) && (b_take -> outstanding_q != '0));

  b_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid |-> m_axi_bid == ery_pkg::AXI_ID_CPL);

  one_release_per_lane :
  assert property (@(posedge clk) disable iff (!rst_n) (release_valid & released_q) == '0);

  release_of_fence_or_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid[0] |-> release_i[0].op inside {ery_pkg::TOK_FENCE, ery_pkg::TOK_FLUSH});

  release_of_fence_or_flush_lane1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid[1] |-> release_i[1].op inside {ery_pkg::TOK_FENCE, ery_pkg::TOK_FLUSH});

  one_read_done_per_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_done_valid |-> !read_done_q[read_done_tag]);

  read_issued_when_done :
  assert property (@(posedge clk) disable iff (!rst_n) issue && head_read |-> head_read_done);

  owed_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(owed_q) <= DEPTH);

  one_flush_count :
  assert property (@(posedge clk) disable iff (!rst_n) flush_done_valid |-> !flush_done_q);

  // the fetch promises every command a buffer entry before it reads the command
  buffer_promised :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> !buf_full);

  held_not_issued :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !head_held);

  held_record_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_push && cpl_data.batch_held |-> cpl_data.status == ery_pkg::ST_OK);

  credit_never_over_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_push |-> ((accept_ptr_q + 1'b1) & ring_mask_q) != reg_cfg.cpl_head);

  write_error_is_a_response :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_write_error |-> cpl_written);

  write_error_names_its_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_take && m_axi_bresp[1]
      |=> cpl_write_error && cpl_write_error_index == $past(
      tail_q
  ));
`endif

endmodule
