// Pupuke-DPI shared definitions

package ppk_pkg;

  // Format constants are shared with the testbench, so not every one is used in RTL
  /* verilator lint_off UNUSEDPARAM */

  // Build sizes
`ifdef PPK_REDUCED
  localparam int unsigned LANES = 1;
  localparam int unsigned TRACK_ENTRIES = 32;
  localparam int unsigned CTX_CACHE_ENTRIES = 32;
  localparam int unsigned APPROX_LITS = 32;
`else
  localparam int unsigned LANES = 4;
  localparam int unsigned TRACK_ENTRIES = 128;
  localparam int unsigned CTX_CACHE_ENTRIES = 64;
  localparam int unsigned APPROX_LITS = 64;
`endif

  localparam int unsigned LANE_BYTES = 4;
`ifdef PPK_FORMAL
  localparam int unsigned RINGS = 2;
`else
  localparam int unsigned RINGS = 16;
`endif
  localparam int unsigned RING_W = $clog2(RINGS);
`ifdef PPK_FORMAL
  localparam int unsigned WINDOW = 4;
`else
  localparam int unsigned WINDOW = 8;
`endif
  localparam int unsigned SLOTS = 8;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned IRQ_LINES = 8;
  localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int unsigned LANE_QUEUE = 2;

  // Job tags: two per lane plus tags for malformed jobs
`ifdef PPK_FORMAL
  localparam int unsigned JOB_TAGS = 4;
