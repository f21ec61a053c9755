module ery_overflow #(
    parameter ery_pkg::ery_cfg_t CFG = ery_pkg::CFG_FULL,
    parameter int unsigned LANE = 0,
    parameter int unsigned RESULT_DELAY = 4,
    parameter type slot_t = ery_pkg::slot_t,
    parameter type tree_res_t = ery_pkg::tree_res_t,
    parameter type ovf_read_t = ery_pkg::ovf_read_t,
    parameter type ovf_check_t = ery_pkg::ovf_check_t
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  slot_t                           admit_slot_i,
    input  slot_t                           slot_i,
    input  logic                            mask_valid,
    input  logic       [ery_pkg::KEY_W-1:0] mask_i,
    output logic                            mask_pop,
    output tree_res_t                       res_o,
    output logic                            read_valid,
    output ovf_read_t                       read_o,
    output ovf_check_t                      check_o
);

  localparam int unsigned ENTRIES = CFG.ovf_entries;
  localparam int unsigned INDEX_W = ery_pkg::clog2_min1(ENTRIES);
  localparam int unsigned KEY_W = ery_pkg::KEY_W;
  localparam int unsigned ROW_W = ery_pkg::ROW_W;
  localparam int unsigned DATA_W = ery_pkg::OVF_W;
  localparam int unsigned CHECK_R = ery_pkg::OVF_R;
  localparam int unsigned CW_W = ery_pkg::OVF_CW_W;
  localparam int unsigned TOKEN_PART_W = ery_pkg::OVF_TOKEN_W;

  // the scrub decode cuts its parity and syndrome trees into groups reduced in the next cycle
  localparam int unsigned GROUP_W = 64;
  localparam int unsigned CW_GROUPS = (CW_W + GROUP_W - 1) / GROUP_W;
  localparam int unsigned DATA_GROUPS = (DATA_W + GROUP_W - 1) / GROUP_W;

  // key pipeline: group compare and check, entry reduce, group search, table reduce
  localparam int unsigned KEY_STAGES = 4;

  if (ENTRIES < 1 || ENTRIES > (1 << ROW_W) || RESULT_DELAY < KEY_STAGES) begin : g_bad_config
    $error(
        "ery_overflow: %0d entries, or a result delay of %0d below %0d",
        ENTRIES,
        RESULT_DELAY,
        KEY_STAGES
    );
  end

  typedef logic [DATA_W-1:0][CHECK_R-1:0] columns_t;
  typedef logic [CHECK_R-1:0][DATA_W-1:0] masks_t;

  // column of data bit j is the (j+1)-th integer from 3 up that is not a power of two
  function automatic columns_t data_columns();
    columns_t columns;
    int unsigned column;
    column = 3;
    for (int unsigned j = 0; j < DATA_W; j++) begin
      while ((column & (column - 1)) == 0) column++;
      columns[j] = CHECK_R'(column);
      column++;
    end
    return columns;
  endfunction

  function automatic masks_t check_masks(columns_t columns);
    masks_t masks;
    for (int unsigned i = 0; i < CHECK_R; i++) begin
      for (int unsigned j = 0; j < DATA_W; j++) begin
        masks[i][j] = columns[j][i];
      end
    end
    return masks;
  endfunction

  localparam columns_t COLUMNS = data_columns();
  localparam masks_t MASKS = check_masks(COLUMNS);
  localparam logic [CHECK_R-1:0] LAST_COLUMN = COLUMNS[DATA_W-1];

  ery_pkg::token_t admit_token;
  ery_pkg::token_t token;
  ery_pkg::scrub_rd_t scrub;
  ery_pkg::read_arg_t read_arg;
  ery_pkg::key_slot_t key_slot;
  ery_pkg::key_t key;
  logic [ROW_W-1:0] init_row;
  logic is_key;
  logic token_write;
  logic init_write;
  logic slot_write;
  logic [INDEX_W-1:0] slot_index;
  logic read_token;
  logic scrub_read;
  logic [INDEX_W-1:0] read_index;
  ery_pkg::scrub_rd_t admit_scrub;
  logic [ROW_W-1:0] admit_row;
  logic [ENTRIES-1:0] read_select_q;

  logic [KEY_W-1:0] mask_q;
  logic [CW_W-1:0] table_q[ENTRIES];
  logic [ENTRIES-1:0] bad_q;
  logic write_any;
  logic [INDEX_W-1:0] write_index;
  logic [CW_W-1:0] write_data;

  logic [ENTRIES-1:0][CW_W-1:0] entries;
  tree_res_t res_next;
  tree_res_t res_pipe[RESULT_DELAY-KEY_STAGES+1];

  logic [CW_W-1:0] selected;
  logic [CW_W-1:0] capture_q;
  logic [ery_pkg::CPL_TAG_W-1:0] read_tag_q;
  logic scrub_s1_q;
  logic scrub_s2_q;
  logic scrub_s3_q;
  logic in_table_s1_q;
  logic in_table_s2_q;
  logic in_table_s3_q;
  logic [INDEX_W-1:0] fix_index_q;
  logic [CW_W-1:0] fix_codeword_q;
  logic [CW_GROUPS*GROUP_W-1:0] capture_padded;
  logic [CHECK_R-1:0][DATA_GROUPS*GROUP_W-1:0] covered;
  logic [CHECK_R-1:0][DATA_GROUPS-1:0] syndrome_part_q;
  logic [CW_GROUPS-1:0] scrub_parity_part_q;
  logic [CHECK_R-1:0] syndrome_q;
  logic scrub_parity_q;
  logic [CW_W-1:0] flip;
  logic located;
  logic single;
  logic uncorrectable;
  logic cancel_q;
  logic write_hits_fix;
  logic cancel_now;
  logic fix_marked;
  logic scrub_single;
  logic scrub_uncorrectable;
  logic mark_bad;
  logic fix_pending_q;
  logic fix_land;
  ovf_check_t check_next;

  // slot decode
  assign admit_token = ery_pkg::slot_token(admit_slot_i);
  assign token = ery_pkg::slot_token(slot_i);
  assign scrub = ery_pkg::slot_scrub_rd(slot_i);
  assign read_arg = ery_pkg::token_read_arg(token);
  assign key_slot = ery_pkg::slot_key(slot_i);
  assign key = key_slot.key;
  assign init_row = ery_pkg::slot_init_row(slot_i);

  assign is_key = (slot_i.kind == ery_pkg::SLOT_KEY);
  assign token_write = (slot_i.kind == ery_pkg::SLOT_TOKEN) && (token.op == ery_pkg::TOK_OVF_WR)
      && (token.row < ROW_W'(ENTRIES));
  assign init_write = (slot_i.kind == ery_pkg::SLOT_INIT) && (init_row < ROW_W'(ENTRIES));
  assign slot_write = token_write || init_write;
  assign slot_index = INDEX_W'(token_write ? token.row : init_row);
  assign read_token = (slot_i.kind == ery_pkg::SLOT_TOKEN) && (token.op == ery_pkg::TOK_READ)
      && (token.level == ery_pkg::READ_LEVEL_OVERFLOW) && (read_arg.lane == 1'(LANE));
  assign scrub_read = (slot_i.kind == ery_pkg::SLOT_SCRUB_RD);
  assign read_index = INDEX_W'(scrub_read ? scrub.row : token.row);

  // the read row is decoded one slot ahead, so the 700-bit multiplexer starts from a one-hot register
  assign admit_scrub = ery_pkg::slot_scrub_rd(admit_slot_i);
  assign admit_row = (admit_slot_i.kind == ery_pkg::SLOT_SCRUB_RD) ? admit_scrub.row : admit_token.row;

  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      read_select_q[entry] <= (admit_row == ROW_W'(entry));
    end
  end

  // mask side fifo
  // the mask is popped one slot ahead of the write, so the table write starts from a register
  assign mask_pop = (admit_slot_i.kind == ery_pkg::SLOT_TOKEN)
      && (admit_token.op == ery_pkg::TOK_OVF_WR);

  always_ff @(posedge clk) begin
    if (mask_pop) begin
      mask_q <= mask_i;
    end
  end

  // table write
  // one port serves tokens, initialization and the scrub correction, which takes the first cycle
  // that no slot writes
  assign fix_land = fix_pending_q && !slot_write;
  assign write_any = slot_write || fix_land;
  assign write_index = slot_write ? slot_index : fix_index_q;

  always_comb begin
    if (token_write) begin
      write_data = {token.data[TOKEN_PART_W-1:0], mask_q};
    end else if (init_write) begin
      write_data = '0;
    end else begin
      write_data = fix_codeword_q;
    end
  end

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_table
    always_ff @(posedge clk) begin
      if (write_any && write_index == INDEX_W'(entry)) begin
        table_q[entry] <= write_data;
      end
    end
  end

  // bad marks
  // an uncorrectable entry found by the scrub stays marked until a write replaces it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (slot_write && slot_index == INDEX_W'(entry)) begin
          bad_q[entry] <= 1'b0;
        end else if (mark_bad && fix_index_q == INDEX_W'(entry)) begin
          bad_q[entry] <= 1'b1;
        end
      end
    end
  end

  // key compare, check and search
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entries
    assign entries[entry] = table_q[entry];
  end

  ery_overflow_match #(
      .CFG        (CFG),
      .tree_res_t (tree_res_t),
      .MASKS      (MASKS),
      .LAST_COLUMN(LAST_COLUMN)
  ) u_match (
      .clk      (clk),
      .rst_n    (rst_n),
      .key_valid(is_key),
      .key      (key),
      .profile  (key_slot.profile),
      .entries  (entries),
      .bad      (bad_q),
      .res      (res_next)
  );

  // result delay to the merger input
  assign res_pipe[0] = res_next;

  for (genvar stage = 0; stage <= RESULT_DELAY - KEY_STAGES; stage++) begin : g_delay
    tree_res_t res_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        res_q <= '0;
      end else begin
        res_q <= res_pipe[stage];
      end
    end

    if (stage < RESULT_DELAY - KEY_STAGES) begin : g_next
      assign res_pipe[stage+1] = res_q;
    end else begin : g_out
      assign res_o = res_q;
    end
  end

  // read mux
  // scrub reads and read tokens are slots, so they share one mux
  always_comb begin
    selected = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      selected = selected | (read_select_q[entry] ? table_q[entry] : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (scrub_read || read_token) begin
      capture_q <= selected;
    end
    if (read_token) begin
      read_tag_q <= token.cpl_tag;
    end
    if (scrub_read) begin
      fix_index_q <= read_index;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= read_token;
    end
  end

  assign read_o.cpl_tag  = read_tag_q;
  assign read_o.codeword = capture_q;

  // scrub decode
  // partial syndromes first, then the syndrome, then the flip, one cycle each
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_s1_q <= 1'b0;
      scrub_s2_q <= 1'b0;
      scrub_s3_q <= 1'b0;
    end else begin
      scrub_s1_q <= scrub_read;
      scrub_s2_q <= scrub_s1_q;
      scrub_s3_q <= scrub_s2_q;
    end
  end

  always_ff @(posedge clk) begin
    in_table_s1_q <= scrub.row < ROW_W'(ENTRIES);
    in_table_s2_q <= in_table_s1_q;
    in_table_s3_q <= in_table_s2_q;
  end

  assign capture_padded = (CW_GROUPS * GROUP_W)'(capture_q);

  for (genvar i = 0; i < CHECK_R; i++) begin : g_covered
    assign covered[i] = (DATA_GROUPS * GROUP_W)'(capture_q[DATA_W-1:0] & MASKS[i]);
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < CHECK_R; i++) begin
      for (int unsigned group = 0; group < DATA_GROUPS; group++) begin
        syndrome_part_q[i][group] <= ^covered[i][group*GROUP_W+:GROUP_W];
      end
    end
    for (int unsigned group = 0; group < CW_GROUPS; group++) begin
      scrub_parity_part_q[group] <= ^capture_padded[group*GROUP_W+:GROUP_W];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < CHECK_R; i++) begin
      syndrome_q[i] <= (^syndrome_part_q[i]) ^ fix_codeword_q[DATA_W+i];
    end
    scrub_parity_q <= ^scrub_parity_part_q;
  end

  for (genvar j = 0; j < DATA_W; j++) begin : g_flip_data
    assign flip[j] = (syndrome_q == COLUMNS[j]);
  end

  for (genvar i = 0; i < CHECK_R; i++) begin : g_flip_check
    assign flip[DATA_W+i] = (syndrome_q == CHECK_R'(1 << i));
  end

  assign flip[DATA_W+CHECK_R] = (syndrome_q == '0);

  assign located = (syndrome_q <= LAST_COLUMN) || ((syndrome_q & (syndrome_q - 1'b1)) == '0);
  assign single = scrub_parity_q && located;
  assign uncorrectable = (syndrome_q != '0) && !single;

  // the codeword is copied out of the shared capture register before a read token can reuse it,
  // and corrected in place once the flip is known
  always_ff @(posedge clk) begin
    if (scrub_s1_q) begin
      fix_codeword_q <= capture_q;
    end else if (scrub_s3_q && scrub_parity_q) begin
      fix_codeword_q <= fix_codeword_q ^ flip;
    end
  end

  // correction and cancel
  // a slot that writes the entry from the scrub read on wins over the correction and the bad mark
  assign write_hits_fix = slot_write && (slot_index == fix_index_q);
  assign cancel_now = cancel_q || write_hits_fix;
  // a marked entry is never corrected, because a further upset can make it look like a single error
  assign fix_marked = bad_q[fix_index_q];
  assign scrub_single = single && !fix_marked;
  assign scrub_uncorrectable = uncorrectable || fix_marked;
  assign mark_bad = scrub_s3_q && in_table_s3_q && scrub_uncorrectable && !cancel_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_q <= 1'b0;
      fix_pending_q <= 1'b0;
    end else begin
      if (scrub_read) begin
        cancel_q <= 1'b0;
      end else if (write_hits_fix) begin
        cancel_q <= 1'b1;
      end

      if (scrub_s3_q) begin
        fix_pending_q <= in_table_s3_q && scrub_single && !cancel_now;
      end else if (fix_pending_q && (write_hits_fix || fix_land)) begin
        fix_pending_q <= 1'b0;
      end
    end
  end

  // report to the scrubber
  // a single error is reported once its correction has landed or been cancelled
  always_comb begin
    check_next = '0;
    if (scrub_s3_q && !(in_table_s3_q && scrub_single && !cancel_now)) begin
      check_next.valid = 1'b1;
      check_next.single = in_table_s3_q && scrub_single;
      check_next.uncorrectable = in_table_s3_q && scrub_uncorrectable;
    end else if (fix_pending_q && (write_hits_fix || fix_land)) begin
      check_next.valid = 1'b1;
      check_next.single = 1'b1;
      check_next.corrected = !write_hits_fix;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_o <= '0;
    end else begin
      check_o <= check_next;
    end
  end

  logic unused_overflow;
  assign unused_overflow = ^{
    admit_token.tree,
    admit_token.level,
    admit_token.slot,
    admit_token.data,
    admit_token.cpl_tag,
    admit_token.last,
    admit_token.batch_len,
    admit_slot_i.payload,
    token.tree,
    token.slot,
    token.data[ery_pkg::RULE_CW_W-1:TOKEN_PART_W],
    token.last,
    token.batch_len,
    read_arg.flow,
    admit_scrub.found,
    admit_scrub.tree,
    admit_scrub.level,
    admit_scrub.slot,
    admit_scrub.codeword,
    scrub.found,
    scrub.tree,
    scrub.level,
    scrub.slot,
    scrub.codeword,
    key_slot.length,
    key_slot.tag,
    key_slot.stamp
  };

`ifndef SYNTHESIS
  mask_popped_when_present :
  assert property (@(posedge clk) disable iff (!rst_n) mask_pop |-> mask_valid);

  token_entry_in_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      (slot_i.kind == ery_pkg::SLOT_TOKEN) && (token.op == ery_pkg::TOK_OVF_WR)
          |-> token.row < ROW_W'(ENTRIES));

  read_entry_in_table :
  assert property (@(posedge clk) disable iff (!rst_n) read_token |-> token.row < ROW_W'(ENTRIES));

  one_scrub_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_read |-> !scrub_s1_q && !scrub_s2_q && !scrub_s3_q && !fix_pending_q);

  report_has_one_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_o.valid |-> !(check_o.single && check_o.uncorrectable)
          && (!check_o.corrected || check_o.single));

  correction_lands_on_free_port :
  assert property (@(posedge clk) disable iff (!rst_n) fix_land |-> !token_write && !init_write);
`endif

endmodule
