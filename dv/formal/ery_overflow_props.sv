module ery_overflow_props #(
    parameter int unsigned SIZE = ery_pkg::SIZE_FORMAL,
    parameter int unsigned RESULT_DELAY = 2 + 3 * ery_pkg::cfg_of(SIZE).levels + 4 - 1
) (
    input logic                                clk,
    input logic                                rst_n,
    input ery_pkg::slot_t                      admit_slot_i,
    input logic                                mask_valid,
    input logic           [ery_pkg::KEY_W-1:0] mask_i
);

  localparam ery_pkg::ery_cfg_t CFG = ery_pkg::cfg_of(SIZE);
  localparam int unsigned ENTRIES = CFG.ovf_entries;
  localparam int unsigned KEY_W = ery_pkg::KEY_W;
  localparam int unsigned ROW_W = ery_pkg::ROW_W;
  localparam int unsigned DATA_W = ery_pkg::OVF_W;
  localparam int unsigned CW_W = ery_pkg::OVF_CW_W;
  localparam int unsigned TOKEN_PART_W = ery_pkg::OVF_TOKEN_W;

  ery_pkg::slot_t      slot_q;
  logic                mask_pop;
  ery_pkg::tree_res_t  res_o;
  logic                read_valid;
  ery_pkg::ovf_read_t  read_o;
  ery_pkg::ovf_check_t check_o;

  ery_overflow #(
      .CFG         (CFG),
      .LANE        (0),
      .RESULT_DELAY(RESULT_DELAY)
  ) u_overflow (
      .clk         (clk),
      .rst_n       (rst_n),
      .admit_slot_i(admit_slot_i),
      .slot_i      (slot_q),
      .mask_valid  (mask_valid),
      .mask_i      (mask_i),
      .mask_pop    (mask_pop),
      .res_o       (res_o),
      .read_valid  (read_valid),
      .read_o      (read_o),
      .check_o     (check_o)
  );

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // lane's first stage, as the slot chain holds it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_q.kind <= ery_pkg::SLOT_BUBBLE;
    end else begin
      slot_q.kind <= admit_slot_i.kind;
    end
    slot_q.payload <= admit_slot_i.payload;
  end

  // environment: the mask FIFO holds the mask of every overflow write that admission issues,
  // entries named are in the table, and no scrub read enters
  ery_pkg::token_t admit_token;
  logic            admit_ovf_write;

  assign admit_token = ery_pkg::slot_token(admit_slot_i);
  assign admit_ovf_write = admit_slot_i.kind == ery_pkg::SLOT_TOKEN
      && admit_token.op == ery_pkg::TOK_OVF_WR;

  always_comb begin
    assume (!admit_ovf_write || mask_valid);
    assume (!(admit_slot_i.kind == ery_pkg::SLOT_TOKEN
        && admit_token.op inside {ery_pkg::TOK_OVF_WR, ery_pkg::TOK_READ})
        || admit_token.row < ROW_W'(ENTRIES));
    assume (admit_slot_i.kind != ery_pkg::SLOT_SCRUB_RD);
  end

  // every entry as the slots wrote it, in slot order, with the mask half taken at admission
  ery_pkg::token_t                          token;
  ery_pkg::key_t                            key;
  logic            [ery_pkg::PROFILE_W-1:0] profile;
  logic            [             ROW_W-1:0] init_row;
  logic                                     ovf_write;
  logic                                     is_key;
  logic            [             KEY_W-1:0] mask_taken_q;
  logic            [              CW_W-1:0] shadow_q       [ENTRIES];
  logic            [           ENTRIES-1:0] shadow_valid_q;

  assign token = ery_pkg::slot_token(slot_q);
  assign key = ery_pkg::slot_key(slot_q).key;
  assign profile = ery_pkg::slot_key(slot_q).profile;
  assign init_row = ery_pkg::slot_init_row(slot_q);
  assign ovf_write = slot_q.kind == ery_pkg::SLOT_TOKEN && token.op == ery_pkg::TOK_OVF_WR;
  assign is_key = slot_q.kind == ery_pkg::SLOT_KEY;

  always_ff @(posedge clk) begin
    if (admit_ovf_write) begin
      mask_taken_q <= mask_i;
    end
  end

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_shadow
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        shadow_valid_q[entry] <= 1'b0;
      end else if (ovf_write && token.row == ROW_W'(entry)) begin
        shadow_q[entry]       <= {token.data[TOKEN_PART_W-1:0], mask_taken_q};
        shadow_valid_q[entry] <= 1'b1;
      end else if (slot_q.kind == ery_pkg::SLOT_INIT && init_row == ROW_W'(entry)) begin
        shadow_q[entry]       <= '0;
        shadow_valid_q[entry] <= 1'b1;
      end
    end
  end

  // the key's view of the shadow
  ery_pkg::ovf_entry_t [ENTRIES-1:0] shadow_entry;
  logic                [ENTRIES-1:0] entry_hit;
  logic                              expect_hit;
  logic                              seen_as_written;

  always_comb begin
    expect_hit = 1'b0;
    seen_as_written = 1'b1;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      shadow_entry[entry] = ery_pkg::ovf_entry_t'(shadow_q[entry][DATA_W-1:0]);
      entry_hit[entry] = shadow_entry[entry].valid && shadow_entry[entry].profile == profile
          && ((key ^ shadow_entry[entry].value) & shadow_entry[entry].mask) == '0;
      expect_hit = expect_hit || entry_hit[entry];
      if (shadow_valid_q[entry] && u_overflow.u_match.entries[entry] != shadow_q[entry]) begin
        seen_as_written = 1'b0;
      end
    end
  end

  // reachability, for the cover run: a key that hits the entry written in the slot before it, and a
  // key right behind a batch of two overflow writes
  logic wrote_q;
  logic wrote_twice_q;

  always_ff @(posedge clk) begin
    wrote_q       <= rst_n && ovf_write;
    wrote_twice_q <= rst_n && ovf_write && wrote_q;
  end

  always_comb begin
    if (rst_n) begin
      key_after_write : cover (is_key && wrote_q && expect_hit && shadow_valid_q[0]);
      key_after_batch : cover (is_key && wrote_twice_q && shadow_valid_q[0]);
    end
  end

  always_comb begin
    if (rst_n) begin
      // each overflow write takes one mask from the side FIFO as admission issues it
      mask_taken_at_admission : assert (mask_pop == admit_ovf_write);

      // a key's compare takes its own profile and every entry as the slots ahead of it wrote it,
      // value and mask half alike, and nothing of the slots behind it
      compare_in_slot_order :
      assert (u_overflow.u_match.key_valid == is_key
          && (!is_key || (u_overflow.u_match.key == key && u_overflow.u_match.profile == profile
          && seen_as_written)));
    end
  end

  // invariants for the induction
  always_comb begin
    if (rst_n) begin
      no_scrub_in_flight :
      assert (!(u_overflow.scrub_s1_q || u_overflow.scrub_s2_q || u_overflow.scrub_s3_q
          || u_overflow.fix_pending_q));
    end
  end

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_invariant
    always_comb begin
      if (rst_n) begin
        entry_matches_shadow :
        assert (!shadow_valid_q[entry] || u_overflow.entries[entry] == shadow_q[entry]);
      end
    end
  end

endmodule
