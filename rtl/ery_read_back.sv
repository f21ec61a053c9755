module ery_read_back #(
    parameter ery_pkg::ery_cfg_t CFG = ery_pkg::CFG_FULL,
    parameter type read_req_t = ery_pkg::read_req_t,
    parameter type token_exit_t = ery_pkg::token_exit_t,
    parameter type ovf_read_t = ery_pkg::ovf_read_t,
    parameter type counter_read_t = ery_pkg::counter_read_t,
    parameter type aw_t = ery_pkg::axi_aw_t,
    parameter type w_t = ery_pkg::axi_w_t,
    parameter type b_t = ery_pkg::axi_b_t,
    parameter type elog_loc_t = ery_pkg::elog_loc_t,
    localparam int unsigned LANES = CFG.lanes
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   read_req_valid,
    output logic                                   read_req_ready,
    input  read_req_t                              read_req,
    input  logic          [             LANES-1:0] read_exit_valid,
    input  token_exit_t   [             LANES-1:0] read_exit,
    input  logic          [             LANES-1:0] ovf_read_valid,
    input  ovf_read_t     [             LANES-1:0] ovf_read,
    input  logic          [             LANES-1:0] counter_read_valid,
    input  counter_read_t [             LANES-1:0] counter_read,
    output aw_t                                    m_aw,
    output logic                                   m_awvalid,
    input  logic                                   m_awready,
    output w_t                                     m_w,
    output logic                                   m_wvalid,
    input  logic                                   m_wready,
    input  b_t                                     m_b,
    input  logic                                   m_bvalid,
    output logic                                   m_bready,
    output logic                                   read_done_valid,
    output logic          [ery_pkg::CPL_TAG_W-1:0] read_done_tag,
    output logic                                   read_done_error,
    output logic                                   write_error,
    output logic                                   err_valid,
    output elog_loc_t                              err_loc
);

  localparam int unsigned ENTRIES = CFG.read_entries;
  localparam int unsigned INDEX_W = ery_pkg::clog2_min1(ENTRIES);
  localparam int unsigned DATA_W = ery_pkg::OVF_CW_W;
  localparam int unsigned COUNTER_CW_W = ery_pkg::COUNTER_CW_W;
  localparam int unsigned BEAT_W = ery_pkg::AXI_DATA_W;
  localparam int unsigned BEATS_MAX = 4;
  localparam int unsigned LAYOUT_W = BEATS_MAX * BEAT_W;
  localparam int unsigned STATUS_LSB = BEAT_W - 32;
  localparam int unsigned BANK1_LSB = BEAT_W;
  localparam int unsigned BURST_SHIFT = 6;
  localparam int unsigned RESPONSES = 2 * ENTRIES;
  localparam int unsigned LEVEL_W = ery_pkg::LEVEL_W;

  if (ENTRIES < 1 || ENTRIES > 8 || LANES != 2) begin : g_bad_config
    $error("ery_read_back: %0d entries or %0d lanes outside the supported range", ENTRIES, LANES);
  end

  typedef enum logic [1:0] {
    WRITE_IDLE,
    WRITE_DECODE,
    WRITE_CLASS,
    WRITE_SEND
  } write_state_e;

  typedef struct packed {
    logic [INDEX_W-1:0] entry;
    logic               last;
  } response_t;

  function automatic logic is_counter(logic [LEVEL_W-1:0] level);
    return level == ery_pkg::READ_LEVEL_COUNTER;
  endfunction

  function automatic logic is_overflow(logic [LEVEL_W-1:0] level);
    return level == ery_pkg::READ_LEVEL_OVERFLOW;
  endfunction

  // entries
  logic         [            ENTRIES-1:0] entry_valid_q;
  logic         [            ENTRIES-1:0] entry_filled_q;
  logic         [            ENTRIES-1:0] entry_issued_q;
  logic         [            ENTRIES-1:0] entry_error_q;
  read_req_t                              entry_req_q       [ENTRIES];
  logic         [             DATA_W-1:0] entry_data_q      [ENTRIES];
  logic         [            ENTRIES-1:0] entry_new;
  logic         [            ENTRIES-1:0] entry_fill;
  logic         [             DATA_W-1:0] entry_fill_data   [ENTRIES];
  logic         [            ENTRIES-1:0] entry_ready;
  logic         [            ENTRIES-1:0] entry_free;
  logic         [            INDEX_W-1:0] last_pick_q;
  logic                                   pick_valid;
  logic         [            INDEX_W-1:0] pick;

  // write buffer
  write_state_e                           state_q;
  read_req_t                              wb_req_q;
  logic         [             DATA_W-1:0] wb_data_q;
  logic         [            INDEX_W-1:0] wb_entry_q;
  logic                                   wb_overflow;
  logic         [                   63:0] wb_addr_next_q;

  // status
  logic         [                   31:0] status_q;

  // bursts
  logic         [                    2:0] beat_left_q;
  logic         [                    1:0] beat_q;
  logic                                   second_burst;
  logic                                   first_beat;
  logic                                   aw_free;
  logic                                   w_free;
  logic                                   aw_load;
  logic                                   w_load;
  logic                                   beat_last;
  logic         [           LAYOUT_W-1:0] layout;
  logic         [             BEAT_W-1:0] beat_data;
  logic                                   send_done;

  // responses
  logic                                   response_push;
  response_t                              response_in;
  logic                                   response_full;
  logic                                   response_empty;
  logic         [$clog2(RESPONSES+1)-1:0] response_count;
  response_t                              response_head;
  logic                                   b_take;
  logic                                   b_error;
  logic                                   bready_q;
  logic                                   read_done_valid_q;
  logic         [ ery_pkg::CPL_TAG_W-1:0] read_done_tag_q;
  logic                                   read_done_error_q;
  logic                                   write_error_q;

  // allocation, lowest free entry
  assign read_req_ready = !(&entry_valid_q);

  always_comb begin
    entry_new = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!entry_valid_q[e]) begin
        entry_new = ENTRIES'(1) << e;
      end
    end
    if (!read_req_valid) begin
      entry_new = '0;
    end
  end

  // data arrival
  // every source names its read by completion tag, and an entry takes only the source that its
  // level and lane select, because a read exit also leaves for counter and overflow reads
  for (genvar e = 0; e < ENTRIES; e++) begin : g_fill
    logic lane;
    logic waiting;

    assign lane = entry_req_q[e].lane;
    assign waiting = entry_valid_q[e] && !entry_filled_q[e];

    always_comb begin
      entry_fill[e] = 1'b0;
      entry_fill_data[e] = '0;
      if (is_counter(entry_req_q[e].level)) begin
        entry_fill[e] = waiting && counter_read_valid[lane]
            && counter_read[lane].cpl_tag == entry_req_q[e].cpl_tag;
        entry_fill_data[e][COUNTER_CW_W-1:0] = counter_read[lane].codeword[0];
        entry_fill_data[e][BANK1_LSB+:COUNTER_CW_W] = counter_read[lane].codeword[1];
      end else if (is_overflow(entry_req_q[e].level)) begin
        entry_fill[e] = waiting && ovf_read_valid[lane]
            && ovf_read[lane].cpl_tag == entry_req_q[e].cpl_tag;
        entry_fill_data[e] = ovf_read[lane].codeword;
      end else begin
        entry_fill[e] = waiting && read_exit_valid[lane]
            && read_exit[lane].cpl_tag == entry_req_q[e].cpl_tag;
        entry_fill_data[e] = DATA_W'(read_exit[lane].data);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q  <= '0;
      entry_filled_q <= '0;
      entry_issued_q <= '0;
      entry_error_q  <= '0;
    end else begin
      entry_valid_q  <= (entry_valid_q | entry_new) & ~entry_free;
      entry_filled_q <= (entry_filled_q | entry_fill) & ~entry_new;
      entry_issued_q <= entry_issued_q & ~entry_new;
      entry_error_q  <= entry_error_q & ~entry_new;
      if (state_q == WRITE_IDLE && pick_valid) begin
        entry_issued_q[pick] <= 1'b1;
      end
      if (b_take && b_error) begin
        entry_error_q[response_head.entry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (entry_new[e]) begin
        entry_req_q[e] <= read_req;
      end
      if (entry_fill[e]) begin
        entry_data_q[e] <= entry_fill_data[e];
      end
    end
  end

  // write order, round robin over the filled entries
  assign entry_ready = entry_filled_q & ~entry_issued_q;

  always_comb begin
    logic later_valid;
    logic [INDEX_W-1:0] later;
    logic first_valid;
    logic [INDEX_W-1:0] first;
    later_valid = 1'b0;
    later = '0;
    first_valid = 1'b0;
    first = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (entry_ready[e] && !first_valid) begin
        first_valid = 1'b1;
        first = INDEX_W'(e);
      end
      if (entry_ready[e] && !later_valid && INDEX_W'(e) > last_pick_q) begin
        later_valid = 1'b1;
        later = INDEX_W'(e);
      end
    end
    pick_valid = first_valid;
    pick = later_valid ? later : first;
  end

  // write buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= WRITE_IDLE;
      last_pick_q <= INDEX_W'(ENTRIES - 1);
    end else begin
      unique case (state_q)
        WRITE_IDLE: begin
          if (pick_valid) begin
            state_q     <= WRITE_DECODE;
            last_pick_q <= pick;
          end
        end
        WRITE_DECODE: state_q <= WRITE_CLASS;
        WRITE_CLASS:  state_q <= WRITE_SEND;
        default: begin
          if (send_done) begin
            state_q <= WRITE_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == WRITE_IDLE && pick_valid) begin
      wb_req_q   <= entry_req_q[pick];
      wb_data_q  <= entry_data_q[pick];
      wb_entry_q <= pick;
    end
    if (state_q == WRITE_DECODE) begin
      wb_addr_next_q <= {wb_req_q.addr[63:BURST_SHIFT] + 1'b1, BURST_SHIFT'(0)};
    end
  end

  assign wb_overflow = is_overflow(wb_req_q.level);

  // status word and error events
  ery_read_back_decode #(
      .read_req_t(read_req_t),
      .elog_loc_t(elog_loc_t)
  ) u_decode (
      .clk      (clk),
      .rst_n    (rst_n),
      .decode   (state_q == WRITE_DECODE),
      .classify (state_q == WRITE_CLASS),
      .req      (wb_req_q),
      .codeword (wb_data_q),
      .status   (status_q),
      .err_valid(err_valid),
      .err_loc  (err_loc)
  );

  // data bursts
  // the layout puts the codeword from bit 0, or the two counter banks at bits 0 and 256, and the
  // status word in the last 32 bits of the last burst, above any codeword bit
  always_comb begin
    layout = '0;
    layout[DATA_W-1:0] = wb_data_q;
    if (wb_overflow) begin
      layout[3*BEAT_W+STATUS_LSB+:32] = status_q;
    end else begin
      layout[BEAT_W+STATUS_LSB+:32] = status_q;
    end
  end

  always_comb begin
    beat_data = '0;
    for (int unsigned beat = 0; beat < BEATS_MAX; beat++) begin
      if (beat_q == 2'(beat)) begin
        beat_data = layout[beat*BEAT_W+:BEAT_W];
      end
    end
  end

  // the first beat of a burst is loaded with its address, so wvalid is never later than awvalid
  assign aw_free = !m_awvalid || m_awready;
  assign w_free = !m_wvalid || m_wready;
  assign first_beat = !beat_q[0];
  assign beat_last = beat_q[0];
  assign second_burst = beat_q[1];
  assign w_load = (state_q == WRITE_SEND) && (beat_left_q != '0) && w_free
      && (!first_beat || aw_free);
  assign aw_load = w_load && first_beat;
  assign send_done = (state_q == WRITE_SEND) && (beat_left_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_left_q <= '0;
      beat_q      <= '0;
      m_awvalid   <= 1'b0;
      m_wvalid    <= 1'b0;
    end else begin
      if (state_q == WRITE_CLASS) begin
        beat_left_q <= wb_overflow ? 3'd4 : 3'd2;
        beat_q      <= '0;
      end
      if (aw_load) begin
        m_awvalid <= 1'b1;
      end else if (m_awready) begin
        m_awvalid <= 1'b0;
      end
      if (w_load) begin
        beat_left_q <= beat_left_q - 1'b1;
        beat_q      <= beat_q + 1'b1;
        m_wvalid    <= 1'b1;
      end else if (m_wready) begin
        m_wvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      m_aw <= '{
          id: ery_pkg::AXI_ID_READ,
          addr: second_burst ? wb_addr_next_q : wb_req_q.addr,
          len: 8'd1,
          size: 3'd5,
          burst: 2'b01,
          lock: 1'b0,
          cache: 4'b0011,
          prot: 3'b000
      };
    end
    if (w_load) begin
      m_w <= '{data: beat_data, strb: '1, last: beat_last};
    end
  end

  // responses
  // bursts of this ID return in issue order, so a queue of the issued bursts names the entry of
  // each response
  assign response_push = aw_load;
  assign response_in   = '{entry: wb_entry_q, last: !wb_overflow || second_burst};

  ery_fifo #(
      .T    (response_t),
      .DEPTH(RESPONSES)
  ) u_responses (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (response_push),
      .push_data(response_in),
      .full     (response_full),
      .pop      (b_take),
      .pop_data (response_head),
      .empty    (response_empty),
      .count    (response_count)
  );

  assign b_take  = m_bvalid && bready_q;
  assign b_error = m_b.resp[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready_q <= 1'b0;
      read_done_valid_q <= 1'b0;
      write_error_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
      read_done_valid_q <= b_take && response_head.last;
      write_error_q <= b_take && b_error;
    end
  end

  always_ff @(posedge clk) begin
    if (b_take && response_head.last) begin
      read_done_tag_q   <= entry_req_q[response_head.entry].cpl_tag;
      read_done_error_q <= entry_error_q[response_head.entry] || b_error;
    end
  end

  always_comb begin
    entry_free = '0;
    if (b_take && response_head.last) begin
      entry_free[response_head.entry] = 1'b1;
    end
  end

  assign m_bready = bready_q;
  assign read_done_valid = read_done_valid_q;
  assign read_done_tag = read_done_tag_q;
  assign read_done_error = read_done_error_q;
  assign write_error = write_error_q;

  logic unused_read_back;
  assign unused_read_back = ^{m_b.id, wb_req_q.cpl_tag, response_full, response_count};

`ifndef SYNTHESIS
  request_only_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_req_valid |-> read_req_ready);

  request_level_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_req_valid |-> read_req.level <= LEVEL_W'(CFG.levels)
          || read_req.level >= ery_pkg::READ_LEVEL_LEAF);

  request_buffer_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_req_valid |-> read_req.addr[BURST_SHIFT-1:0] == '0);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_source_checks
    logic [ENTRIES-1:0] exit_owner;
    logic [ENTRIES-1:0] ovf_owner;
    logic [ENTRIES-1:0] counter_owner;

    for (genvar e = 0; e < ENTRIES; e++) begin : g_owner
      assign exit_owner[e] = entry_valid_q[e] && entry_req_q[e].lane == 1'(lane)
          && entry_req_q[e].cpl_tag == read_exit[lane].cpl_tag;
      assign ovf_owner[e] = entry_fill[e] && is_overflow(
          entry_req_q[e].level
      ) && entry_req_q[e].lane == 1'(lane);
      assign counter_owner[e] = entry_fill[e] && is_counter(
          entry_req_q[e].level
      ) && entry_req_q[e].lane == 1'(lane);
    end

    // the exit of an overflow read may come after its entry has been written and freed
    exit_names_one_read :
    assert property (@(posedge clk) disable iff (!rst_n) read_exit_valid[lane] |-> $onehot0(
        exit_owner
    ));

    overflow_data_finds_its_read :
    assert property (@(posedge clk) disable iff (!rst_n) ovf_read_valid[lane] |-> $onehot(
        ovf_owner
    ));

    counter_data_finds_its_read :
    assert property (@(posedge clk) disable iff (!rst_n) counter_read_valid[lane] |-> $onehot(
        counter_owner
    ));
  end

  response_has_burst :
  assert property (@(posedge clk) disable iff (!rst_n) m_bvalid |-> !response_empty);

  response_queue_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) response_push |-> !response_full);

  response_of_own_id :
  assert property (@(posedge clk) disable iff (!rst_n) m_bvalid |-> m_b.id == ery_pkg::AXI_ID_READ);

  entry_written_once_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == WRITE_IDLE && pick_valid) |-> entry_valid_q[pick] && entry_filled_q[pick]);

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

  logic beat_odd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_odd_q <= 1'b0;
    end else if (m_wvalid && m_wready) begin
      beat_odd_q <= !beat_odd_q;
    end
  end

  write_error_of_a_burst :
  assert property (@(posedge clk) disable iff (!rst_n) b_take && b_error |=> write_error);

  write_error_only_on_response :
  assert property (@(posedge clk) disable iff (!rst_n) write_error |-> $past(b_take));

  bursts_of_two_beats :
  assert property (@(posedge clk) disable iff (!rst_n) m_wvalid |-> m_w.last == beat_odd_q);
`endif

endmodule
