package ery_pkg;

  // configuration
  typedef struct packed {
    int unsigned lanes;
    int unsigned trees;
    int unsigned levels;
    int unsigned level_rows_max;
    int unsigned leaf_rows;
    int unsigned leaf_slots;
    int unsigned flows;
    int unsigned ovf_entries;
    int unsigned token_fifo_depth;
    int unsigned max_batch;
    int unsigned ovf_mask_fifo_depth;
    int unsigned cpl_entries;
    int unsigned cmd_buf_entries;
    int unsigned read_entries;
    int unsigned flop_ram_max_bits;
  } ery_cfg_t;

  localparam int unsigned SIZE_FULL = 0;
  localparam int unsigned SIZE_REDUCED = 1;
  localparam int unsigned SIZE_FORMAL = 2;

  localparam ery_cfg_t CFG_FULL = '{
      lanes: 2,
      trees: 9,
      levels: 11,
      level_rows_max: 1024,
      leaf_rows: 1280,
      leaf_slots: 8,
      flows: 65536,
      ovf_entries: 128,
      token_fifo_depth: 128,
      max_batch: 64,
      ovf_mask_fifo_depth: 64,
      cpl_entries: 128,
      cmd_buf_entries: 128,
      read_entries: 4,
      flop_ram_max_bits: 4096
  };

  localparam ery_cfg_t CFG_REDUCED = '{
      lanes: 2,
      trees: 4,
      levels: 4,
      level_rows_max: 1024,
      leaf_rows: 32,
      leaf_slots: 8,
      flows: 1024,
      ovf_entries: 16,
      token_fifo_depth: 32,
      max_batch: 16,
      ovf_mask_fifo_depth: 16,
      cpl_entries: 128,
      cmd_buf_entries: 128,
      read_entries: 4,
      flop_ram_max_bits: 4096
  };

  // the smallest sizes at which two batches, a fence and a flush meet in a token fifo, for proofs.
  // every array is kept in flops.
  localparam ery_cfg_t CFG_FORMAL = '{
      lanes: 2,
      trees: 2,
      levels: 3,
      level_rows_max: 8,
      leaf_rows: 2,
      leaf_slots: 8,
      flows: 4,
      ovf_entries: 1,
      token_fifo_depth: 6,
      max_batch: 2,
      ovf_mask_fifo_depth: 2,
      cpl_entries: 128,
      cmd_buf_entries: 8,
      read_entries: 1,
      flop_ram_max_bits: 1048576
  };

  function automatic ery_cfg_t cfg_of(int unsigned size);
    if (size == SIZE_FORMAL) return CFG_FORMAL;
    return (size == SIZE_REDUCED) ? CFG_REDUCED : CFG_FULL;
  endfunction

  // fixed format limits
  localparam int unsigned MAX_TREES_C = 9;
  localparam int unsigned MAX_LEVELS_C = 11;
  localparam int unsigned MAX_LEAF_ROWS_C = 2048;
  localparam int unsigned TREE_W = 4;
  localparam int unsigned LEVEL_W = 4;
  localparam int unsigned ROW_W = 11;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned FLOW_W = 16;
  localparam int unsigned LEN_W = 14;
  localparam int unsigned TAG_W = 16;
  localparam int unsigned STAMP_W = 32;
  localparam int unsigned PROFILE_W = 2;
  localparam int unsigned TUSER_W = PROFILE_W + LEN_W + TAG_W;
  localparam int unsigned NUM_DIMS = 14;
  localparam int unsigned DIM_W = 4;
  localparam int unsigned THRESH_W = 32;
  localparam int unsigned CPL_TAG_W = 7;

  // derived sizes
  function automatic int unsigned clog2_min1(int unsigned value);
    return (value <= 2) ? 1 : $clog2(value);
  endfunction

  function automatic int unsigned level_rows(ery_cfg_t cfg, int unsigned level);
    int unsigned rows;
    rows = (level >= 31) ? cfg.level_rows_max : (32'd1 << level);
    return (rows < cfg.level_rows_max) ? rows : cfg.level_rows_max;
  endfunction

  function automatic int unsigned flow_idx_w(ery_cfg_t cfg);
    return clog2_min1(cfg.flows);
  endfunction

  function automatic int unsigned lane_latency(ery_cfg_t cfg);
    return 2 + 2 + 3 * cfg.levels + 4 + 3 + 1;
  endfunction

  // a key takes its credit in its handshake cycle t and its result is popped in t+LAT at the
  // earliest. the pop returns the credit in that cycle and the registered tready reopens in
  // t+LAT+1, so the loop is exactly LAT+1 cycles long.
  function automatic int unsigned result_credits(ery_cfg_t cfg);
    return lane_latency(cfg) + 1;
  endfunction

  // every tree live except the rebuild spare
  function automatic logic [MAX_TREES_C-1:0] live_mask_reset(ery_cfg_t cfg);
    return MAX_TREES_C'((32'd1 << (cfg.trees - 1)) - 1);
  endfunction

  // elaboration checks, used by ery_pce_top
  function automatic bit cfg_ok(ery_cfg_t cfg);
    return cfg.lanes == 2 && cfg.trees >= 2 && cfg.trees <= MAX_TREES_C
        && cfg.levels >= 1 && cfg.levels <= MAX_LEVELS_C
        && cfg.leaf_rows >= 2 && cfg.leaf_rows <= MAX_LEAF_ROWS_C
        && cfg.level_rows_max <= MAX_LEAF_ROWS_C
        && cfg.leaf_slots == 8
        && cfg.flows >= 2 && cfg.flows <= 65536
        && cfg.token_fifo_depth > cfg.max_batch
        && cfg.max_batch >= 1 && cfg.max_batch < 128
        && cfg.ovf_mask_fifo_depth >= cfg.max_batch
        && cfg.cpl_entries >= 64
        && cfg.cpl_entries > cfg.max_batch
        && cfg.cpl_entries <= (1 << CPL_TAG_W)
        && cfg.ovf_entries >= 1 && cfg.ovf_entries <= 128
        && cfg.read_entries >= 1 && cfg.read_entries <= 8;
  endfunction

  // secded
  function automatic int unsigned secded_r(int unsigned data_w);
    int unsigned r;
    r = 1;
    while ((32'd1 << r) < data_w + r + 1) r++;
    return r;
  endfunction

  function automatic int unsigned secded_w(int unsigned data_w);
    return data_w + secded_r(data_w) + 1;
  endfunction

  // key
  typedef struct packed {
    logic [31:0]  ctx;
    logic [127:0] src_addr;
    logic [127:0] dst_addr;
    logic [15:0]  src_port;
    logic [15:0]  dst_port;
    logic [7:0]   proto;
    logic [7:0]   tclass;
  } key_t;

  localparam int unsigned KEY_W = $bits(key_t);

  typedef enum logic [DIM_W-1:0] {
    DIM_CONTEXT  = 4'd0,
    DIM_SRC_W3   = 4'd1,
    DIM_SRC_W2   = 4'd2,
    DIM_SRC_W1   = 4'd3,
    DIM_SRC_W0   = 4'd4,
    DIM_DST_W3   = 4'd5,
    DIM_DST_W2   = 4'd6,
    DIM_DST_W1   = 4'd7,
    DIM_DST_W0   = 4'd8,
    DIM_SRC_PORT = 4'd9,
    DIM_DST_PORT = 4'd10,
    DIM_PROTO    = 4'd11,
    DIM_TCLASS   = 4'd12,
    DIM_PROFILE  = 4'd13
  } dim_e;

  // largest threshold that a split on the profile may carry
  localparam logic [THRESH_W-1:0] PROFILE_THRESH_MAX = THRESH_W'((1 << PROFILE_W) - 1);

  function automatic logic [THRESH_W-1:0] key_dim(key_t key, logic [PROFILE_W-1:0] profile,
                                                  logic [DIM_W-1:0] dim);
    unique case (dim)
      DIM_CONTEXT:  return key.ctx;
      DIM_SRC_W3:   return key.src_addr[127:96];
      DIM_SRC_W2:   return key.src_addr[95:64];
      DIM_SRC_W1:   return key.src_addr[63:32];
      DIM_SRC_W0:   return key.src_addr[31:0];
      DIM_DST_W3:   return key.dst_addr[127:96];
      DIM_DST_W2:   return key.dst_addr[95:64];
      DIM_DST_W1:   return key.dst_addr[63:32];
      DIM_DST_W0:   return key.dst_addr[31:0];
      DIM_SRC_PORT: return {16'd0, key.src_port};
      DIM_DST_PORT: return {16'd0, key.dst_port};
      DIM_PROTO:    return {24'd0, key.proto};
      DIM_TCLASS:   return {24'd0, key.tclass};
      DIM_PROFILE:  return THRESH_W'(profile);
      default:      return '0;
    endcase
  endfunction

  // decision node
  typedef enum logic [1:0] {
    NODE_EMPTY      = 2'd0,
    NODE_LEAF       = 2'd1,
    NODE_SPLIT_NODE = 2'd2,
    NODE_SPLIT_LEAF = 2'd3
  } node_kind_e;

  typedef struct packed {
    node_kind_e          kind;
    logic [DIM_W-1:0]    dim;
    logic [THRESH_W-1:0] threshold;
    logic [ROW_W-1:0]    child;
  } node_t;

  localparam int unsigned NODE_W = $bits(node_t);
  localparam int unsigned NODE_R = secded_r(NODE_W);
  localparam int unsigned NODE_CW_W = secded_w(NODE_W);

  // rule slot
  typedef struct packed {
    logic [5:0] ctx_len;
    logic [7:0] src_len;
    logic [7:0] dst_len;
    logic [4:0] sport_len;
    logic [4:0] dport_len;
    logic [3:0] proto_len;
    logic [3:0] tclass_len;
  } prefix_lens_t;

  localparam int unsigned LENS_W = $bits(prefix_lens_t);

  typedef struct packed {
    logic [PROFILE_W-1:0]    profile;
    logic                    valid;
    logic [FLOW_W-1:0] flow;
    key_t                    value;
    prefix_lens_t            lens;
  } rule_t;

  localparam int unsigned RULE_W = $bits(rule_t);
  localparam int unsigned RULE_R = secded_r(RULE_W);
  localparam int unsigned RULE_CW_W = secded_w(RULE_W);

  // overflow entry
  typedef struct packed {
    logic [PROFILE_W-1:0]    profile;
    logic                    valid;
    logic [FLOW_W-1:0] flow;
    key_t                    value;
    key_t                    mask;
  } ovf_entry_t;

  localparam int unsigned OVF_W = $bits(ovf_entry_t);
  localparam int unsigned OVF_R = secded_r(OVF_W);
  localparam int unsigned OVF_CW_W = secded_w(OVF_W);

  // an overflow write token carries codeword bits above the mask, and the lane's mask side fifo
  // holds codeword bits [KEY_W-1:0]
  localparam int unsigned OVF_TOKEN_W = OVF_CW_W - KEY_W;

  // update tokens
  typedef enum logic [2:0] {
    TOK_NODE_WR = 3'd0,
    TOK_SLOT_WR = 3'd1,
    TOK_OVF_WR  = 3'd2,
    TOK_MAP_WR  = 3'd3,
    TOK_FENCE   = 3'd4,
    TOK_READ    = 3'd5,
    TOK_FLUSH   = 3'd6
  } token_op_e;

  localparam int unsigned BATCH_LEN_W = 7;

  typedef struct packed {
    token_op_e              op;
    logic [TREE_W-1:0]      tree;
    logic [LEVEL_W-1:0]     level;
    logic [ROW_W-1:0]       row;
    logic [SLOT_W-1:0]      slot;
    logic [RULE_CW_W-1:0]   data;
    logic [CPL_TAG_W-1:0]   cpl_tag;
    logic                   last;
    logic [BATCH_LEN_W-1:0] batch_len;
  } token_t;

  localparam int unsigned TOKEN_W = $bits(token_t);

  // read token: the level selects the table, and data holds the lane and, for counters, the flow
  // until a stage of the named lane replaces it with the captured codeword
  localparam logic [LEVEL_W-1:0] READ_LEVEL_LEAF = 4'd12;
  localparam logic [LEVEL_W-1:0] READ_LEVEL_COUNTER = 4'd13;
  localparam logic [LEVEL_W-1:0] READ_LEVEL_MAP = 4'd14;
  localparam logic [LEVEL_W-1:0] READ_LEVEL_OVERFLOW = 4'd15;

  typedef struct packed {
    logic                    lane;
    logic [FLOW_W-1:0] flow;
  } read_arg_t;

  localparam int unsigned READ_ARG_W = $bits(read_arg_t);

  function automatic read_arg_t token_read_arg(token_t token);
    return read_arg_t'(token.data[READ_ARG_W-1:0]);
  endfunction

  // pipeline slot
  typedef enum logic [2:0] {
    SLOT_BUBBLE   = 3'd0,
    SLOT_KEY      = 3'd1,
    SLOT_TOKEN    = 3'd2,
    SLOT_SCRUB_RD = 3'd3,
    SLOT_SCRUB_WR = 3'd4,
    SLOT_INIT     = 3'd5
  } slot_kind_e;

  typedef struct packed {
    logic [PROFILE_W-1:0] profile;
    key_t                 key;
    logic [LEN_W-1:0]     length;
    logic [TAG_W-1:0]     tag;
    logic [STAMP_W-1:0]   stamp;
  } key_slot_t;

  localparam int unsigned KEY_SLOT_W = $bits(key_slot_t);
  localparam int unsigned PAYLOAD_W = (KEY_SLOT_W > TOKEN_W) ? KEY_SLOT_W : TOKEN_W;

  typedef struct packed {
    slot_kind_e           kind;
    logic [PAYLOAD_W-1:0] payload;
  } slot_t;

  function automatic key_slot_t slot_key(slot_t slot);
    return key_slot_t'(slot.payload[KEY_SLOT_W-1:0]);
  endfunction

  function automatic token_t slot_token(slot_t slot);
    return token_t'(slot.payload[TOKEN_W-1:0]);
  endfunction

  function automatic logic [ROW_W-1:0] slot_init_row(slot_t slot);
    return slot.payload[ROW_W-1:0];
  endfunction

  function automatic slot_t make_key_slot(key_slot_t key_slot);
    slot_t slot;
    slot.kind = SLOT_KEY;
    slot.payload = PAYLOAD_W'(key_slot);
    return slot;
  endfunction

  function automatic slot_t make_token_slot(token_t token);
    slot_t slot;
    slot.kind = SLOT_TOKEN;
    slot.payload = PAYLOAD_W'(token);
    return slot;
  endfunction

  function automatic slot_t make_init_slot(logic [ROW_W-1:0] row);
    slot_t slot;
    slot.kind = SLOT_INIT;
    slot.payload = PAYLOAD_W'(row);
    return slot;
  endfunction

  // a scrub write carries a node or rule-slot write in the token layout and lands where the token
  // would, but it is not a token: it has no stamp, no exit and no count
  function automatic logic slot_writes(slot_t slot);
    return slot.kind == SLOT_TOKEN || slot.kind == SLOT_SCRUB_WR;
  endfunction

  function automatic slot_t make_scrub_wr_slot(token_t token);
    slot_t slot;
    slot.kind = SLOT_SCRUB_WR;
    slot.payload = PAYLOAD_W'(token);
    return slot;
  endfunction

  // a token that writes a table row, which cancels any scrub correction of that row index
  function automatic logic slot_writes_row(slot_t slot, logic [ROW_W-1:0] row);
    token_t token;
    token = slot_token(slot);
    return slot.kind == SLOT_TOKEN && token.op inside {TOK_NODE_WR, TOK_SLOT_WR, TOK_OVF_WR}
        && token.row == row;
  endfunction

  // scrub read: the row index it reads in every table, and the first correctable codeword found on
  // the way with its location, filled in by the lane as the slot passes the stages
  localparam int unsigned LEAF_SLOTS_C = 8;

  typedef struct packed {
    logic                 found;
    logic [TREE_W-1:0]    tree;
    logic [LEVEL_W-1:0]   level;
    logic [SLOT_W-1:0]    slot;
    logic [RULE_CW_W-1:0] codeword;
    logic [ROW_W-1:0]     row;
  } scrub_rd_t;

  localparam int unsigned SCRUB_RD_W = $bits(scrub_rd_t);

  function automatic scrub_rd_t slot_scrub_rd(slot_t slot);
    return scrub_rd_t'(slot.payload[SCRUB_RD_W-1:0]);
  endfunction

  function automatic slot_t make_scrub_rd_slot(scrub_rd_t scrub);
    slot_t slot;
    slot.kind = SLOT_SCRUB_RD;
    slot.payload = PAYLOAD_W'(scrub);
    return slot;
  endfunction

  // check of one tree stage in a scrub read, per rule slot (bit 0 alone for a node)
  typedef struct packed {
    logic                    valid;
    logic [LEAF_SLOTS_C-1:0] single;
    logic [LEAF_SLOTS_C-1:0] uncorrectable;
    logic                    fix;
    logic [SLOT_W-1:0]       fix_slot;
    logic [RULE_CW_W-1:0]    fix_codeword;
  } scrub_check_t;

  // overflow entry check of one scrub read, reported once the entry is corrected, marked or left
  typedef struct packed {
    logic valid;
    logic single;
    logic uncorrectable;
    logic corrected;
  } ovf_check_t;

  // raw codeword of the row that a read token names, from the stage that holds it
  typedef struct packed {
    logic                 valid;
    logic [RULE_CW_W-1:0] codeword;
  } read_capture_t;

  // per-tree walk state, carried beside the lane's slot. read_here marks a read token that names
  // this lane, because a capture replaces the read argument in its data on the way.
  typedef struct packed {
    logic               read_here;
    logic               walking;
    logic               at_leaf;
    logic [ROW_W-1:0]   row;
    logic               ecc_err;
    logic [LEVEL_W-1:0] err_level;
    logic [ROW_W-1:0]   err_row;
    logic               err_uncorrectable;
  } walk_t;

  // per-tree leaf result
  typedef struct packed {
    logic                    read_here;
    logic                    hit;
    logic [FLOW_W-1:0] flow;
    logic                    conflict;
    logic                    ecc_err;
    logic [LEVEL_W-1:0]      err_level;
    logic [ROW_W-1:0]        err_row;
    logic [SLOT_W-1:0]       err_slot;
    logic                    err_uncorrectable;
  } tree_res_t;

  // result stream
  typedef enum logic [1:0] {
    RES_MISS  = 2'd0,
    RES_HIT   = 2'd1,
    RES_ERROR = 2'd2
  } res_status_e;

  typedef enum logic [3:0] {
    CAUSE_NONE     = 4'd0,
    CAUSE_ECC      = 4'd1,
    CAUSE_CONFLICT = 4'd2,
    CAUSE_OVF_ECC  = 4'd3
  } res_cause_e;

  typedef struct packed {
    logic [STAMP_W-1:0]      stamp;
    logic [TAG_W-1:0]        tag;
    logic [FLOW_W-1:0] flow;
    logic [1:0]              zero;
    res_cause_e              cause;
    res_status_e             status;
  } result_t;

  localparam int unsigned RESULT_W = $bits(result_t);

  // token exits towards the command processor
  typedef struct packed {
    token_op_e            op;
    logic [CPL_TAG_W-1:0] cpl_tag;
    logic [RULE_CW_W-1:0] data;
  } token_exit_t;

  // command ring
  localparam int unsigned CMD_BYTES = 64;
  localparam int unsigned CMD_W = CMD_BYTES * 8;
  localparam int unsigned CPL_BYTES = 16;

  typedef enum logic [7:0] {
    OP_NOP      = 8'h00,
    OP_NODE_WR  = 8'h01,
    OP_SLOT_WR  = 8'h02,
    OP_OVF_WR   = 8'h03,
    OP_OVF_MASK = 8'h04,
    OP_MAP_WR   = 8'h05,
    OP_FENCE    = 8'h06,
    OP_READ     = 8'h07,
    OP_FLUSH    = 8'h08
  } cmd_op_e;

  typedef enum logic [7:0] {
    ST_OK             = 8'h00,
    ST_BAD_OPCODE     = 8'h01,
    ST_RESERVED       = 8'h02,
    ST_BAD_TREE       = 8'h03,
    ST_BAD_LEVEL      = 8'h04,
    ST_BAD_ROW        = 8'h05,
    ST_BAD_SLOT       = 8'h06,
    ST_BAD_NODE       = 8'h07,
    ST_BAD_CHILD      = 8'h08,
    ST_BAD_PREFIX     = 8'h09,
    ST_BAD_FLOW       = 8'h0A,
    ST_BAD_INJECT     = 8'h0B,
    ST_BATCH_TOO_LONG = 8'h0C,
    ST_BATCH_ABORTED  = 8'h0D,
    ST_BAD_BATCH      = 8'h0E,
    ST_BAD_LANE       = 8'h0F,
    ST_NOT_SUPPORTED  = 8'h10,
    ST_BUS_ERROR      = 8'h11,
    ST_COUNT_ERROR    = 8'h12
  } cpl_status_e;

  // completion record handed to the completion writer. A held record waits for the next record
  // that is not held, which releases it or, with batch_abort set, turns it into BATCH_ABORTED.
  // ovf_pair marks the one record of an overflow write's two ring entries.
  typedef struct packed {
    logic [15:0] cmd_id;
    cpl_status_e status;
    logic [6:0]  opcode;
    logic [31:0] packets;
    logic [63:0] bytes;
    logic        batch_held;
    logic        batch_abort;
    logic        ovf_pair;
  } cpl_t;

  // axi4 master
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_ADDR_W = 64;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;

  localparam logic [AXI_ID_W-1:0] AXI_ID_FETCH = 4'd0;
  localparam logic [AXI_ID_W-1:0] AXI_ID_CPL = 4'd1;
  localparam logic [AXI_ID_W-1:0] AXI_ID_READ = 4'd2;
  localparam logic [AXI_ID_W-1:0] AXI_ID_EXPORT = 4'd3;

  // axi4 write channel, as the write arbiter's clients present it
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic                  lock;
    logic [3:0]            cache;
    logic [2:0]            prot;
  } axi_aw_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } axi_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } axi_b_t;

  // axi4-lite slave
  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned AXIL_DATA_W = 32;

  // register configuration towards the units
  typedef struct packed {
    logic                  enable;
    logic                  inject_en;
    logic [7:0]            token_share;
    logic [7:0]            maint_share;
    logic [31:0]           scrub_period;
    logic                  scrub_walk;
    logic [AXI_ADDR_W-1:0] cmd_base;
    logic [4:0]            cmd_size_log2;
    logic [15:0]           cmd_tail;
    logic [AXI_ADDR_W-1:0] cpl_base;
    logic [4:0]            cpl_size_log2;
    logic [15:0]           cpl_head;
    logic [31:0]           sweep_period;
    logic [31:0]           ts_prescale;
    logic [AXI_ADDR_W-1:0] exp_base;
    logic [4:0]            exp_size_log2;
    logic [15:0]           exp_head;
  } reg_cfg_t;

  // per-lane event pulses towards the counters
  typedef struct packed {
    logic key;
    logic hit;
    logic miss;
    logic error;
    logic token;
  } lane_events_t;

  // register status from the units
  typedef struct packed {
    logic                   init_done;
    logic                   cmd_idle;
    logic [15:0]            cmd_head;
    logic [15:0]            cpl_tail;
    logic [MAX_TREES_C-1:0] live_mask0;
    logic [MAX_TREES_C-1:0] live_mask1;
    logic                   cpl_written;
    logic                   cmd_rejected;
    logic                   cmd_completed;
    logic                   cpl_write_error;
    logic [15:0]            cpl_write_error_index;
    logic [15:0]            exp_tail;
    logic                   export_idle;
    logic                   record_written;
    logic                   exp_write_error;
    logic [15:0]            exp_write_error_flow;
    logic                   read_write_error;
    logic [4:0]             elog_entries;
    logic [15:0]            elog_dropped;
    logic [31:0]            elog_loc;
    logic [15:0]            elog_count;
    logic [31:0]            elog_time;
    logic [31:0]            ecc_corrected;
    logic [31:0]            ecc_uncorrected;
    logic                   elog_event;
  } reg_status_t;

  // error log location, in the layout of ELOG_LOC
  typedef enum logic [1:0] {
    ELOG_LOOKUP = 2'd0,
    ELOG_SCRUB  = 2'd1,
    ELOG_READ   = 2'd2,
    ELOG_STATS  = 2'd3
  } elog_source_e;

  typedef struct packed {
    logic [15:0]        row;
    logic               zero;
    logic [SLOT_W-1:0]  slot;
    logic [LEVEL_W-1:0] level;
    logic [TREE_W-1:0]  tree;
    logic               lane;
    logic               uncorrectable;
    elog_source_e       source;
  } elog_loc_t;

  localparam logic [LEVEL_W-1:0] ELOG_LEVEL_LEAF = 4'd12;
  localparam logic [LEVEL_W-1:0] ELOG_LEVEL_COUNTER = 4'd13;
  localparam logic [LEVEL_W-1:0] ELOG_LEVEL_OVERFLOW = 4'd15;

  // error log towards the registers: the oldest entry, the counts and the interrupt event
  typedef struct packed {
    logic [4:0]  entries;
    logic [15:0] dropped;
    elog_loc_t   loc;
    logic [15:0] count;
    logic [31:0] time_stamp;
    logic [31:0] ecc_corrected;
    logic [31:0] ecc_uncorrected;
    logic        irq_event;
  } elog_status_t;

  // a slot that leaves admission in a cycle of phase p is counted in statistics bank p. the
  // merger hands it to the statistics unit stats_delay() cycles later.
  function automatic int unsigned stats_delay(ery_cfg_t cfg);
    return lane_latency(cfg) - 3;
  endfunction

  // final counts of a flow flush, summed over both lanes
  typedef struct packed {
    logic        error;
    logic [31:0] packets;
    logic [63:0] bytes;
  } flush_counts_t;

  // one term of the export unit's sum, wide enough that eight bank counts never carry out
  localparam int unsigned EXPORT_PACKETS_W = 35;
  localparam int unsigned EXPORT_BYTES_W = 67;

  typedef struct packed {
    logic                        has;
    logic [31:0]                 stamp;
    logic                        error;
    logic [EXPORT_PACKETS_W-1:0] packets;
    logic [EXPORT_BYTES_W-1:0]   bytes;
  } export_term_t;

  // export record on its way to the ring, with its reserved ring index and phase
  typedef struct packed {
    logic [15:0]             index;
    logic                    phase;
    logic [FLOW_W-1:0] flow;
    logic                    error;
    logic [31:0]             packets;
    logic [63:0]             bytes;
    logic [31:0]             stamp;
  } export_record_t;

  // statistics operation of one slot, from the merger
  typedef struct packed {
    logic                    read;
    logic [CPL_TAG_W-1:0]    cpl_tag;
    logic                    valid;
    logic                    flush;
    logic [FLOW_W-1:0] flow;
    logic [LEN_W-1:0]        length;
  } stats_op_t;

  // counter row of one flow in one bank, also the counts that a clear returns
  typedef struct packed {
    logic        error;
    logic [31:0] last_hit;
    logic [63:0] bytes;
    logic [31:0] packets;
  } stats_counts_t;

  localparam int unsigned COUNTER_W = $bits(stats_counts_t);
  localparam int unsigned COUNTER_R = secded_r(COUNTER_W);
  localparam int unsigned COUNTER_CW_W = secded_w(COUNTER_W);

  // sweep read-and-clear of one flow in one bank
  typedef struct packed {
    logic                    bank;
    logic [FLOW_W-1:0] flow;
  } sweep_req_t;

  typedef struct packed {
    logic                    bank;
    logic [FLOW_W-1:0] flow;
    stats_counts_t           counts;
  } sweep_rsp_t;

  // read-back: a read's request from the parser, and the codeword sources other than the lane exit
  localparam int unsigned READ_TAG_W = 3;

  typedef struct packed {
    logic [CPL_TAG_W-1:0]  cpl_tag;
    logic                  lane;
    logic [TREE_W-1:0]     tree;
    logic [LEVEL_W-1:0]    level;
    logic [15:0]           row;
    logic [SLOT_W-1:0]     slot;
    logic [AXI_ADDR_W-1:0] addr;
  } read_req_t;

  typedef struct packed {
    logic [CPL_TAG_W-1:0] cpl_tag;
    logic [OVF_CW_W-1:0]  codeword;
  } ovf_read_t;

  typedef struct packed {
    logic [CPL_TAG_W-1:0]         cpl_tag;
    logic [1:0][COUNTER_CW_W-1:0] codeword;
  } counter_read_t;

endpackage
