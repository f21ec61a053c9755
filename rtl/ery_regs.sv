module ery_regs #(
    parameter ery_pkg::ery_cfg_t CFG = ery_pkg::CFG_FULL,
    localparam int unsigned ADDR_W = ery_pkg::AXIL_ADDR_W,
    localparam int unsigned DATA_W = ery_pkg::AXIL_DATA_W,
    localparam int unsigned LANES = 2
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                  [    ADDR_W-1:0] s_axil_awaddr,
    input  logic                  [           2:0] s_axil_awprot,
    input  logic                                   s_axil_awvalid,
    output logic                                   s_axil_awready,
    input  logic                  [    DATA_W-1:0] s_axil_wdata,
    input  logic                  [(DATA_W/8)-1:0] s_axil_wstrb,
    input  logic                                   s_axil_wvalid,
    output logic                                   s_axil_wready,
    output logic                  [           1:0] s_axil_bresp,
    output logic                                   s_axil_bvalid,
    input  logic                                   s_axil_bready,
    input  logic                  [    ADDR_W-1:0] s_axil_araddr,
    input  logic                  [           2:0] s_axil_arprot,
    input  logic                                   s_axil_arvalid,
    output logic                                   s_axil_arready,
    output logic                  [    DATA_W-1:0] s_axil_rdata,
    output logic                  [           1:0] s_axil_rresp,
    output logic                                   s_axil_rvalid,
    input  logic                                   s_axil_rready,
    output ery_pkg::reg_cfg_t                      cfg_o,
    output logic                                   cmd_doorbell,
    output logic                                   cpl_doorbell,
    output logic                                   elog_pop,
    input  ery_pkg::reg_status_t                   status_i,
    input  ery_pkg::lane_events_t [     LANES-1:0] lane_events_i,
    output logic                                   irq
);

  import ery_pkg::*;

  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned IRQ_W = 7;
  localparam int unsigned IRQ_SOURCES = 7;
  localparam int unsigned IRQ_CPL_WRITE_ERROR = 4;
  localparam int unsigned IRQ_EXP_WRITE_ERROR = 5;
  localparam int unsigned EVENTS = 5;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef logic [LANES-1:0][EVENTS-1:0][DATA_W-1:0] lane_counts_t;

  // register offsets
  localparam logic [ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [ADDR_W-1:0] REG_CONFIG0 = 12'h008;
  localparam logic [ADDR_W-1:0] REG_CONFIG1 = 12'h00C;
  localparam logic [ADDR_W-1:0] REG_CTRL = 12'h010;
  localparam logic [ADDR_W-1:0] REG_STATUS = 12'h014;
  localparam logic [ADDR_W-1:0] REG_TOKEN_SHARE = 12'h018;
  localparam logic [ADDR_W-1:0] REG_MAINT_SHARE = 12'h01C;
  localparam logic [ADDR_W-1:0] REG_LIVE_MASK0 = 12'h020;
  localparam logic [ADDR_W-1:0] REG_LIVE_MASK1 = 12'h024;
  localparam logic [ADDR_W-1:0] REG_LATENCY = 12'h028;
  localparam logic [ADDR_W-1:0] REG_CMD_BASE_LO = 12'h040;
  localparam logic [ADDR_W-1:0] REG_CMD_BASE_HI = 12'h044;
  localparam logic [ADDR_W-1:0] REG_CMD_SIZE = 12'h048;
  localparam logic [ADDR_W-1:0] REG_CMD_TAIL = 12'h04C;
  localparam logic [ADDR_W-1:0] REG_CMD_HEAD = 12'h050;
  localparam logic [ADDR_W-1:0] REG_CPL_BASE_LO = 12'h060;
  localparam logic [ADDR_W-1:0] REG_CPL_BASE_HI = 12'h064;
  localparam logic [ADDR_W-1:0] REG_CPL_SIZE = 12'h068;
  localparam logic [ADDR_W-1:0] REG_CPL_HEAD = 12'h06C;
  localparam logic [ADDR_W-1:0] REG_CPL_TAIL = 12'h070;
  localparam logic [ADDR_W-1:0] REG_EXP_BASE_LO = 12'h080;
  localparam logic [ADDR_W-1:0] REG_EXP_BASE_HI = 12'h084;
  localparam logic [ADDR_W-1:0] REG_EXP_SIZE = 12'h088;
  localparam logic [ADDR_W-1:0] REG_EXP_HEAD = 12'h08C;
  localparam logic [ADDR_W-1:0] REG_EXP_TAIL = 12'h090;
  localparam logic [ADDR_W-1:0] REG_IRQ_STATUS = 12'h0A0;
  localparam logic [ADDR_W-1:0] REG_IRQ_ENABLE = 12'h0A4;
  localparam logic [ADDR_W-1:0] REG_SCRUB_PERIOD = 12'h0C0;
  localparam logic [ADDR_W-1:0] REG_SWEEP_PERIOD = 12'h0C4;
  localparam logic [ADDR_W-1:0] REG_TS_PRESCALE = 12'h0C8;
  localparam logic [ADDR_W-1:0] REG_LANE_BASE = 12'h100;
  localparam logic [ADDR_W-1:0] REG_LANE_STRIDE = 12'h020;
  localparam logic [ADDR_W-1:0] REG_CMD_COUNT = 12'h140;
  localparam logic [ADDR_W-1:0] REG_CMD_ERRORS = 12'h144;
  localparam logic [ADDR_W-1:0] REG_ECC_CORRECTED = 12'h148;
  localparam logic [ADDR_W-1:0] REG_ECC_UNCORRECTED = 12'h14C;
  localparam logic [ADDR_W-1:0] REG_CPL_WR_ERRORS = 12'h150;
  localparam logic [ADDR_W-1:0] REG_EXP_WR_ERRORS = 12'h154;
  localparam logic [ADDR_W-1:0] REG_READ_WR_ERRORS = 12'h158;
  localparam logic [ADDR_W-1:0] REG_CPL_WR_ERR_INDEX = 12'h15C;
  localparam logic [ADDR_W-1:0] REG_EXP_WR_ERR_FLOW = 12'h160;
  localparam logic [ADDR_W-1:0] REG_ELOG_STATUS = 12'h200;
  localparam logic [ADDR_W-1:0] REG_ELOG_POP = 12'h204;
  localparam logic [ADDR_W-1:0] REG_ELOG_LOC = 12'h208;
  localparam logic [ADDR_W-1:0] REG_ELOG_COUNT = 12'h20C;
  localparam logic [ADDR_W-1:0] REG_ELOG_TIME = 12'h210;

  // reset values and limits
  localparam logic [DATA_W-1:0] ID_VALUE = 32'h4552_5950;
  localparam logic [DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [7:0] SHARE_RESET = 8'd8;
  localparam logic [7:0] SHARE_MIN = 8'd2;
  localparam logic [7:0] SHARE_MAX = 8'd255;
  localparam logic [4:0] CMD_SIZE_RESET = 5'd6;
  localparam logic [4:0] CMD_SIZE_MIN = 5'd6;
  localparam logic [4:0] CPL_SIZE_RESET = 5'd8;
  localparam logic [4:0] CPL_SIZE_MIN = 5'd8;
  localparam logic [4:0] EXP_SIZE_RESET = 5'd7;
  localparam logic [4:0] EXP_SIZE_MIN = 5'd7;
  localparam logic [4:0] RING_SIZE_MAX = 5'd16;
  localparam logic [DATA_W-1:0] SCRUB_PERIOD_RESET = 32'd1024;
  localparam int unsigned BASE_LO_BITS = 12;

  localparam logic [DATA_W-1:0] CONFIG0_VALUE = {
    16'(CFG.leaf_rows), 8'(CFG.leaf_slots), 4'(CFG.levels), 4'(CFG.trees)
  };
  localparam logic [DATA_W-1:0] CONFIG1_VALUE = {
    16'(CFG.ovf_entries), 8'(CFG.max_batch), 3'd0, 5'($clog2(CFG.flows))
  };
  localparam logic [DATA_W-1:0] LATENCY_VALUE = DATA_W'(lane_latency(CFG));

  function automatic logic [DATA_W-1:0] merge(
      logic [DATA_W-1:0] old_value, logic [DATA_W-1:0] new_value, logic [STRB_W-1:0] strobe);
    logic [DATA_W-1:0] merged;
    for (int unsigned i = 0; i < STRB_W; i++) begin
      merged[8*i+:8] = strobe[i] ? new_value[8*i+:8] : old_value[8*i+:8];
    end
    return merged;
  endfunction

  // handshake state
  logic write_ready_q;
  logic bvalid_q;
  logic read_ready_q;
  logic rvalid_q;
  logic [DATA_W-1:0] rdata_q;
  logic write_fire;
  logic read_fire;
  logic [ADDR_W-1:0] write_addr;
  logic [ADDR_W-1:0] read_addr;

  // register storage
  logic enable_q;
  logic inject_en_q;
  logic [7:0] token_share_q;
  logic [7:0] maint_share_q;
  logic [DATA_W-1:BASE_LO_BITS] cmd_base_lo_q;
  logic [DATA_W-1:0] cmd_base_hi_q;
  logic [4:0] cmd_size_q;
  logic [15:0] cmd_tail_q;
  logic [DATA_W-1:BASE_LO_BITS] cpl_base_lo_q;
  logic [DATA_W-1:0] cpl_base_hi_q;
  logic [4:0] cpl_size_q;
  logic [15:0] cpl_head_q;
  logic [DATA_W-1:BASE_LO_BITS] exp_base_lo_q;
  logic [DATA_W-1:0] exp_base_hi_q;
  logic [4:0] exp_size_q;
  logic [15:0] exp_head_q;
  logic elog_pop_q;
  logic [IRQ_SOURCES-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_q;
  logic [DATA_W-1:0] scrub_period_q;
  logic scrub_walk_q;
  logic [DATA_W-1:0] sweep_period_q;
  logic [DATA_W-1:0] ts_prescale_q;
  lane_counts_t lane_count_q;
  logic [DATA_W-1:0] cmd_count_q;
  logic [DATA_W-1:0] cmd_errors_q;
  logic [DATA_W-1:0] cpl_write_errors_q;
  logic [DATA_W-1:0] exp_write_errors_q;
  logic [DATA_W-1:0] read_write_errors_q;
  logic [15:0] cpl_write_error_index_q;
  logic [15:0] exp_write_error_flow_q;
  logic cmd_doorbell_q;
  logic cpl_doorbell_q;

  logic [DATA_W-1:0] write_value;
  logic [DATA_W-1:0] write_old;
  logic [DATA_W-1:0] read_value;
  logic ring_locked;
  logic cmd_indices_fit;
  logic cpl_indices_fit;
  logic exp_locked;
  logic exp_indices_fit;
  logic [IRQ_SOURCES-1:0] irq_set;
  logic [IRQ_SOURCES-1:0] irq_clear;

  // unused bus fields
  logic unused_bus;
  assign unused_bus = ^{s_axil_awprot, s_axil_arprot, s_axil_awaddr[1:0], s_axil_araddr[1:0]};

  assign write_fire = s_axil_awvalid && s_axil_wvalid && write_ready_q;
  assign read_fire  = s_axil_arvalid && read_ready_q;
  assign write_addr = {s_axil_awaddr[ADDR_W-1:2], 2'b00};
  assign read_addr  = {s_axil_araddr[ADDR_W-1:2], 2'b00};

  // write handshake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ready_q <= 1'b0;
      bvalid_q <= 1'b0;
    end else begin
      write_ready_q <= s_axil_awvalid && s_axil_wvalid && !write_ready_q && !bvalid_q;
      if (write_fire) begin
        bvalid_q <= 1'b1;
      end else if (s_axil_bready) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  assign s_axil_awready = write_ready_q;
  assign s_axil_wready  = write_ready_q;
  assign s_axil_bvalid  = bvalid_q;
  assign s_axil_bresp   = RESP_OKAY;

  // read handshake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ready_q <= 1'b0;
      rvalid_q <= 1'b0;
    end else begin
      read_ready_q <= s_axil_arvalid && !read_ready_q && !rvalid_q;
      if (read_fire) begin
        rvalid_q <= 1'b1;
      end else if (s_axil_rready) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_fire) begin
      rdata_q <= read_value;
    end
  end

  assign s_axil_arready = read_ready_q;
  assign s_axil_rvalid  = rvalid_q;
  assign s_axil_rdata   = rdata_q;
  assign s_axil_rresp   = RESP_OKAY;

  // current contents of the word being written, for byte strobes
  always_comb begin
    write_old = '0;
    case (write_addr)
      REG_CTRL: write_old = {30'd0, inject_en_q, enable_q};
      REG_TOKEN_SHARE: write_old = {24'd0, token_share_q};
      REG_MAINT_SHARE: write_old = {24'd0, maint_share_q};
      REG_CMD_BASE_LO: write_old = {cmd_base_lo_q, 12'd0};
      REG_CMD_BASE_HI: write_old = cmd_base_hi_q;
      REG_CMD_SIZE: write_old = {27'd0, cmd_size_q};
      REG_CMD_TAIL: write_old = {16'd0, cmd_tail_q};
      REG_CPL_BASE_LO: write_old = {cpl_base_lo_q, 12'd0};
      REG_CPL_BASE_HI: write_old = cpl_base_hi_q;
      REG_CPL_SIZE: write_old = {27'd0, cpl_size_q};
      REG_CPL_HEAD: write_old = {16'd0, cpl_head_q};
      REG_EXP_BASE_LO: write_old = {exp_base_lo_q, 12'd0};
      REG_EXP_BASE_HI: write_old = exp_base_hi_q;
      REG_EXP_SIZE: write_old = {27'd0, exp_size_q};
      REG_EXP_HEAD: write_old = {16'd0, exp_head_q};
      REG_IRQ_ENABLE: write_old = DATA_W'(irq_enable_q);
      REG_SCRUB_PERIOD: write_old = scrub_period_q;
      REG_SWEEP_PERIOD: write_old = sweep_period_q;
      REG_TS_PRESCALE: write_old = ts_prescale_q;
      default: write_old = '0;
    endcase
  end

  assign write_value = merge(write_old, s_axil_wdata, s_axil_wstrb);

  // interrupt status
  assign irq_set = {
    status_i.read_write_error,
    status_i.exp_write_error,
    status_i.cpl_write_error,
    status_i.record_written,
    status_i.elog_event,
    status_i.cmd_rejected,
    status_i.cpl_written
  };
  assign irq_clear = (write_fire && write_addr == REG_IRQ_STATUS)
      ? (s_axil_wdata[IRQ_SOURCES-1:0] & {IRQ_SOURCES{s_axil_wstrb[0]}})
      : '0;

  // ring reprogramming
  // a ring stays fixed while commands or completions may still use it, and a new size must
  // hold both of its indices, so that no access ever lands outside the ring
  assign ring_locked = enable_q || !status_i.cmd_idle;
  assign cmd_indices_fit = ((cmd_tail_q >> write_value[4:0]) == '0)
      && ((status_i.cmd_head >> write_value[4:0]) == '0);
  assign cpl_indices_fit = ((cpl_head_q >> write_value[4:0]) == '0)
      && ((status_i.cpl_tail >> write_value[4:0]) == '0);

  // the export ring also stays fixed while a sweep pass or a record write is under way
  assign exp_locked = ring_locked || !status_i.export_idle;
  assign exp_indices_fit = ((exp_head_q >> write_value[4:0]) == '0)
      && ((status_i.exp_tail >> write_value[4:0]) == '0);

  // configuration registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      inject_en_q <= 1'b0;
      token_share_q <= SHARE_RESET;
      maint_share_q <= SHARE_RESET;
      cmd_base_lo_q <= '0;
      cmd_base_hi_q <= '0;
      cmd_size_q <= CMD_SIZE_RESET;
      cmd_tail_q <= '0;
      cpl_base_lo_q <= '0;
      cpl_base_hi_q <= '0;
      cpl_size_q <= CPL_SIZE_RESET;
      cpl_head_q <= '0;
      exp_base_lo_q <= '0;
      exp_base_hi_q <= '0;
      exp_size_q <= EXP_SIZE_RESET;
      exp_head_q <= '0;
      elog_pop_q <= 1'b0;
      irq_enable_q <= '0;
      scrub_period_q <= SCRUB_PERIOD_RESET;
      scrub_walk_q <= (SCRUB_PERIOD_RESET != '0);
      sweep_period_q <= '0;
      ts_prescale_q <= '0;
      cmd_doorbell_q <= 1'b0;
      cpl_doorbell_q <= 1'b0;
    end else begin
      cmd_doorbell_q <= 1'b0;
      cpl_doorbell_q <= 1'b0;
      elog_pop_q <= 1'b0;
      if (write_fire) begin
        case (write_addr)
          REG_CTRL: begin
            enable_q <= write_value[0];
            inject_en_q <= write_value[1];
          end
          REG_TOKEN_SHARE: begin
            if (write_value >= DATA_W'(SHARE_MIN) && write_value <= DATA_W'(SHARE_MAX)) begin
              token_share_q <= write_value[7:0];
            end
          end
          REG_MAINT_SHARE: begin
            if (write_value >= DATA_W'(SHARE_MIN) && write_value <= DATA_W'(SHARE_MAX)) begin
              maint_share_q <= write_value[7:0];
            end
          end
          REG_CMD_BASE_LO: begin
            if (!ring_locked) cmd_base_lo_q <= write_value[DATA_W-1:BASE_LO_BITS];
          end
          REG_CMD_BASE_HI: begin
            if (!ring_locked) cmd_base_hi_q <= write_value;
          end
          REG_CMD_SIZE: begin
            if (!ring_locked && write_value >= DATA_W'(CMD_SIZE_MIN)
                && write_value <= DATA_W'(RING_SIZE_MAX) && cmd_indices_fit) begin
              cmd_size_q <= write_value[4:0];
            end
          end
          REG_CMD_TAIL: begin
            if ((write_value >> cmd_size_q) == '0) begin
              cmd_tail_q <= write_value[15:0];
              cmd_doorbell_q <= 1'b1;
            end
          end
          REG_CPL_BASE_LO: begin
            if (!ring_locked) cpl_base_lo_q <= write_value[DATA_W-1:BASE_LO_BITS];
          end
          REG_CPL_BASE_HI: begin
            if (!ring_locked) cpl_base_hi_q <= write_value;
          end
          REG_CPL_SIZE: begin
            if (!ring_locked && write_value >= DATA_W'(CPL_SIZE_MIN)
                && write_value <= DATA_W'(RING_SIZE_MAX) && cpl_indices_fit) begin
              cpl_size_q <= write_value[4:0];
            end
          end
          REG_CPL_HEAD: begin
            if ((write_value >> cpl_size_q) == '0) begin
              cpl_head_q <= write_value[15:0];
              cpl_doorbell_q <= 1'b1;
            end
          end
          REG_EXP_BASE_LO: begin
            if (!exp_locked) exp_base_lo_q <= write_value[DATA_W-1:BASE_LO_BITS];
          end
          REG_EXP_BASE_HI: begin
            if (!exp_locked) exp_base_hi_q <= write_value;
          end
          REG_EXP_SIZE: begin
            if (!exp_locked && write_value >= DATA_W'(EXP_SIZE_MIN)
                && write_value <= DATA_W'(RING_SIZE_MAX) && exp_indices_fit) begin
              exp_size_q <= write_value[4:0];
            end
          end
          REG_EXP_HEAD: begin
            if ((write_value >> exp_size_q) == '0) begin
              exp_head_q <= write_value[15:0];
            end
          end
          REG_ELOG_POP: elog_pop_q <= 1'b1;
          REG_IRQ_ENABLE: irq_enable_q <= write_value[IRQ_W-1:0];
          REG_SCRUB_PERIOD: begin
            scrub_period_q <= write_value;
            scrub_walk_q   <= (write_value != '0);
          end
          REG_SWEEP_PERIOD: sweep_period_q <= write_value;
          REG_TS_PRESCALE: ts_prescale_q <= write_value;
          default: ;
        endcase
      end
    end
  end

  // a status pulse in the cycle of its clear wins, so no event is lost
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  assign irq = |(IRQ_W'(irq_status_q) & irq_enable_q);

  // event counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_count_q <= '0;
      cmd_count_q  <= '0;
      cmd_errors_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        for (int unsigned event_index = 0; event_index < EVENTS; event_index++) begin
          if (lane_event(lane_events_i[lane], event_index)) begin
            lane_count_q[lane][event_index] <= lane_count_q[lane][event_index] + 1'b1;
          end
        end
      end
      if (status_i.cmd_completed) cmd_count_q <= cmd_count_q + 1'b1;
      if (status_i.cmd_rejected) cmd_errors_q <= cmd_errors_q + 1'b1;
    end
  end

  // write-response errors
  // a capture register takes the first error after its status bit was cleared, and an error in
  // the cycle of the clear counts as the first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_write_errors_q      <= '0;
      exp_write_errors_q      <= '0;
      read_write_errors_q     <= '0;
      cpl_write_error_index_q <= '0;
      exp_write_error_flow_q  <= '0;
    end else begin
      if (status_i.cpl_write_error) cpl_write_errors_q <= cpl_write_errors_q + 1'b1;
      if (status_i.exp_write_error) exp_write_errors_q <= exp_write_errors_q + 1'b1;
      if (status_i.read_write_error) read_write_errors_q <= read_write_errors_q + 1'b1;
      if (status_i.cpl_write_error && (!irq_status_q[IRQ_CPL_WRITE_ERROR]
          || irq_clear[IRQ_CPL_WRITE_ERROR])) begin
        cpl_write_error_index_q <= status_i.cpl_write_error_index;
      end
      if (status_i.exp_write_error && (!irq_status_q[IRQ_EXP_WRITE_ERROR]
          || irq_clear[IRQ_EXP_WRITE_ERROR])) begin
        exp_write_error_flow_q <= status_i.exp_write_error_flow;
      end
    end
  end

  // counter order within a lane block: keys, hits, misses, errors, tokens
  function automatic logic lane_event(lane_events_t events, int unsigned event_index);
    unique case (event_index)
      0: return events.key;
      1: return events.hit;
      2: return events.miss;
      3: return events.error;
      4: return events.token;
      default: return 1'b0;
    endcase
  endfunction

  // read mux
  always_comb begin
    read_value = '0;
    case (read_addr)
      REG_ID: read_value = ID_VALUE;
      REG_VERSION: read_value = VERSION_VALUE;
      REG_CONFIG0: read_value = CONFIG0_VALUE;
      REG_CONFIG1: read_value = CONFIG1_VALUE;
      REG_CTRL: read_value = {30'd0, inject_en_q, enable_q};
      REG_STATUS: read_value = {30'd0, status_i.cmd_idle, status_i.init_done};
      REG_TOKEN_SHARE: read_value = {24'd0, token_share_q};
      REG_MAINT_SHARE: read_value = {24'd0, maint_share_q};
      REG_LIVE_MASK0: read_value = DATA_W'(status_i.live_mask0);
      REG_LIVE_MASK1: read_value = DATA_W'(status_i.live_mask1);
      REG_LATENCY: read_value = LATENCY_VALUE;
      REG_CMD_BASE_LO: read_value = {cmd_base_lo_q, 12'd0};
      REG_CMD_BASE_HI: read_value = cmd_base_hi_q;
      REG_CMD_SIZE: read_value = {27'd0, cmd_size_q};
      REG_CMD_TAIL: read_value = {16'd0, cmd_tail_q};
      REG_CMD_HEAD: read_value = {16'd0, status_i.cmd_head};
      REG_CPL_BASE_LO: read_value = {cpl_base_lo_q, 12'd0};
      REG_CPL_BASE_HI: read_value = cpl_base_hi_q;
      REG_CPL_SIZE: read_value = {27'd0, cpl_size_q};
      REG_CPL_HEAD: read_value = {16'd0, cpl_head_q};
      REG_CPL_TAIL: read_value = {16'd0, status_i.cpl_tail};
      REG_EXP_BASE_LO: read_value = {exp_base_lo_q, 12'd0};
      REG_EXP_BASE_HI: read_value = exp_base_hi_q;
      REG_EXP_SIZE: read_value = {27'd0, exp_size_q};
      REG_EXP_HEAD: read_value = {16'd0, exp_head_q};
      REG_EXP_TAIL: read_value = {16'd0, status_i.exp_tail};
      REG_IRQ_STATUS: read_value = DATA_W'(irq_status_q);
      REG_IRQ_ENABLE: read_value = DATA_W'(irq_enable_q);
      REG_SCRUB_PERIOD: read_value = scrub_period_q;
      REG_SWEEP_PERIOD: read_value = sweep_period_q;
      REG_TS_PRESCALE: read_value = ts_prescale_q;
      REG_CMD_COUNT: read_value = cmd_count_q;
      REG_CMD_ERRORS: read_value = cmd_errors_q;
      REG_ECC_CORRECTED: read_value = status_i.ecc_corrected;
      REG_ECC_UNCORRECTED: read_value = status_i.ecc_uncorrected;
      REG_CPL_WR_ERRORS: read_value = cpl_write_errors_q;
      REG_EXP_WR_ERRORS: read_value = exp_write_errors_q;
      REG_READ_WR_ERRORS: read_value = read_write_errors_q;
      REG_CPL_WR_ERR_INDEX: read_value = {16'd0, cpl_write_error_index_q};
      REG_EXP_WR_ERR_FLOW: read_value = {16'd0, exp_write_error_flow_q};
      REG_ELOG_STATUS: read_value = {status_i.elog_dropped, 11'd0, status_i.elog_entries};
      REG_ELOG_LOC: read_value = status_i.elog_loc;
      REG_ELOG_COUNT: read_value = {16'd0, status_i.elog_count};
      REG_ELOG_TIME: read_value = status_i.elog_time;
      default: begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          for (int unsigned event_index = 0; event_index < EVENTS; event_index++) begin
            if (read_addr == REG_LANE_BASE + ADDR_W'(lane) * REG_LANE_STRIDE
                + ADDR_W'(4 * event_index)) begin
              read_value = lane_count_q[lane][event_index];
            end
          end
        end
      end
    endcase
  end

  // configuration out
  assign cfg_o.enable = enable_q;
  assign cfg_o.inject_en = inject_en_q;
  assign cfg_o.token_share = token_share_q;
  assign cfg_o.maint_share = maint_share_q;
  assign cfg_o.scrub_period = scrub_period_q;
  // whether SCRUB_PERIOD is non-zero, as a register of its own so that the scrubbers' requests into
  // admission do not wait for a 32-bit compare
  assign cfg_o.scrub_walk = scrub_walk_q;
  assign cfg_o.cmd_base = {cmd_base_hi_q, cmd_base_lo_q, 12'd0};
  assign cfg_o.cmd_size_log2 = cmd_size_q;
  assign cfg_o.cmd_tail = cmd_tail_q;
  assign cfg_o.cpl_base = {cpl_base_hi_q, cpl_base_lo_q, 12'd0};
  assign cfg_o.cpl_size_log2 = cpl_size_q;
  assign cfg_o.cpl_head = cpl_head_q;
  assign cfg_o.sweep_period = sweep_period_q;
  assign cfg_o.ts_prescale = ts_prescale_q;
  assign cfg_o.exp_base = {exp_base_hi_q, exp_base_lo_q, 12'd0};
  assign cfg_o.exp_size_log2 = exp_size_q;
  assign cfg_o.exp_head = exp_head_q;
  assign elog_pop = elog_pop_q;
  assign cmd_doorbell = cmd_doorbell_q;
  assign cpl_doorbell = cpl_doorbell_q;

  // assertions
`ifndef SYNTHESIS
  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else $error("ery_regs: awvalid dropped or awaddr changed before awready");

  w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ))
  else $error("ery_regs: wvalid dropped or wdata changed before wready");

  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else $error("ery_regs: arvalid dropped or araddr changed before arready");

  b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("ery_regs: bvalid dropped before bready");

  r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("ery_regs: rvalid dropped or rdata changed before rready");

  // one implication per property, because Verilator drops disable iff on an and of two
  write_ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awready |-> s_axil_awvalid && s_axil_wvalid)
  else $error("ery_regs: write ready raised without a pending request");

  read_ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_arready |-> s_axil_arvalid)
  else $error("ery_regs: read ready raised without a pending request");

  one_write_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) write_fire |-> !bvalid_q)
  else $error("ery_regs: write accepted while a response is pending");

  one_read_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) read_fire |-> !rvalid_q)
  else $error("ery_regs: read accepted while a response is pending");

  for (genvar source = 0; source < IRQ_SOURCES; source++) begin : g_irq_checks
    irq_event_kept :
    assert property (@(posedge clk) disable iff (!rst_n) irq_set[source] |=> irq_status_q[source])
    else $error("ery_regs: interrupt event %0d lost", source);

    irq_cleared_only_by_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        irq_status_q[source] && !irq_clear[source] |=> irq_status_q[source])
    else $error("ery_regs: interrupt status %0d dropped without a clear", source);
  end

  cpl_error_index_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq_status_q[IRQ_CPL_WRITE_ERROR] && !irq_clear[IRQ_CPL_WRITE_ERROR] |=> $stable(
      cpl_write_error_index_q
  ))
  else $error("ery_regs: completion error index changed while its status bit was set");

  exp_error_flow_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq_status_q[IRQ_EXP_WRITE_ERROR] && !irq_clear[IRQ_EXP_WRITE_ERROR] |=> $stable(
      exp_write_error_flow_q
  ))
  else $error("ery_regs: export error flow changed while its status bit was set");
`endif

endmodule
