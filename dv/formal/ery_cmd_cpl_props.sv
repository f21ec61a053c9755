module ery_cmd_cpl_props #(
    parameter int unsigned SIZE = ery_pkg::SIZE_FORMAL
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input ery_pkg::reg_cfg_t                              reg_cfg,
    input logic                                           cpl_valid,
    input ery_pkg::cpl_t                                  cpl_data,
    input logic                   [                  1:0] release_valid,
    input ery_pkg::token_exit_t   [                  1:0] release_i,
    input logic                                           flush_done_valid,
    input ery_pkg::flush_counts_t                         flush_done_counts,
    input logic                                           read_done_valid,
    input logic                   [ery_pkg::CPL_TAG_W-1:0] read_done_tag,
    input logic                                           read_done_error,
    input logic                                           m_axi_awready,
    input logic                                           m_axi_wready,
    input logic                   [ ery_pkg::AXI_ID_W-1:0] m_axi_bid,
    input logic                   [                  1:0] m_axi_bresp,
    input logic                                           m_axi_bvalid,
    input logic                                           watch_pick
);

  localparam ery_pkg::ery_cfg_t CFG = ery_pkg::cfg_of(SIZE);
  localparam int unsigned DEPTH = CFG.cpl_entries;
  localparam int unsigned PTR_W = ery_pkg::clog2_min1(DEPTH);
  localparam int unsigned SEQ_W = 17;

  if (DEPTH != (1 << PTR_W)) begin : g_depth_check
    $error("ery_cmd_cpl_props: the pointer invariants need a buffer of a power of two entries");
  end

  logic                                             cpl_ready;
  logic                                             barrier_done;
  logic                   [  ery_pkg::AXI_ID_W-1:0] m_axi_awid;
  logic                   [ery_pkg::AXI_ADDR_W-1:0] m_axi_awaddr;
  logic                   [                    7:0] m_axi_awlen;
  logic                   [                    2:0] m_axi_awsize;
  logic                   [                    1:0] m_axi_awburst;
  logic                                             m_axi_awlock;
  logic                   [                    3:0] m_axi_awcache;
  logic                   [                    2:0] m_axi_awprot;
  logic                                             m_axi_awvalid;
  logic                   [ery_pkg::AXI_DATA_W-1:0] m_axi_wdata;
  logic                   [ery_pkg::AXI_STRB_W-1:0] m_axi_wstrb;
  logic                                             m_axi_wlast;
  logic                                             m_axi_wvalid;
  logic                                             m_axi_bready;
  logic                   [                   15:0] cpl_credit;
  logic                                             cpl_accepted;
  logic                   [                   15:0] cpl_tail;
  logic                                             cpl_written;
  logic                                             cmd_rejected;
  logic                                             cpl_write_error;
  logic                   [                   15:0] cpl_write_error_index;
  logic                                             idle;

  ery_cmd_cpl #(
      .CFG(CFG)
  ) u_cpl (
      .clk                  (clk),
      .rst_n                (rst_n),
      .reg_cfg              (reg_cfg),
      .cpl_valid            (cpl_valid),
      .cpl_ready            (cpl_ready),
      .cpl_data             (cpl_data),
      .release_valid        (release_valid),
      .release_i            (release_i),
      .flush_done_valid     (flush_done_valid),
      .flush_done_counts    (flush_done_counts),
      .read_done_valid      (read_done_valid),
      .read_done_tag        (read_done_tag),
      .read_done_error      (read_done_error),
      .barrier_done         (barrier_done),
      .m_axi_awid           (m_axi_awid),
      .m_axi_awaddr         (m_axi_awaddr),
      .m_axi_awlen          (m_axi_awlen),
      .m_axi_awsize         (m_axi_awsize),
      .m_axi_awburst        (m_axi_awburst),
      .m_axi_awlock         (m_axi_awlock),
      .m_axi_awcache        (m_axi_awcache),
      .m_axi_awprot         (m_axi_awprot),
      .m_axi_awvalid        (m_axi_awvalid),
      .m_axi_awready        (m_axi_awready),
      .m_axi_wdata          (m_axi_wdata),
      .m_axi_wstrb          (m_axi_wstrb),
      .m_axi_wlast          (m_axi_wlast),
      .m_axi_wvalid         (m_axi_wvalid),
      .m_axi_wready         (m_axi_wready),
      .m_axi_bid            (m_axi_bid),
      .m_axi_bresp          (m_axi_bresp),
      .m_axi_bvalid         (m_axi_bvalid),
      .m_axi_bready         (m_axi_bready),
      .cpl_credit           (cpl_credit),
      .cpl_accepted         (cpl_accepted),
      .cpl_tail             (cpl_tail),
      .cpl_written          (cpl_written),
      .cmd_rejected         (cmd_rejected),
      .cpl_write_error      (cpl_write_error),
      .cpl_write_error_index(cpl_write_error_index),
      .idle                 (idle)
  );

  // reset in the first cycle only, and the ring mask is loaded one cycle later
  logic started_q = 1'b0;
  logic settled_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    settled_q <= started_q;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // environment: the ring is set up while fetching is off, so every field but the host's head
  // index holds still. The register block keeps the ring between 256 and 65,536 entries, its base
  // 4 KB aligned and the head inside the ring
  ery_pkg::reg_cfg_t fixed;
  ery_pkg::reg_cfg_t fixed_q;
  logic [15:0] ring_mask;

  always_comb begin
    fixed = reg_cfg;
    fixed.cpl_head = '0;
  end

  always_ff @(posedge clk) begin
    fixed_q <= fixed;
  end

  assign ring_mask = ~(16'hffff << reg_cfg.cpl_size_log2);

  always_comb begin
    assume (reg_cfg.cpl_size_log2 >= 5'd8 && reg_cfg.cpl_size_log2 <= 5'd16);
    assume (reg_cfg.cpl_base[11:0] == '0);
    assume ((reg_cfg.cpl_head & ~ring_mask) == '0);
    if (started_q) begin
      assume (fixed == fixed_q);
    end
    assume (!cpl_valid || rst_n);
  end

  // the harness's own count of records taken and completions issued
  logic issue;
  logic push;
  logic [SEQ_W-1:0] pushed_q;
  logic [SEQ_W-1:0] issued_q;

  assign push  = cpl_valid && cpl_ready;
  assign issue = u_cpl.issue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed_q <= '0;
      issued_q <= '0;
    end else begin
      pushed_q <= pushed_q + SEQ_W'(push);
      issued_q <= issued_q + SEQ_W'(issue);
    end
  end

  // one watched record, picked freely among those taken
  typedef enum logic [1:0] {
    WATCH_NONE,
    WATCH_BUFFERED,
    WATCH_ON_BUS,
    WATCH_DONE
  } watch_e;

  watch_e           watch_q;
  logic [SEQ_W-1:0] watch_seq_q;
  logic [     15:0] watch_id_q;
  logic [      6:0] watch_opcode_q;
  logic             aw_done_q;
  logic             w_done_q;
  logic             watch_turn;
  logic [     15:0] watch_index;
  logic             watch_phase;
  logic [     63:0] watch_addr;
  logic [     31:0] watch_dw0;

  assign watch_turn = (watch_q == WATCH_BUFFERED) && (issued_q == watch_seq_q);
  assign watch_index = watch_seq_q[15:0] & ring_mask;
  assign watch_phase = !watch_seq_q[reg_cfg.cpl_size_log2];
  assign watch_addr = reg_cfg.cpl_base + {44'd0, watch_index, 4'd0};
  assign watch_dw0 = watch_index[0] ? m_axi_wdata[159:128] : m_axi_wdata[31:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_q   <= WATCH_NONE;
      aw_done_q <= 1'b0;
      w_done_q  <= 1'b0;
    end else begin
      case (watch_q)
        WATCH_NONE: begin
          if (push && watch_pick) begin
            watch_q        <= WATCH_BUFFERED;
            watch_seq_q    <= pushed_q;
            watch_id_q     <= cpl_data.cmd_id;
            watch_opcode_q <= cpl_data.opcode;
          end
        end
        WATCH_BUFFERED: begin
          if (issue && watch_turn) begin
            watch_q <= WATCH_ON_BUS;
          end
        end
        WATCH_ON_BUS: begin
          if (m_axi_awvalid && m_axi_awready) begin
            aw_done_q <= 1'b1;
          end
          if (m_axi_wvalid && m_axi_wready) begin
            w_done_q <= 1'b1;
          end
          if ((aw_done_q || m_axi_awready) && (w_done_q || m_axi_wready)) begin
            watch_q <= WATCH_DONE;
          end
        end
        default: ;
      endcase
    end
  end

  // reachability, for the cover run: the fourth record written after a released fence
  always_comb begin
    if (rst_n) begin
      fourth_written : cover (watch_q == WATCH_DONE && watch_seq_q == SEQ_W'(3)
          && u_cpl.wr_ptr_q == 16'd4);
      fence_written : cover (watch_q == WATCH_DONE && watch_opcode_q == 7'(ery_pkg::OP_FENCE)
          && watch_seq_q == SEQ_W'(1));
    end
  end

  always_comb begin
    if (settled_q) begin
      // the record whose turn it is leaves the buffer head into the ring entry of its turn, with
      // the phase of its pass around the ring
      written_in_turn :
      assert (!(issue && watch_turn) || (u_cpl.buf_head.cmd_id == watch_id_q
          && u_cpl.buf_head.opcode == watch_opcode_q && u_cpl.wr_ptr_q == watch_index
          && u_cpl.phase_q == watch_phase));

      // a buffered record is behind every issue until its turn, so it is never passed over
      waits_its_turn :
      assert (watch_q != WATCH_BUFFERED
          || (watch_seq_q - issued_q) < SEQ_W'(u_cpl.buf_count_q));

      // the write stays on the bus with its address and entry until both channels take it
      address_on_bus :
      assert (!(watch_q == WATCH_ON_BUS && !aw_done_q)
          || (m_axi_awvalid && m_axi_awaddr == watch_addr && m_axi_awlen == 8'd0));

      entry_on_bus :
      assert (!(watch_q == WATCH_ON_BUS && !w_done_q)
          || (m_axi_wvalid && m_axi_wlast && watch_dw0 == {watch_phase, watch_opcode_q,
          watch_dw0[23:16], watch_id_q} && m_axi_wstrb[16] == watch_index[0]
          && m_axi_wstrb[0] == !watch_index[0]));

      // nothing else is issued until both channels take the write
      alone_on_bus :
      assert (!(watch_q == WATCH_ON_BUS && issue)
          || ((aw_done_q || m_axi_awready) && (w_done_q || m_axi_wready)));

      // invariants for the induction
      buffer_count :
      assert (SEQ_W'(u_cpl.buf_count_q) == pushed_q - issued_q && u_cpl.buf_count_q <= DEPTH
          && u_cpl.buf_rd_ptr_q == issued_q[PTR_W-1:0]
          && u_cpl.buf_wr_ptr_q == pushed_q[PTR_W-1:0]);

      ring_pointers :
      assert (u_cpl.ring_mask_q == ring_mask && u_cpl.active_q
          && u_cpl.wr_ptr_q == (issued_q[15:0] & ring_mask)
          && u_cpl.wr_next_q == ((u_cpl.wr_ptr_q + 1'b1) & ring_mask)
          && u_cpl.phase_q == !issued_q[reg_cfg.cpl_size_log2]
          && u_cpl.base_high_next_q == reg_cfg.cpl_base[63:20] + 1'b1);

      watched_entry :
      assert (watch_q != WATCH_BUFFERED
          || (u_cpl.entries_q[watch_seq_q[PTR_W-1:0]].cmd_id == watch_id_q
          && u_cpl.entries_q[watch_seq_q[PTR_W-1:0]].opcode == watch_opcode_q));

      watched_issued :
      assert (watch_q != WATCH_ON_BUS || issued_q == watch_seq_q + 1'b1);
    end
  end

endmodule