`else
  localparam int unsigned JOB_TAGS = 16;
`endif
  localparam int unsigned TAG_W = $clog2(JOB_TAGS);

  // Stream and flow
  localparam int unsigned POS_W = 32;
  // Job ends, marks and the next expected offset lie one past a byte and reach 2^32
  localparam int unsigned MARK_W = POS_W + 1;
  localparam int unsigned FLOW_W = 20;
  localparam int unsigned EPOCH_W = 8;
  localparam int unsigned LEN_W = 17;
  localparam int unsigned MAX_JOB_BYTES = 65536;
  localparam int unsigned SEGMENTS = 4;

  // Rules
  localparam int unsigned RULE_W = 12;
  localparam int unsigned COMP_W = 4;
  localparam int unsigned MAX_COMPONENTS = 16;
  localparam int unsigned GAP_W = 12;
  localparam int unsigned HORIZON_W = 13;
  localparam int unsigned CLASSES = 16;
  localparam int unsigned CLASS_W = $clog2(CLASSES);
  localparam int unsigned ANCHOR_W = 16;
  localparam int unsigned END_LIMIT_W = ANCHOR_W + 1;
  localparam int unsigned MAX_LIT_LEN = 64;
  localparam int unsigned LIT_LEN_W = 7;
  localparam int unsigned FANOUT_MAX = 8;
  localparam int unsigned FANOUT_CNT_W = 4;
  localparam int unsigned REC_W = 16;
  localparam int unsigned BUCKETS = 16;
  localparam int unsigned BUCKET_FIRST_W = $clog2(BUCKETS + 1);
  localparam int unsigned SHIFT_DEPTH = 8;
  localparam int unsigned APPROX_MAX_LEN = 32;
  localparam int unsigned APPROX_MIN_LEN = 4;
  localparam int unsigned EVENTS_PER_CYCLE = 4;
  localparam int unsigned MAX_RULE_SPAN = 66560;

  // Stores
  localparam int unsigned WORD_W = 256;
  localparam int unsigned WORD_BYTES = WORD_W / 8;
  localparam int unsigned STORE_BANKS = 64;
  localparam int unsigned LIT_STORE_WORDS = 4096;
  localparam int unsigned LIT_ADDR_W = $clog2(LIT_STORE_WORDS);
  localparam int unsigned RULE_STORE_WORDS = 16384;
  localparam int unsigned RULE_ADDR_W = $clog2(RULE_STORE_WORDS);
  localparam int unsigned MAX_INDEX_ROWS = 2048;
  localparam int unsigned STORE_BANK_W = $clog2(STORE_BANKS);
  localparam int unsigned STORE_BLOCK_W = RULE_ADDR_W - STORE_BANK_W + 1;
  localparam int unsigned HISTORY_BYTES = 256;
  localparam int unsigned TAIL_BYTES = 64;
  localparam int unsigned REPLAY_BYTES = 32;
  localparam int unsigned INPUT_BUFFER_BEATS = 64;

  // AXI
  localparam int unsigned AXI_ADDR_W = 64;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 6;
  localparam int unsigned AXIL_ADDR_W = 16;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned CLIENT_TAG_W = 4;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // Read clients of the manager port
  localparam int unsigned RD_CLIENTS = 4;
  localparam int unsigned RD_RING = 0;
  localparam int unsigned RD_DMA = 1;
  localparam int unsigned RD_CTX = 2;
  localparam int unsigned RD_RSM = 3;

  // Write clients of the manager port
  localparam int unsigned WR_CLIENTS = 2;
  localparam int unsigned WR_CTX = 0;
  localparam int unsigned WR_RESULT = 1;

  // Manager port beats by client, bit k counted by CHAN_PERF[k]
  localparam int unsigned CHAN_COUNTERS = RD_CLIENTS + WR_CLIENTS;
  typedef struct packed {
    logic [WR_CLIENTS-1:0] wr;
    logic [RD_CLIENTS-1:0] rd;
  } ppk_chan_beat_t;

  // Register map
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_CTRL = 16'h0004;
  localparam logic [15:0] REG_STATUS = 16'h0008;
  localparam logic [15:0] REG_GENERATION = 16'h000C;
  localparam logic [15:0] REG_CTX_BASE_LO = 16'h0010;
  localparam logic [15:0] REG_CTX_BASE_HI = 16'h0014;
  localparam logic [15:0] REG_MATCH_LIMIT = 16'h0018;
  localparam logic [15:0] REG_CYCLE_BUDGET = 16'h001C;
  localparam logic [15:0] REG_RUN_AHEAD = 16'h0020;
  localparam logic [15:0] REG_CTX_CMD = 16'h0024;
  localparam logic [15:0] REG_CRING_IRQ_STATUS = 16'h0028;
  localparam logic [15:0] REG_CRING_IRQ_MASK = 16'h002C;
  localparam logic [15:0] REG_ERR_STATUS = 16'h0030;
  localparam logic [15:0] REG_ERR_MASK = 16'h0034;
  localparam logic [15:0] REG_ERR_LINE = 16'h0038;
  localparam logic [15:0] REG_ERR_ADDR_LO = 16'h003C;
  localparam logic [15:0] REG_ERR_ADDR_HI = 16'h0040;
  localparam logic [15:0] REG_PERF_BASE = 16'h0080;
  localparam int unsigned PERF_COUNTERS = 12;
  localparam logic [15:0] REG_LANE_PERF_BASE = 16'h0100;
  localparam logic [15:0] REG_CHAN_PERF_BASE = 16'h0200;

  localparam logic [15:0] REG_JRING_BASE = 16'h1000;
  localparam logic [15:0] REG_CRING_BASE = 16'h2000;
  localparam logic [15:0] REG_SLOT_BASE = 16'h3000;
  localparam logic [15:0] REG_STRIDE = 16'h0040;

  localparam logic [5:0] JR_BASE_LO = 6'h00;
  localparam logic [5:0] JR_BASE_HI = 6'h04;
  localparam logic [5:0] JR_SIZE = 6'h08;
  localparam logic [5:0] JR_TAIL = 6'h0C;
  localparam logic [5:0] JR_HEAD = 6'h10;
  localparam logic [5:0] JR_CTRL = 6'h14;
  localparam logic [5:0] JR_ERROR = 6'h18;

  localparam logic [5:0] CR_BASE_LO = 6'h00;
  localparam logic [5:0] CR_BASE_HI = 6'h04;
  localparam logic [5:0] CR_SIZE = 6'h08;
  localparam logic [5:0] CR_HEAD = 6'h0C;
  localparam logic [5:0] CR_TAIL = 6'h10;
  localparam logic [5:0] CR_CTRL = 6'h14;

  localparam logic [5:0] SL_STATE = 6'h00;
  localparam logic [5:0] SL_COUNT = 6'h04;
  localparam logic [5:0] SL_IMAGE_LO = 6'h08;
  localparam logic [5:0] SL_IMAGE_HI = 6'h0C;
  localparam logic [5:0] SL_IMAGE_LEN = 6'h10;
  localparam logic [5:0] SL_LIT_REGION = 6'h14;
  localparam logic [5:0] SL_RULE_REGION = 6'h18;
  localparam logic [5:0] SL_CMD = 6'h1C;
  localparam logic [5:0] SL_ERROR = 6'h20;

  localparam logic [31:0] ENGINE_ID = 32'h5050_4B01;
  localparam logic [31:0] IMAGE_MAGIC = 32'h494B_5050;
  localparam int unsigned RING_SIZE_LOG2_MAX = 16;
  localparam logic [31:0] RUN_AHEAD_RESET = 32'd1536;

  // Performance counter indices
  typedef enum logic [3:0] {
    PERF_CYCLES = 4'd0,
    PERF_JOBS = 4'd1,
    PERF_BYTES = 4'd2,
    PERF_CANDIDATES = 4'd3,
    PERF_CONFIRMS = 4'd4,
    PERF_EVENTS = 4'd5,
    PERF_MATCHES = 4'd6,
    PERF_CTX_HITS = 4'd7,
    PERF_CTX_MISSES = 4'd8,
    PERF_LANE_STALLS = 4'd9,
    PERF_MALFORMED = 4'd10,
    PERF_SWITCH_MAX = 4'd11
  } ppk_perf_e;

  // Lane states counted by LANE_PERF
  localparam int unsigned LANE_STATES = 9;
  typedef enum logic [3:0] {
    LANE_SCAN = 4'd0,
    LANE_REPLAY = 4'd1,
    LANE_IDLE = 4'd2,
    LANE_PAYLOAD = 4'd3,
    LANE_CONTEXT = 4'd4,
    LANE_BANK = 4'd5,
    LANE_END = 4'd6,
    LANE_VERIFIER = 4'd7,
    LANE_TRACKER = 4'd8
  } ppk_lane_state_e;

  // Slot states and commands
  typedef enum logic [1:0] {
    SLOT_FREE = 2'd0,
    SLOT_LOADING = 2'd1,
    SLOT_ACTIVE = 2'd2,
    SLOT_DRAINING = 2'd3
  } ppk_slot_state_e;

  typedef enum logic [1:0] {
    SLOT_CMD_NONE = 2'd0,
    SLOT_CMD_LOAD = 2'd1,
    SLOT_CMD_RETIRE = 2'd2
  } ppk_slot_cmd_e;

  typedef enum logic [3:0] {
    LOAD_OK = 4'd0,
    LOAD_BUSY = 4'd1,
    LOAD_READ_ERROR = 4'd2,
    LOAD_BAD_MAGIC = 4'd3,
    LOAD_BAD_LENGTH = 4'd4,
    LOAD_REGION_FIT = 4'd5,
    LOAD_REGION_OVERLAP = 4'd6,
    LOAD_BAD_COUNT = 4'd7
  } ppk_load_error_e;

  typedef enum logic [1:0] {
    CTX_CMD_NONE = 2'd0,
    CTX_CMD_FLUSH = 2'd1,
    CTX_CMD_INVALIDATE = 2'd2
  } ppk_ctx_cmd_e;

  // Descriptor check reasons
  typedef enum logic [3:0] {
    REASON_NONE = 4'd0,
    REASON_LENGTH = 4'd1,
    REASON_SEGMENTS = 4'd2,
    REASON_SLOT = 4'd3,
    REASON_EPOCH = 4'd4,
    REASON_OFFSET = 4'd5,
    REASON_FLOW = 4'd6
  } ppk_reason_e;

  // Completion status flags
  localparam int unsigned STATUS_W = 16;
  localparam int unsigned ST_MALFORMED = 0;
  localparam int unsigned ST_DMA_ERROR = 1;
  localparam int unsigned ST_GAP = 2;
  localparam int unsigned ST_OVERLAP = 3;
  localparam int unsigned ST_OVERLAP_MISMATCH = 4;
  localparam int unsigned ST_STATE_RESET = 5;
  localparam int unsigned ST_RETRIGGER = 6;
  localparam int unsigned ST_OVERFLOW = 7;
  localparam int unsigned ST_MATCH_LIMIT = 8;
  localparam int unsigned ST_BUDGET = 9;
  localparam int unsigned ST_CTX_ERROR = 10;
  localparam int unsigned ST_STATE_LOSS = 11;
  localparam int unsigned ST_RESULT_ERROR = 12;
  localparam logic [STATUS_W-1:0] STATUS_CLEAN_MASK = ~(STATUS_W'(1) << ST_OVERLAP);

  // Error status register bits
  localparam int unsigned ERR_DESC_READ = 0;
  localparam int unsigned ERR_CPL_WRITE = 1;
  localparam int unsigned ERR_RESULT_WRITE = 2;
  localparam int unsigned ERR_CTX_READ = 3;
  localparam int unsigned ERR_CTX_WRITE = 4;
  localparam int unsigned ERR_SLOT_LOAD = 5;
  localparam int unsigned ERR_BITS = 6;

  // Descriptor, 64 bytes in memory
  typedef struct packed {
    logic [15:0] len;
    logic [47:0] addr;
  } ppk_seg_t;

  localparam int unsigned DESC_FLAG_FLOW_START = 0;
  localparam int unsigned DESC_FLAG_FLOW_END = 1;

  typedef struct packed {
    ppk_seg_t [SEGMENTS-1:0] seg;
    logic [63:0] result_addr;
    logic [31:0] result_capacity;
    logic [31:0] stream_offset;
    logic [7:0] reserved;
    logic [7:0] flags;
    logic [7:0] epoch;
    logic [7:0] slot;
    logic [31:0] flow_id;
    logic [63:0] cookie;
  } ppk_desc_t;

  // Completion record, 32 bytes in memory
  typedef struct packed {
    logic [6:0] reserved;
    logic phase;
    logic [7:0] reason;
    logic [15:0] overlap_mismatch;
    logic [31:0] bytes_scanned;
    logic [31:0] written;
    logic [31:0] match_count;
    logic [15:0] reserved_status;
    logic [STATUS_W-1:0] status;
    logic [31:0] flow_id;
    logic [63:0] cookie;
  } ppk_cpl_t;

  // Match result record, 8 bytes in memory
  typedef struct packed {
    logic [15:0] reserved;
    logic [15:0] rule;
    logic [31:0] end_offset;
  } ppk_result_rec_t;

  // Flow context, 1 KiB in memory as 32 beats
  localparam int unsigned CTX_BEATS = 32;
  localparam int unsigned CTX_BEAT_W = $clog2(CTX_BEATS);
  localparam int unsigned CTX_HDR_BEAT = 0;
  localparam int unsigned CTX_TAIL_BEAT = 1;
  localparam int unsigned CTX_FAIL_BEAT = 3;
  localparam int unsigned CTX_ENTRY_BEAT = 7;
  localparam int unsigned CTX_MAX_ENTRIES = CTX_BEATS - CTX_ENTRY_BEAT;

  // Tail bytes that a lane job start replays through the prefilter. The approximate matcher
  // replays what its bank needs into a second state set on a port of its own.
  localparam int unsigned LANE_REPLAY_BYTES = 12;

  typedef struct packed {
    logic [TAG_W-1:0]           tag;
    logic                       bank;
    logic [LANE_BYTES-1:0]      byte_valid;
    logic [LANE_BYTES-1:0][7:0] bytes;
    logic [LANE_BYTES-1:0][7:0] folded;
    logic                       first;
    logic                       last;
  } ppk_approx_replay_t;

  // Context fill: the first burst (header, tail, class failures) is read on a client tag of
  // its own, which the manager grants ahead of every other read
  localparam int unsigned CTX_FILL_SLOTS = 4;
  localparam int unsigned CTX_BURST_BEATS = 8;
  localparam logic [CLIENT_TAG_W-1:0] CTX_TAG_FIRST = CLIENT_TAG_W'(4);

  typedef struct packed {
    logic [87:0] reserved;
    logic [7:0] tail_len;
    logic [31:0] flow_id;
    logic [31:0] loss_offset;
    logic [31:0] next_offset;
    logic [31:0] generation;
    logic [7:0] entry_count;
    logic [7:0] epoch;
    logic [4:0] reserved_slot;
    logic [2:0] slot;
    logic [4:0] reserved_flags;
    logic next_offset_top;
    logic loss_valid;
    logic valid;
  } ppk_ctx_hdr_t;

  // Index length classes: 2 bytes, 3 bytes, 4 to 7 bytes, 8 bytes or more
  localparam int unsigned LEN_CLASSES = 4;
  localparam int unsigned LEN_CLASS_W = 2;
  localparam int unsigned LEN_CLASS_2 = 0;
  localparam int unsigned LEN_CLASS_3 = 1;
  localparam int unsigned LEN_CLASS_MID = 2;
  localparam int unsigned LEN_CLASS_LONG = 3;
  localparam int unsigned FP_W = 24;
  localparam int unsigned FP_BYTES = 8;
  localparam int unsigned INDEX_ROWS_LOG2_MAX = 11;
  localparam int unsigned IMAGE_VERSION = 4;

  // Index layout of one length class, as the image header carries it
  typedef struct packed {
    logic present;
    logic [1:0] reserved;
    logic [5:0] first_column;
    logic [2:0] columns_log2;
    logic [3:0] rows_log2;
  } ppk_index_class_hdr_t;

  // Ruleset image header, first 32 bytes of an image
  typedef struct packed {
    ppk_index_class_hdr_t [LEN_CLASSES-1:0] index_class;
    logic [15:0] rule_words;
    logic [15:0] lit_words;
    logic reserved;
    // First bucket of length classes 1 to 3, class c at index c - 1
    logic [LEN_CLASSES-2:0][BUCKET_FIRST_W-1:0] first_bucket;
    logic [15:0] approx_count;
    logic [15:0] rule_count;
    logic [15:0] literal_count;
    logic [31:0] key;
    logic [31:0] version;
    logic [31:0] magic;
  } ppk_image_hdr_t;

  localparam int unsigned IMG_DECODE_BEATS = 64;
  localparam int unsigned IMG_PREFILTER_BEATS = 128;
  localparam int unsigned IMG_APPROX_BEATS_PER_LIT = 2;

  // Byte decoder entry, 64 bits
  typedef struct packed {
    logic [11:0] reserved_hi;
    logic [FANOUT_CNT_W-1:0] fanout_cnt;
    logic [REC_W-1:0] fanout_rec;
    logic [6:0] reserved_lo;
    logic one_byte;
    logic [7:0] folded;
    logic [CLASSES-1:0] classes;
  } ppk_decode_entry_t;

  // Approximate literal, second beat of its two
  typedef struct packed {
    logic [219:0] reserved;
    logic [FANOUT_CNT_W-1:0] fanout_cnt;
    logic [REC_W-1:0] fanout_rec;
    logic [8:0] reserved_lo;
    logic nocase;
    logic [5:0] len_m1;
  } ppk_approx_info_t;

  // Literal index entry, four per index row; length field zero marks an empty entry
  typedef struct packed {
    logic [2:0] fanout_cnt_m1;
    logic [14:0] fanout_rec;
    logic [13:0] granule;
    logic [23:0] tail;
    logic nocase;
    logic [5:0] len_m1;
    logic more;
  } ppk_index_entry_t;

  localparam int unsigned INDEX_ENTRIES_PER_ROW = 4;
  localparam int unsigned GRANULE_BYTES = 8;

  // Component record, two per rule store word
  typedef enum logic [1:0] {
    FORM_COUNTER = 2'd0,
    FORM_BITMAP = 2'd1,
    FORM_INTERVAL = 2'd2
  } ppk_form_e;

  typedef struct packed {
    logic reserved_top;
    logic [GAP_W-1:0] gap_span_out;
    logic [GAP_W-1:0] gap_min_out;
    logic class_en_out;
    logic [CLASS_W-1:0] class_out;
    logic [END_LIMIT_W-1:0] end_limit;
    logic [ANCHOR_W-1:0] offset_start;
    logic [HORIZON_W-1:0] horizon_out;
    ppk_form_e form_out;
    logic class_en_in;
    logic [CLASS_W-1:0] class_in;
    logic [GAP_W-1:0] gap_max_in;
    logic [GAP_W-1:0] gap_min_in;
    ppk_form_e form_in;
    logic [1:0] reserved_flags;
    logic last;
    logic [COMP_W-1:0] comp;
    logic [RULE_W-1:0] rule;
  } ppk_comp_rec_t;

  // Internal: manager port clients
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0] len;
    logic [CLIENT_TAG_W-1:0] tag;
  } ppk_rd_req_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [1:0] resp;
    logic last;
    logic [CLIENT_TAG_W-1:0] tag;
  } ppk_rd_resp_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0] len;
    logic [CLIENT_TAG_W-1:0] tag;
  } ppk_wr_req_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic last;
  } ppk_wr_data_t;

  typedef struct packed {
    logic [1:0] resp;
    logic [CLIENT_TAG_W-1:0] tag;
  } ppk_wr_resp_t;

  // Internal: configuration from the register block
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] base;
    logic [4:0] size_log2;
    logic [15:0] head;
    logic [2:0] irq_line;
    logic [7:0] coalesce_count;
    logic [15:0] coalesce_cycles;
  } ppk_cring_cfg_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] base;
    logic [4:0] size_log2;
    logic [15:0] tail;
    logic enable;
    logic [7:0] weight;
    logic clear;
    logic resume;
  } ppk_jring_cfg_t;

  typedef struct packed {
    logic [15:0] head;
    logic stopped;
  } ppk_jring_status_t;

  typedef struct packed {
    logic phase;
    logic [15:0] tail;
  } ppk_cring_status_t;

  typedef struct packed {
    logic stop;
    logic enabled;
    logic [31:0] generation;
    logic [AXI_ADDR_W-1:0] ctx_base;
    logic [31:0] match_limit;
    logic [31:0] cycle_budget;
    logic [31:0] run_ahead;
  } ppk_cfg_t;

  typedef struct packed {
    logic valid;
    ppk_slot_cmd_e cmd;
    logic [SLOT_W-1:0] slot;
    logic [AXI_ADDR_W-1:0] image_addr;
    logic [31:0] image_len;
    logic [31:0] lit_region;
    logic [31:0] rule_region;
  } ppk_slot_cmd_t;

  typedef struct packed {
    ppk_slot_state_e state;
    logic [EPOCH_W-1:0] epoch;
    logic [31:0] count;
    ppk_load_error_e error;
  } ppk_slot_status_t;

  typedef struct packed {
    logic valid;
    ppk_ctx_cmd_e cmd;
    logic [FLOW_W-1:0] flow_id;
  } ppk_ctx_cmd_t;

  // Internal: index layout and prefilter buckets of one length class in a slot
  typedef struct packed {
    logic present;
    logic [BUCKETS-1:0] buckets;
    logic [5:0] first_column;
    logic [2:0] columns_log2;
    logic [3:0] rows_log2;
  } ppk_index_class_t;

  // Internal: per-slot store layout from the ruleset manager
  typedef struct packed {
    logic active;
    logic [31:0] key;
    logic [LIT_ADDR_W-1:0] lit_base;
    logic [RULE_ADDR_W-1:0] rule_base;
    ppk_index_class_t [LEN_CLASSES-1:0] index_class;
  } ppk_slot_layout_t;

  typedef struct packed {
    logic valid;
    logic [SLOT_W-1:0] slot;
  } ppk_slot_ref_t;

  // Internal: a dispatched job
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [LANE_W-1:0] lane;
    logic malformed;
    ppk_reason_e reason;
    logic [RING_W-1:0] ring;
    logic [63:0] cookie;
    logic [FLOW_W-1:0] flow_id;
    logic [SLOT_W-1:0] slot;
    logic [EPOCH_W-1:0] epoch;
    logic flow_start;
    logic flow_end;
    logic [POS_W-1:0] stream_offset;
    logic [LEN_W-1:0] length;
    ppk_seg_t [SEGMENTS-1:0] seg;
    logic [63:0] result_addr;
    logic [31:0] result_capacity;
  } ppk_job_t;

  // Internal: payload beat from the DMA to a lane
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [AXI_DATA_W-1:0] data;
    logic [4:0] first;
    logic [5:0] count;
    logic last;
    logic error;
  } ppk_payload_t;

  // Internal: context beat between the cache and a lane
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [CTX_BEAT_W-1:0] index;
    logic [WORD_W-1:0] data;
    logic last;
    logic error;
  } ppk_ctx_beat_t;

  typedef enum logic [1:0] {
    SAVE_WRITE = 2'd0,
    SAVE_DISCARD = 2'd1,
    SAVE_DROP = 2'd2
  } ppk_save_kind_e;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [FLOW_W-1:0] flow_id;
    ppk_save_kind_e kind;
  } ppk_save_req_t;

  // Internal: lane work item for the verifier, in position order
  typedef enum logic [1:0] {
    CAND_PREFILTER = 2'd0,
    CAND_ONE_BYTE = 2'd1,
    CAND_APPROX = 2'd2
  } ppk_cand_kind_e;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [SLOT_W-1:0] slot;
    logic [POS_W-1:0] pos;
    ppk_cand_kind_e kind;
    logic [BUCKETS-1:0] buckets;
    logic [REC_W-1:0] fanout_rec;
    logic [FANOUT_CNT_W-1:0] fanout_cnt;
    logic [LIT_LEN_W-1:0] lit_len;
    logic [2:0] len_mask;
  } ppk_cand_t;

  // Internal: component event for a lane's tracker
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [POS_W-1:0] end_pos;
    logic [LIT_LEN_W-1:0] lit_len;
    logic [2:0] len_mask;
    ppk_comp_rec_t rec;
  } ppk_event_t;

  // Internal: byte classes of four positions for a lane's tracker
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [POS_W-1:0] pos;
    logic [LANE_BYTES-1:0] valid;
    logic [LANE_BYTES-1:0][CLASSES-1:0] classes;
    logic last;
  } ppk_class_beat_t;

  // Internal: progress mark, every item of the job below pos has been sent
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [MARK_W-1:0] pos;
  } ppk_watermark_t;

  // Internal: job start for a lane's tracker
  typedef enum logic [1:0] {
    TRACK_KEEP = 2'd0,
    TRACK_CLEAR = 2'd1
  } ppk_track_start_e;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [SLOT_W-1:0] slot;
    logic [MARK_W-1:0] start_pos;
    ppk_track_start_e start;
  } ppk_track_job_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [STATUS_W-1:0] status;
  } ppk_track_done_t;

  // Internal: slots held in a lane's two table banks
  typedef struct packed {
    logic [1:0] valid;
    logic [1:0][SLOT_W-1:0] slot;
  } ppk_lane_banks_t;

  // Internal: rule match from a lane's tracker
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [RULE_W-1:0] rule;
    logic [POS_W-1:0] end_pos;
  } ppk_match_t;

  // Internal: rule matches of one tracker group, all of one job and one end position
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [POS_W-1:0] end_pos;
    logic [EVENTS_PER_CYCLE-1:0] valid;
    logic [EVENTS_PER_CYCLE-1:0][RULE_W-1:0] rule;
  } ppk_match_group_t;

  // Internal: end of a lane job for the result writer
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [STATUS_W-1:0] status;
    logic [31:0] bytes_scanned;
    logic [15:0] overlap_mismatch;
  } ppk_lane_done_t;

  // Internal: store and table writes from the ruleset manager
  typedef enum logic [1:0] {
    STORE_LIT = 2'd0,
    STORE_RULE = 2'd1
  } ppk_store_e;

  typedef struct packed {
    ppk_store_e store;
    logic [RULE_ADDR_W-1:0] addr;
    logic [WORD_W-1:0] data;
  } ppk_store_wr_t;

  typedef enum logic [1:0] {
    TABLE_DECODE = 2'd0,
    TABLE_PREFILTER = 2'd1,
    TABLE_APPROX = 2'd2
  } ppk_table_e;

  typedef struct packed {
    logic bank;
    ppk_table_e table_id;
    logic [7:0] addr;
    logic [WORD_W-1:0] data;
    logic last;
  } ppk_table_wr_t;

  typedef struct packed {
    logic bank;
    logic [SLOT_W-1:0] slot;
  } ppk_fill_req_t;

  // Internal: verifier lane sizes
  localparam int unsigned VERIFY_WINDOWS = 12;
  localparam int unsigned VERIFY_WINDOW_W = $clog2(VERIFY_WINDOWS);
  localparam int unsigned INDEX_REQS = 2 * LEN_CLASSES;
  localparam int unsigned INDEX_HITS = INDEX_REQS * INDEX_ENTRIES_PER_ROW;
  localparam int unsigned INDEX_HIT_W = $clog2(INDEX_HITS + 1);
  localparam int unsigned FP_COUNT = FP_BYTES - 3;
  localparam int unsigned ITEM_LITERALS = 6;
  localparam int unsigned ITEM_WORDS = 4;
  localparam int unsigned ITEM_WORD_W = $clog2(ITEM_WORDS);
  localparam int unsigned LITERAL_WORDS = 3;
  localparam int unsigned FANOUT_WORDS = 6;

  // Internal: index layout of one length class, in the form the hash stage uses
  typedef struct packed {
    logic present;
    logic [BUCKETS-1:0] buckets;
    logic [INDEX_ROWS_LOG2_MAX-1:0] row_mask;
    logic [STORE_BANK_W-1:0] column_mask;
    logic [STORE_BANK_W-1:0] line_shift;
    logic [LIT_ADDR_W-1:0] column_base;
  } ppk_verify_class_t;

  // Internal: verifier item fields kept from the hash stage to the compare
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [POS_W-1:0] pos;
    logic prefilter;
    logic [VERIFY_WINDOW_W-1:0] window;
    logic [LIT_ADDR_W-1:0] lit_base;
    logic [RULE_ADDR_W-1:0] rule_base;
  } ppk_verify_head_t;

  // Internal: a candidate on its way through the index read
  typedef struct packed {
    ppk_verify_head_t head;
    logic [REC_W-1:0] fanout_rec;
    logic [FANOUT_CNT_W-1:0] fanout_cnt;
    logic [LIT_LEN_W-1:0] lit_len;
    logic [2:0] len_mask;
    logic [LEN_CLASSES-1:0] fired;
    logic [2:0][7:0] raw;
    logic [2:0][7:0] folded;
    logic [FP_COUNT-1:0][FP_W-1:0] fp;
  } ppk_verify_lookup_t;

  // Internal: a literal of an item, with its words as region words
  typedef struct packed {
    logic direct;
    logic lookup;
    logic last;
    logic nocase;
    logic long_literal;
    logic [1:0] offset;
    logic [LIT_ADDR_W-1:0] word;
    logic [1:0] span;
    logic [LIT_LEN_W-1:0] lit_len;
    logic [2:0] len_mask;
    logic [REC_W-1:0] rec;
    logic [FANOUT_CNT_W-1:0] cnt;
  } ppk_verify_hit_t;

  typedef struct packed {
    ppk_verify_head_t head;
    logic [ITEM_LITERALS-1:0] present;
    ppk_verify_hit_t [ITEM_LITERALS-1:0] hit;
  } ppk_verify_hits_t;

  // Internal: a literal of an item, with its words as places of the item's word reads
  typedef struct packed {
    logic direct;
    logic lookup;
    logic last;
    logic nocase;
    logic long_literal;
    logic [1:0] offset;
    logic [LITERAL_WORDS-1:0][ITEM_WORD_W-1:0] word_place;
    logic [LIT_LEN_W-1:0] lit_len;
    logic [2:0] len_mask;
    logic [REC_W-1:0] rec;
    logic [FANOUT_CNT_W-1:0] cnt;
  } ppk_verify_lit_t;

  typedef struct packed {
    ppk_verify_head_t head;
    logic [ITEM_LITERALS-1:0] present;
    ppk_verify_lit_t [ITEM_LITERALS-1:0] literal;
  } ppk_verify_item_t;

  // Internal: one literal at the compare, with its bytes lined up with the history window
  typedef struct packed {
    ppk_verify_head_t head;
    ppk_verify_lit_t literal;
    logic [TAIL_BYTES*8-1:0] bytes;
  } ppk_verify_pick_t;

  // Index hash, shared by the verifier and the image builder
  function automatic logic [11:0] index_hash(input logic [31:0] value, input logic [1:0] len_class,
                                            input logic [31:0] key);
    logic [31:0] mixed;
    mixed = value ^ key ^ {len_class, 30'd0};
    return mixed[11:0] ^ mixed[23:12] ^ {4'd0, mixed[31:24]} ^ {mixed[7:0], 4'd0};
  endfunction

  // Store bank of a word address
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [STORE_BANK_W-1:0] store_bank(input logic [RULE_ADDR_W-1:0] addr);
    return addr[STORE_BANK_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Four-bit substitution of the byte mix
  function automatic logic [3:0] store_bank_sbox(input logic [3:0] value);
    logic [3:0] result;
    unique case (value)
      4'h0: result = 4'hC;
      4'h1: result = 4'h5;
      4'h2: result = 4'h6;
      4'h3: result = 4'hB;
      4'h4: result = 4'h9;
      4'h5: result = 4'h0;
      4'h6: result = 4'hA;
      4'h7: result = 4'hD;
      4'h8: result = 4'h3;
      4'h9: result = 4'hE;
      4'hA: result = 4'hF;
      4'hB: result = 4'h8;
      4'hC: result = 4'h4;
      4'hD: result = 4'h7;
      4'hE: result = 4'h1;
      default: result = 4'h2;
    endcase
    return result;
  endfunction

  // Keyed mix of the folded byte at distance back from the position, 0 to 7
  function automatic logic [7:0] index_byte_mix(input logic [7:0] value, input logic [2:0] back,
                                                input logic [31:0] key);
    logic [7:0] keyed;
    keyed = value ^ key[8*back[1:0]+:8] ^ (back[2] ? 8'h9E : 8'h00);
    return {store_bank_sbox(keyed[7:4]), store_bank_sbox(keyed[3:0])};
  endfunction

  // Multiply by 0x02 in GF(2^8) modulo 0x11D
  function automatic logic [7:0] gf_double(input logic [7:0] value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1D : 8'h00);
  endfunction

  // Fingerprint term of one mixed byte at distance back: {s, a*s, a*a*s} with a = 0x02^back
  function automatic logic [FP_W-1:0] index_fp_term(input logic [7:0] mixed, input logic [2:0] back);
    logic [7:0] single;
    logic [7:0] square;
    single = mixed;
    for (int step = 0; step < 7; step++) begin
      if (step < int'(back)) single = gf_double(single);
    end
    square = single;
    for (int step = 0; step < 7; step++) begin
      if (step < int'(back)) square = gf_double(square);
    end
    return {mixed, single, square};
  endfunction

  // Fingerprint of the last count folded bytes (4 to 8) from their accumulated terms
  // Only the low three key bytes enter the fingerprint
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [FP_W-1:0] index_fp_finish(input logic [FP_W-1:0] terms,
                                                      input logic [3:0] count,
                                                      input logic [31:0] key);
    logic [2*FP_W-1:0] doubled;
    logic [FP_W-1:0] rotated;
    logic [FP_W-1:0] substituted;
    doubled = {key[FP_W-1:0], key[FP_W-1:0]};
    rotated = doubled[2*FP_W-1-int'(count)-:FP_W];
    rotated = terms ^ rotated;
    for (int nibble = 0; nibble < FP_W / 4; nibble++) begin
      substituted[4*nibble+:4] = store_bank_sbox(rotated[4*nibble+:4]);
    end
    return substituted ^ {substituted[FP_W-8:0], substituted[FP_W-1-:7]}
        ^ {substituted[FP_W-14:0], substituted[FP_W-1-:13]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Hash value of the long class: the last four folded bytes, keyed in its upper bytes by the
  // mixed bytes four to seven back
  function automatic logic [31:0] index_long_value(input logic [31:0] last_four,
                                                   input logic [3:0][7:0] mixed_upper);
    return last_four ^ mixed_upper;
  endfunction

  // Prefilter mask index from a folded byte pair
  function automatic logic [7:0] pair_hash(input logic [7:0] previous, input logic [7:0] current);
    return current ^ {previous[4:0], previous[7:5]};
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
