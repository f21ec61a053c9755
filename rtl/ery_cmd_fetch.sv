module ery_cmd_fetch #(
    parameter ery_pkg::ery_cfg_t CFG = ery_pkg::CFG_FULL
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  ery_pkg::reg_cfg_t                           reg_cfg,
    input  logic                                        init_done,
    input  logic              [                   15:0] cpl_credit,
    input  logic                                        cpl_accepted,
    output logic              [  ery_pkg::AXI_ID_W-1:0] m_axi_arid,
    output logic              [ery_pkg::AXI_ADDR_W-1:0] m_axi_araddr,
    output logic              [                    7:0] m_axi_arlen,
    output logic              [                    2:0] m_axi_arsize,
    output logic              [                    1:0] m_axi_arburst,
    output logic                                        m_axi_arlock,
    output logic              [                    3:0] m_axi_arcache,
    output logic              [                    2:0] m_axi_arprot,
    output logic                                        m_axi_arvalid,
    input  logic                                        m_axi_arready,
    input  logic              [  ery_pkg::AXI_ID_W-1:0] m_axi_rid,
    input  logic              [ery_pkg::AXI_DATA_W-1:0] m_axi_rdata,
    input  logic              [                    1:0] m_axi_rresp,
    input  logic                                        m_axi_rlast,
    input  logic                                        m_axi_rvalid,
    output logic                                        m_axi_rready,
    output logic                                        cmd_valid,
    input  logic                                        cmd_ready,
    output logic              [     ery_pkg::CMD_W-1:0] cmd_data,
    output logic              [                   15:0] cmd_index,
    output logic                                        cmd_bus_error,
    output logic              [                   15:0] cmd_head,
    output logic                                        idle
);

  localparam int unsigned CMD_W = ery_pkg::CMD_W;
  localparam int unsigned ADDR_W = ery_pkg::AXI_ADDR_W;
  localparam int unsigned BEAT_W = ery_pkg::AXI_DATA_W;
  localparam int unsigned BEATS_PER_CMD = CMD_W / BEAT_W;
  localparam int unsigned INDEX_W = 16;
  localparam int unsigned BURST_CMDS = 8;
  localparam int unsigned BURST_W = $clog2(BURST_CMDS + 1);
  localparam int unsigned GROUP_W = $clog2(BURST_CMDS);
  localparam int unsigned BUF_DEPTH = CFG.cmd_buf_entries;
  localparam int unsigned BUF_ADDR_W = $clog2(BUF_DEPTH);
  localparam int unsigned BUF_COUNT_W = $clog2(BUF_DEPTH + 1);
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned CMD_SHIFT = $clog2(ery_pkg::CMD_BYTES);
  localparam int unsigned PAGE_SHIFT = 12;
  localparam int unsigned PAGE_CMDS_W = PAGE_SHIFT - CMD_SHIFT;
  localparam int unsigned PAGE_W = INDEX_W - PAGE_CMDS_W;
  localparam int unsigned HIGH_LSB = PAGE_SHIFT + PAGE_W;

  localparam logic [BURST_W-1:0] BURST_MAX = BURST_W'(BURST_CMDS);
  localparam logic [BUF_COUNT_W-1:0] BUF_ALL = BUF_COUNT_W'(BUF_DEPTH);

  if (BEATS_PER_CMD != 2) begin : g_beats_check
    $error("ery_cmd_fetch: a command must take two data beats");
  end

  if (BUF_DEPTH < BURST_CMDS || (BUF_DEPTH & (BUF_DEPTH - 1)) != 0) begin : g_buf_check
    $error("ery_cmd_fetch: cmd_buf_entries must be a power of two of at least %0d", BURST_CMDS);
  end

  typedef struct packed {
    logic             bus_error;
    logic [CMD_W-1:0] data;
  } fetched_t;

  logic active_q;
  logic run_q;
  logic [INDEX_W-1:0] ring_mask_q;

  logic [INDEX_W-1:0] fetch_ptr_q;
  logic [BUF_COUNT_W-1:0] reserved_q;
  logic [INDEX_W-1:0] pending_q;
  logic [BURST_W-1:0] burst_q;
  logic [BURST_W-1:0] buf_room_q;
  logic [BURST_W-1:0] credit_room_q;
  logic [BURST_W-1:0] room;
  logic [BURST_W-1:0] burst;

  logic [INDEX_W-1:0] tail_distance;
  logic [BURST_W-1:0] group_left;
  logic [BUF_COUNT_W-1:0] buf_free;
  logic signed [INDEX_W:0] credit_free;
  logic issue;

  logic req_valid_q;
  logic [INDEX_W-1:0] req_ptr_q;
  logic [BURST_W-1:0] req_cmds_q;
  logic ar_load;
  logic [PAGE_W:0] page_sum;
  logic [ADDR_W-HIGH_LSB-1:0] base_high_next_q;

  logic r_take;
  logic beat_q;
  logic [BEAT_W-1:0] low_beat_q;
  logic low_error_q;
  logic beat_error;
  logic [BUF_ADDR_W:0] wr_ptr_q;
  logic buf_wr_en;
  logic [BUF_DEPTH-1:0] bus_error_q;

  logic [BUF_ADDR_W:0] rd_ptr_q;
  logic buf_rd_en;
  logic rd_pending_q;
  logic rd_pending_error_q;
  logic [CMD_W-1:0] buf_rd_data;
  logic [OUT_COUNT_W-1:0] out_count;
  logic [OUT_COUNT_W:0] out_used;
  logic out_full;
  logic out_empty;
  logic out_pop;
  fetched_t out_push_data;
  fetched_t out_head;

  logic [INDEX_W-1:0] head_q;

  // ring geometry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q    <= 1'b0;
      run_q       <= 1'b0;
      ring_mask_q <= '0;
    end else begin
      active_q    <= 1'b1;
      run_q       <= reg_cfg.enable && init_done;
      ring_mask_q <= ~({INDEX_W{1'b1}} << reg_cfg.cmd_size_log2);
    end
  end

  // burst sizing
  // the burst size and the room figures are registered, so they lag one cycle behind the
  // counters. A burst is issued only while no request is held, which leaves a cycle after every
  // issue for them to settle. Every other change to them is an increase and is safe to see late.
  assign tail_distance = (reg_cfg.cmd_tail - fetch_ptr_q) & ring_mask_q;
  assign buf_free = BUF_ALL - reserved_q;
  assign credit_free = $signed({1'b0, cpl_credit}) - $signed({1'b0, pending_q});

  // a burst stays inside an aligned group of eight commands (512 bytes)
  assign group_left = BURST_MAX - BURST_W'(fetch_ptr_q[GROUP_W-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_q       <= '0;
      buf_room_q    <= '0;
      credit_room_q <= '0;
    end else begin
      burst_q <= (tail_distance >= INDEX_W'(group_left)) ? group_left : BURST_W'(tail_distance);
      buf_room_q <= (buf_free > BUF_COUNT_W'(BURST_CMDS)) ? BURST_MAX : BURST_W'(buf_free);
      credit_room_q <= (credit_free < 0) ? '0
          : (credit_free > (INDEX_W + 1)'(BURST_CMDS)) ? BURST_MAX : BURST_W'(credit_free);
    end
  end

  // a burst is cut to the room left, so the last promised entries are fetched too
  assign room  = (buf_room_q < credit_room_q) ? buf_room_q : credit_room_q;
  assign burst = (burst_q < room) ? burst_q : room;
  assign issue = run_q && !req_valid_q && (burst != '0);

  // reservation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_ptr_q <= '0;
      reserved_q  <= '0;
      pending_q   <= '0;
    end else begin
      if (issue) begin
        fetch_ptr_q <= (fetch_ptr_q + INDEX_W'(burst)) & ring_mask_q;
      end
      reserved_q <= reserved_q + (issue ? BUF_COUNT_W'(burst) : '0) - BUF_COUNT_W'(out_pop);
      pending_q  <= pending_q + (issue ? INDEX_W'(burst) : '0) - INDEX_W'(cpl_accepted);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else begin
      if (issue) begin
        req_valid_q <= 1'b1;
      end else if (ar_load) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      req_ptr_q  <= fetch_ptr_q;
      req_cmds_q <= burst;
    end
  end

  // read address
  // the ring base is 4 KB aligned and a ring holds at most 4 MB, so the command offset is added
  // to ten page bits and the carry selects a registered increment of the bits above. The
  // increment lags the base by a cycle, which is safe because the base only changes while
  // fetching is disabled.
  assign ar_load = req_valid_q && (!m_axi_arvalid || m_axi_arready);
  assign page_sum = {1'b0, reg_cfg.cmd_base[HIGH_LSB-1:PAGE_SHIFT]}
      + {1'b0, req_ptr_q[INDEX_W-1:PAGE_CMDS_W]};

  always_ff @(posedge clk) begin
    base_high_next_q <= reg_cfg.cmd_base[ADDR_W-1:HIGH_LSB] + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
    end else begin
      if (ar_load) begin
        m_axi_arvalid <= 1'b1;
      end else if (m_axi_arready) begin
        m_axi_arvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      m_axi_araddr <= {
        page_sum[PAGE_W] ? base_high_next_q : reg_cfg.cmd_base[ADDR_W-1:HIGH_LSB],
        page_sum[PAGE_W-1:0],
        req_ptr_q[PAGE_CMDS_W-1:0],
        CMD_SHIFT'(0)
      };
      m_axi_arlen <= {3'd0, req_cmds_q, 1'b0} - 8'd1;
    end
  end

  assign m_axi_arid    = ery_pkg::AXI_ID_FETCH;
  assign m_axi_arsize  = 3'($clog2(BEAT_W / 8));
  assign m_axi_arburst = 2'b01;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;

  // read data
  // space for every beat was reserved at issue, so the read data channel is never stalled
  assign m_axi_rready = active_q;
  assign r_take = m_axi_rvalid && m_axi_rready;
  assign beat_error = m_axi_rresp[1];
  assign buf_wr_en = r_take && beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q   <= 1'b0;
      wr_ptr_q <= '0;
    end else begin
      if (r_take) begin
        beat_q <= !beat_q;
      end
      if (buf_wr_en) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_take && !beat_q) begin
      low_beat_q  <= m_axi_rdata;
      low_error_q <= beat_error;
    end
    if (buf_wr_en) begin
      bus_error_q[wr_ptr_q[BUF_ADDR_W-1:0]] <= low_error_q || beat_error;
    end
  end

  // command buffer
  ery_ram_2p #(
      .WIDTH(CMD_W),
      .DEPTH(BUF_DEPTH),
      .FLOP_MAX_BITS(CFG.flop_ram_max_bits)
  ) u_buffer (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (buf_wr_en),
      .wr_addr(wr_ptr_q[BUF_ADDR_W-1:0]),
      .wr_data({m_axi_rdata, low_beat_q}),
      .rd_en  (buf_rd_en),
      .rd_addr(rd_ptr_q[BUF_ADDR_W-1:0]),
      .rd_data(buf_rd_data)
  );

  // buffer read
  assign out_used = (OUT_COUNT_W + 1)'(out_count) + (OUT_COUNT_W + 1)'(rd_pending_q);
  assign buf_rd_en = (rd_ptr_q != wr_ptr_q)
      && ((out_used < (OUT_COUNT_W + 1)'(OUT_DEPTH))
          || (out_used == (OUT_COUNT_W + 1)'(OUT_DEPTH) && out_pop));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q     <= '0;
      rd_pending_q <= 1'b0;
    end else begin
      rd_pending_q <= buf_rd_en;
      if (buf_rd_en) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (buf_rd_en) begin
      rd_pending_error_q <= bus_error_q[rd_ptr_q[BUF_ADDR_W-1:0]];
    end
  end

  // output queue
  assign out_push_data = '{bus_error: rd_pending_error_q, data: buf_rd_data};

  ery_fifo #(
      .T(fetched_t),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rd_pending_q),
      .push_data(out_push_data),
      .full     (out_full),
      .pop      (out_pop),
      .pop_data (out_head),
      .empty    (out_empty),
      .count    (out_count)
  );

  assign cmd_valid = !out_empty;
  assign cmd_data = out_head.data;
  assign cmd_bus_error = out_head.bus_error;
  assign out_pop = cmd_valid && cmd_ready;

  // consumer index
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
    end else if (out_pop) begin
      head_q <= (head_q + 1'b1) & ring_mask_q;
    end
  end

  assign cmd_index = head_q;
  assign cmd_head = head_q;
  assign idle = !req_valid_q && !m_axi_arvalid && (reserved_q == '0);

  logic unused_fetch;
  assign unused_fetch = ^{reg_cfg, m_axi_rid, m_axi_rlast, m_axi_rresp[0], out_full};

`ifndef SYNTHESIS
  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_araddr, m_axi_arlen}
  ));

  ar_in_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> {4'd0, m_axi_araddr[8:0]} + {m_axi_arlen + 8'd1, 5'd0} <= 13'd512);

  r_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid |-> m_axi_rid == ery_pkg::AXI_ID_FETCH && (m_axi_rlast -> beat_q));

  buffer_in_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserved_q <= BUF_ALL
      && (BUF_ADDR_W + 1)'(wr_ptr_q - rd_ptr_q) + (BUF_ADDR_W + 1)'(out_count)
          + (BUF_ADDR_W + 1)'(rd_pending_q) <= (BUF_ADDR_W + 1)'(reserved_q));

  credit_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> (INDEX_W + 1)'(burst) + (INDEX_W + 1)'(pending_q)
          <= (INDEX_W + 1)'(cpl_credit) + (INDEX_W + 1)'(cpl_accepted));

  out_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) rd_pending_q |-> !out_full || out_pop);

  cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      {cmd_data, cmd_index, cmd_bus_error}
  ));

  no_fetch_when_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> $past(
      reg_cfg.enable && init_done
  ));
`endif

endmodule
