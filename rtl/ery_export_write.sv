module ery_export_write #(
    parameter type record_t = ery_pkg::export_record_t,
    parameter type aw_t = ery_pkg::axi_aw_t,
    parameter type w_t = ery_pkg::axi_w_t,
    parameter type b_t = ery_pkg::axi_b_t,
    localparam int unsigned INDEX_W = 16,
    localparam int unsigned INFLIGHT_W = INDEX_W + 1,
    localparam int unsigned FLOW_W = ery_pkg::FLOW_W
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic    [ery_pkg::AXI_ADDR_W-1:0] exp_base,
    input  logic    [                    4:0] exp_size_log2,
    input  logic    [                   15:0] exp_head,
    input  logic                              record_push,
    output logic                              record_room,
    output logic    [            INDEX_W-1:0] reserve_index,
    output logic                              reserve_phase,
    input  logic                              record_valid,
    input  record_t                           record,
    output logic    [         INFLIGHT_W-1:0] inflight,
    output logic                              response_taken,
    output logic    [                   15:0] exp_tail,
    output logic                              record_written,
    output logic                              write_error,
    output logic    [             FLOW_W-1:0] write_error_flow,
    output aw_t                               m_aw,
    output logic                              m_awvalid,
    input  logic                              m_awready,
    output w_t                                m_w,
    output logic                              m_wvalid,
    input  logic                              m_wready,
    input  b_t                                m_b,
    input  logic                              m_bvalid,
    output logic                              m_bready
);

  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned SENT_DEPTH = 128;
  localparam int unsigned SENT_COUNT_W = $clog2(SENT_DEPTH + 1);
  localparam int unsigned RECORD_SHIFT = 5;
  localparam int unsigned PAGE_SHIFT = 12;
  localparam int unsigned PAGE_ENTRIES_W = PAGE_SHIFT - RECORD_SHIFT;
  localparam int unsigned PAGE_W = INDEX_W - PAGE_ENTRIES_W;
  localparam int unsigned HIGH_LSB = PAGE_SHIFT + PAGE_W;
  localparam int unsigned ADDR_W = ery_pkg::AXI_ADDR_W;

  typedef logic [FLOW_W-1:0] flow_t;

  // ring
  logic [INDEX_W-1:0] ring_mask_q;
  logic [INDEX_W-1:0] reserve_q;
  logic [INDEX_W-1:0] reserve_next;
  logic phase_q;
  logic ring_room;
  logic [INFLIGHT_W-1:0] inflight_q;
  logic [OUT_COUNT_W-1:0] out_credit_q;
  logic b_take;
  logic [INDEX_W-1:0] tail_q;

  // output
  logic out_pop;
  logic out_full;
  logic out_empty;
  logic [OUT_COUNT_W-1:0] out_count;
  record_t out_head;
  logic slot_free;
  logic [PAGE_W:0] page_sum;
  logic [ADDR_W-HIGH_LSB-1:0] base_high_next_q;
  logic bready_q;
  logic sent_full;
  logic sent_empty;
  logic [SENT_COUNT_W-1:0] sent_count;
  flow_t sent_head;

  // ring
  // an index is reserved when a record enters the sum tree, so a record in the tree or in the
  // output queue already has its place in the ring
  assign reserve_next = (reserve_q + 1'b1) & ring_mask_q;
  assign ring_room = (reserve_next != exp_head);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_mask_q  <= '0;
      reserve_q    <= '0;
      phase_q      <= 1'b1;
      inflight_q   <= '0;
      out_credit_q <= OUT_COUNT_W'(OUT_DEPTH);
      tail_q       <= '0;
    end else begin
      ring_mask_q <= ~({INDEX_W{1'b1}} << exp_size_log2);
      if (record_push) begin
        reserve_q <= reserve_next;
        if (reserve_next == '0) begin
          phase_q <= !phase_q;
        end
      end
      inflight_q   <= inflight_q + INFLIGHT_W'(record_push) - INFLIGHT_W'(b_take);
      out_credit_q <= out_credit_q - OUT_COUNT_W'(record_push) + OUT_COUNT_W'(out_pop);
      if (b_take) begin
        tail_q <= (tail_q + 1'b1) & ring_mask_q;
      end
    end
  end

  assign record_room = ring_room && (out_credit_q != '0);
  assign reserve_index = reserve_q;
  assign reserve_phase = phase_q;
  assign inflight = inflight_q;
  assign response_taken = b_take;

  // output queue
  ery_fifo #(
      .T    (record_t),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (record_valid),
      .push_data(record),
      .full     (out_full),
      .pop      (out_pop),
      .pop_data (out_head),
      .empty    (out_empty),
      .count    (out_count)
  );

  // record write
  assign slot_free = (!m_awvalid || m_awready) && (!m_wvalid || m_wready);
  assign out_pop = !out_empty && slot_free && !sent_full;

  assign page_sum = {1'b0, exp_base[HIGH_LSB-1:PAGE_SHIFT]}
      + {1'b0, out_head.index[INDEX_W-1:PAGE_ENTRIES_W]};

  always_ff @(posedge clk) begin
    base_high_next_q <= exp_base[ADDR_W-1:HIGH_LSB] + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_awvalid <= 1'b0;
      m_wvalid  <= 1'b0;
    end else begin
      if (out_pop) begin
        m_awvalid <= 1'b1;
      end else if (m_awready) begin
        m_awvalid <= 1'b0;
      end
      if (out_pop) begin
        m_wvalid <= 1'b1;
      end else if (m_wready) begin
        m_wvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_pop) begin
      m_aw <= '{
          id: ery_pkg::AXI_ID_EXPORT,
          addr: {
            page_sum[PAGE_W] ? base_high_next_q : exp_base[ADDR_W-1:HIGH_LSB],
            page_sum[PAGE_W-1:0],
            out_head.index[PAGE_ENTRIES_W-1:0],
            RECORD_SHIFT'(0)
          },
          len: 8'd0,
          size: 3'(RECORD_SHIFT),
          burst: 2'b01,
          lock: 1'b0,
          cache: 4'b0011,
          prot: 3'b000
      };
      m_w <= '{
          data: {
            96'd0,
            out_head.stamp,
            out_head.bytes,
            out_head.packets,
            out_head.phase,
            14'd0,
            out_head.error,
            out_head.flow
          },
          strb: '1,
          last: 1'b1
      };
    end
  end

  // flows of the records awaiting their responses
  // export writes return in order on their own ID, so the oldest flow sent is the one answered.
  // A record waits in the output queue while the queue of sent flows is full.
  ery_fifo #(
      .T    (flow_t),
      .DEPTH(SENT_DEPTH)
  ) u_sent (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (out_pop),
      .push_data(out_head.flow),
      .full     (sent_full),
      .pop      (b_take),
      .pop_data (sent_head),
      .empty    (sent_empty),
      .count    (sent_count)
  );

  // write responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready_q <= 1'b0;
      record_written <= 1'b0;
      write_error <= 1'b0;
    end else begin
      bready_q <= 1'b1;
      record_written <= b_take;
      write_error <= b_take && m_b.resp[1];
    end
  end

  always_ff @(posedge clk) begin
    if (b_take) begin
      write_error_flow <= sent_head;
    end
  end

  assign m_bready = bready_q;
  assign b_take   = m_bvalid && bready_q;
  assign exp_tail = tail_q;

  logic unused_write;
  assign unused_write = ^{out_full, out_count, sent_count, m_b.id, m_b.resp[0], exp_base[PAGE_SHIFT-1:0]};

`ifndef SYNTHESIS
  record_only_into_free_ring_slot :
  assert property (@(posedge clk) disable iff (!rst_n) record_push |-> ring_room);

  output_queue_within_credit :
  assert property (@(posedge clk) disable iff (!rst_n) record_valid |-> !out_full);

  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_awvalid && !m_awready |=> m_awvalid && $stable(
      m_aw
  ));

  w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_wvalid && !m_wready |=> m_wvalid && $stable(
      m_w
  ));

  response_of_a_sent_record :
  assert property (@(posedge clk) disable iff (!rst_n) b_take |-> !sent_empty);

  sent_within_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) INFLIGHT_W'(sent_count) <= inflight_q);

  write_error_names_its_flow :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_take && m_b.resp[1]
      |=> write_error && write_error_flow == $past(
      sent_head
  ));

  write_error_is_a_response :
  assert property (@(posedge clk) disable iff (!rst_n) write_error |-> record_written);
`endif

endmodule
