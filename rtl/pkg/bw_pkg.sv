// Basswood LLC shared definitions

package bw_pkg;

  // Slave AXI ports
  localparam int unsigned NUM_PORTS = 4;
  localparam int unsigned PORT_W = 2;
  localparam int unsigned ADDR_W = 48;
  localparam int unsigned DATA_W = 256;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned AXI_ID_W = 8;
  localparam int unsigned AXI_AWUSER_W = 9;
  localparam int unsigned AXI_ARUSER_W = 6;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_SIZE_W = 3;
  localparam int unsigned AXI_BURST_W = 2;
  localparam int unsigned AXI_RESP_W = 2;

  // Memory AXI ports
  localparam int unsigned MEM_ID_W = 6;

  // AXI encodings
  localparam logic [AXI_BURST_W-1:0] BURST_FIXED = 2'b00;
  localparam logic [AXI_BURST_W-1:0] BURST_INCR = 2'b01;
  localparam logic [AXI_BURST_W-1:0] BURST_WRAP = 2'b10;
  localparam logic [AXI_RESP_W-1:0] RESP_OKAY = 2'b00;
  localparam logic [AXI_RESP_W-1:0] RESP_SLVERR = 2'b10;

  // Lines and words
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned OFFSET_W = 6;
  localparam int unsigned LINE_W = LINE_BYTES * 8;
  localparam int unsigned LINE_ADDR_W = ADDR_W - OFFSET_W;
  localparam int unsigned WORD_W = 64;
  localparam int unsigned WORD_BYTES = WORD_W / 8;
  localparam int unsigned WORDS = LINE_W / WORD_W;
  localparam int unsigned WORD_IDX_W = 3;
  localparam int unsigned WORD_CHECK_W = 8;
  localparam int unsigned WORD_CODE_W = WORD_W + WORD_CHECK_W;
  localparam int unsigned BEATS = LINE_W / DATA_W;

  // Requesters and partitions
  localparam int unsigned NUM_CORES = 32;
  localparam int unsigned REQ_W = 5;
  localparam int unsigned NUM_REQUESTERS = 64;
  localparam int unsigned MAX_PARTS = 16;
  localparam int unsigned PART_W = 4;

  // AxUSER fields: requester in 4:0, I/O in 5, and on AW only the stash request in 8:6
  localparam int unsigned USER_IO_BIT = 5;
  localparam int unsigned USER_STASH_BIT = 6;
  localparam int unsigned USER_STASH_COST_LSB = 7;

  // Slice geometry limits
  localparam int unsigned MAX_SLICES = 8;
  localparam int unsigned SLICE_W = 3;
  localparam int unsigned MAX_WAYS = 16;
  localparam int unsigned WAY_W = 4;
  localparam int unsigned MAX_MSHRS = 64;
  localparam int unsigned MSHR_W = 6;
  localparam int unsigned WB_ENTRIES = 16;
  localparam int unsigned WB_W = 4;
  localparam int unsigned MAX_TARGETS = 4;
  localparam int unsigned TARGET_W = 2;

  // Cost learning
  localparam int unsigned CNT_W = 16;
  localparam int unsigned COST_W = 2;
  localparam int unsigned THRESH_STEP = 8;
  localparam int unsigned PERIOD_LOG2_W = 5;
  localparam int unsigned PERIOD_LOG2_MIN = 4;
  localparam int unsigned PERIOD_LOG2_MAX = 16;
  localparam int unsigned ISSUED_SUM_W = CNT_W + PERIOD_LOG2_MAX;
  localparam int unsigned HIST_LANES = 32;

  // Queue depth weighting: requests in flight at a memory port, weight and discount
  localparam int unsigned IN_FLIGHT_MAX = MAX_MSHRS + WB_ENTRIES;
  localparam int unsigned IN_FLIGHT_W = $clog2(IN_FLIGHT_MAX + 1);
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned DISCOUNT_W = IN_FLIGHT_W + WEIGHT_W;

  // Reorder buffers
  localparam int unsigned RD_ROB_ENTRIES = 128;
  localparam int unsigned WR_ROB_ENTRIES = 64;
  localparam int unsigned ROB_W = 7;
  localparam int unsigned SEQ_W = 12;

  // Register reset values
  localparam logic [CNT_W-1:0] THRESH_RESET = 16'd128;
  localparam logic [CNT_W-1:0] THRESH_LO_RESET = 16'd16;
  localparam logic [CNT_W-1:0] THRESH_HI_RESET = 16'd1024;
  localparam logic [CNT_W-1:0] BAND_LO_RESET = 16'd512;
  localparam logic [CNT_W-1:0] BAND_HI_RESET = 16'd1024;
  localparam logic [PERIOD_LOG2_W-1:0] PERIOD_LOG2_RESET = 5'd14;
  localparam logic [CNT_W-1:0] TOLERANCE_RESET = 16'd1;

  // Replacement LFSR, x^16 + x^14 + x^13 + x^11 + 1, seed added to the slice index
  localparam int unsigned LFSR_W = 16;
  localparam logic [LFSR_W-1:0] LFSR_SEED_BASE = 16'hACE1;

  // Common vector types
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [LINE_W-1:0] line_data_t;
  typedef logic [LINE_BYTES-1:0] byte_mask_t;
  typedef logic [WORDS-1:0] word_mask_t;
  typedef logic [CNT_W-1:0] count_t;
  typedef logic [COST_W-1:0] cost_t;
  typedef logic [IN_FLIGHT_W-1:0] depth_t;
  typedef logic [WEIGHT_W-1:0] weight_t;
  typedef logic [DISCOUNT_W-1:0] discount_t;

  // Policy modes
  typedef enum logic [1:0] {
    MODE_AUTO = 2'd0,
    MODE_FORCE_ON = 2'd1,
    MODE_FORCE_OFF = 2'd2
  } policy_mode_e;

  // Response tag: where a slice answer goes
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic write;
    logic [ROB_W-1:0] entry;
  } resp_tag_t;

  // Ingress to slice request
  typedef struct packed {
    logic write;
    line_addr_t line;
    byte_mask_t mask;
    line_data_t data;
    logic [REQ_W-1:0] requester;
    logic io;
    logic stash;
    cost_t stash_cost;
    logic [PART_W-1:0] part;
    count_t snapshot;
    resp_tag_t tag;
    logic [SEQ_W-1:0] seq;
  } req_t;

  // Slice to response unit answer
  typedef struct packed {
    resp_tag_t tag;
    logic err;
    line_data_t data;
  } rsp_t;

  // Burst record kept in a reorder entry
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [OFFSET_W-1:0] offset;
    logic [AXI_LEN_W-1:0] len;
    logic [AXI_SIZE_W-1:0] size;
    logic [AXI_BURST_W-1:0] burst;
    logic err;
  } rob_info_t;

  // Register block configuration
  typedef struct packed {
    weight_t qdepth_weight;
    policy_mode_e mode;
    logic thresh_load;
    count_t thresh_init;
    count_t thresh_lo;
    count_t thresh_hi;
    count_t band_lo;
    count_t band_hi;
    logic [PERIOD_LOG2_W-1:0] period_log2;
    count_t tolerance;
    logic io_high;
    logic stash_en;
    logic thresh_scope;
    logic thresh_restart;
    logic [PART_W-1:0] thresh_select;
    logic [MAX_PARTS-1:0][MAX_WAYS-1:0] way_mask;
    logic [NUM_REQUESTERS-1:0][PART_W-1:0] part_map;
  } cfg_t;

  // Slice readback
  typedef struct packed {
    depth_t in_flight;
    logic   init_done;
    logic   cs_on;
    count_t thresh;
  } slice_status_t;

  // Slice events for the counters
  typedef struct packed {
    logic hit;
    logic miss;
    logic [PART_W-1:0] access_part;
    logic stash_alloc;
    logic high_cost_fill;
    logic [PART_W-1:0] fill_part;
    logic occ_inc;
    logic [PART_W-1:0] occ_inc_part;
    logic [WAY_W:0] occ_dec_count;
    logic [PART_W-1:0] occ_dec_part;
    logic occ_drop;
    logic [PART_W-1:0] occ_drop_part;
  } slice_evt_t;

  // Set field of the error reports and the error log
  localparam int unsigned ERR_SET_W = 16;

  // Data error reports, one bit per word of a line read
  typedef struct packed {
    word_mask_t corrected;
    word_mask_t uncorrectable;
    logic [ERR_SET_W-1:0] set;
    logic [WAY_W-1:0] way;
    logic [WORD_IDX_W-1:0] word;
    logic [WORD_CHECK_W-1:0] syndrome;
  } data_err_t;

  // Tag error reports, at most one per op
  typedef struct packed {
    logic corrected;
    logic uncorrectable;
    logic dirty;
    logic [ERR_SET_W-1:0] set;
    logic [WAY_W-1:0] way;
    logic [WORD_CHECK_W-1:0] syndrome;
  } tag_err_t;

  // Write-back errors for the log
  typedef struct packed {
    logic valid;
    logic poison;
    logic resp_err;
    line_addr_t line;
  } wb_err_t;

  // Memory responses that no entry waits for, dropped and logged
  typedef struct packed {
    logic r_valid;
    logic [MEM_ID_W-1:0] r_id;
    logic b_valid;
    logic [MEM_ID_W-1:0] b_id;
  } mem_stray_t;

  // Commit record outcomes
  typedef enum logic [2:0] {
    OP_READ  = 3'd0,
    OP_WRITE = 3'd1,
    OP_FILL  = 3'd2,
    OP_MAINT = 3'd3
  } op_kind_e;

  typedef enum logic [2:0] {
    OUT_HIT = 3'd0,
    OUT_MERGE = 3'd1,
    OUT_MISS = 3'd2,
    OUT_SELF_FILL = 3'd3,
    OUT_REPLAY = 3'd4,
    OUT_FILL = 3'd5,
    OUT_MAINT = 3'd6
  } outcome_e;

  // Where a missing line comes from
  typedef enum logic [1:0] {
    SRC_MEM  = 2'd0,
    SRC_WBUF = 2'd1,
    SRC_SELF = 2'd2,
    SRC_FULL = 2'd3
  } fill_src_e;

  // How a fill treats the history table
  typedef enum logic [1:0] {
    FK_TRAIN = 2'd0,
    FK_IO = 2'd1,
    FK_LOOKUP = 2'd2,
    FK_KEEP = 2'd3
  } fill_kind_e;

  // Slice commit record, valid in the cycle an op leaves stage D
  typedef struct packed {
    op_kind_e kind;
    outcome_e outcome;
    fill_src_e src;
    logic evict;
    line_addr_t line;
    resp_tag_t tag;
    logic [SEQ_W-1:0] seq;
    logic [WAY_W-1:0] way;
    logic [MSHR_W-1:0] mshr;
    logic stash;
  } commit_t;

  // Fetch order from stage D to the data path
  typedef struct packed {
    fill_src_e src;
    logic [MSHR_W-1:0] mshr;
    line_addr_t line;
    logic [WB_W-1:0] wb_entry;
    logic [REQ_W-1:0] requester;
  } fetch_t;

  // Fill ready from the data path to stage A
  typedef struct packed {
    logic [MSHR_W-1:0] mshr;
    fill_src_e src;
    count_t now;
    depth_t depth;
    weight_t weight;
    logic err;
  } fill_t;

  // Fill classification request from stage D to cost learning
  typedef struct packed {
    fill_kind_e kind;
    line_addr_t line;
    count_t snapshot;
    count_t now;
    count_t weighted;
    logic [PART_W-1:0] part;
    logic stash;
    cost_t stash_cost;
  } classify_t;

  // Maintenance operations
  typedef enum logic [1:0] {
    MAINT_NONE = 2'd0,
    MAINT_CLEAN = 2'd1,
    MAINT_INV = 2'd2,
    MAINT_CLEAN_INV = 2'd3
  } maint_op_e;

  typedef enum logic [1:0] {
    SCOPE_RANGE = 2'd0,
    SCOPE_PART = 2'd1,
    SCOPE_ALL = 2'd2
  } maint_scope_e;

  // Which ways a set walk acts on
  typedef enum logic [1:0] {
    FILTER_ALL = 2'd0,
    FILTER_PART = 2'd1,
    FILTER_RANGE = 2'd2,
    FILTER_WAYS = 2'd3
  } maint_filter_e;

  // Operation settings, constant from start to done
  typedef struct packed {
    maint_op_e op;
    maint_filter_e filter;
    logic [PART_W-1:0] part;
    logic [MAX_WAYS-1:0] ways;
    line_addr_t first;
    line_addr_t last;
  } maint_cfg_t;

  // Way power states, as WAY_STATE shows them
  typedef enum logic [1:0] {
    WAY_OFF = 2'd0,
    WAY_WAKING = 2'd1,
    WAY_DRAINING = 2'd2,
    WAY_ON = 2'd3
  } way_power_e;

  // Way power vectors to one slice, each a registered copy in the way power controller
  typedef struct packed {
    logic [MAX_WAYS-1:0] lookup;
    logic [MAX_WAYS-1:0] eligible;
    logic [MAX_WAYS-1:0] shutdown;
  } way_power_t;

  localparam int unsigned WAKE_W = 16;
  localparam logic [WAKE_W-1:0] WAY_WAKE_RESET = 16'd64;

  // One maintenance op: a line of a range, or a set of a walk (set in the low line bits)
  typedef struct packed {
    logic set_walk;
    line_addr_t line;
  } maint_req_t;

  // Register map, byte offsets
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_BUILD = 16'h0004;
  localparam logic [15:0] REG_INIT_STATUS = 16'h0008;
  localparam logic [15:0] REG_QDEPTH_WEIGHT = 16'h000C;
  localparam logic [15:0] REG_POLICY_MODE = 16'h0010;
  localparam logic [15:0] REG_THRESH_INIT = 16'h0014;
  localparam logic [15:0] REG_THRESH_LIMITS = 16'h0018;
  localparam logic [15:0] REG_BAND = 16'h001C;
  localparam logic [15:0] REG_PERIOD = 16'h0020;
  localparam logic [15:0] REG_TOLERANCE = 16'h0024;
  localparam logic [15:0] REG_IO_COST = 16'h0028;
  localparam logic [15:0] REG_STASH_ENABLE = 16'h002C;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0030;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0034;
  localparam logic [15:0] REG_THRESH_SCOPE = 16'h0038;
  localparam logic [15:0] REG_THRESH_SELECT = 16'h003C;
  localparam logic [15:0] REG_WAY_MASK_BASE = 16'h0040;
  localparam logic [15:0] REG_PART_MAP_BASE = 16'h0080;
  localparam logic [15:0] REG_SLICE_STATUS_BASE = 16'h00C0;
  localparam logic [15:0] REG_MAINT_CMD = 16'h0100;
  localparam logic [15:0] REG_MAINT_ADDR_LO = 16'h0104;
  localparam logic [15:0] REG_MAINT_ADDR_HI = 16'h0108;
  localparam logic [15:0] REG_MAINT_END_LO = 16'h010C;
  localparam logic [15:0] REG_MAINT_END_HI = 16'h0110;
  localparam logic [15:0] REG_MAINT_STATUS = 16'h0114;
  localparam logic [15:0] REG_ERR_CORR_COUNT = 16'h0140;
  localparam logic [15:0] REG_ERR_UNCORR_COUNT = 16'h0144;
  localparam logic [15:0] REG_ERR_FIRST_LOC = 16'h0148;
  localparam logic [15:0] REG_ERR_FIRST_SYND = 16'h014C;
  localparam logic [15:0] REG_ERR_STATUS = 16'h0150;
  localparam logic [15:0] REG_WB_ERR_ADDR_LO = 16'h0154;
  localparam logic [15:0] REG_WB_ERR_ADDR_HI = 16'h0158;
  localparam logic [15:0] REG_TAG_CORR_COUNT = 16'h0160;
  localparam logic [15:0] REG_TAG_UNCORR_COUNT = 16'h0164;
  localparam logic [15:0] REG_TAG_FIRST_LOC = 16'h0168;
  localparam logic [15:0] REG_TAG_FIRST_SYND = 16'h016C;
  localparam logic [15:0] REG_TAG_ERR_STATUS = 16'h0170;
  localparam logic [15:0] REG_STRAY_COUNT = 16'h0174;
  localparam logic [15:0] REG_STRAY_FIRST = 16'h0178;
  localparam logic [15:0] REG_STRAY_STATUS = 16'h017C;
  localparam logic [15:0] REG_WAY_ENABLE = 16'h0180;
  localparam logic [15:0] REG_WAY_STATUS = 16'h0184;
  localparam logic [15:0] REG_WAY_STATE = 16'h0188;
  localparam logic [15:0] REG_WAY_POWER = 16'h018C;
  localparam logic [15:0] REG_WAY_WAKE = 16'h0190;
  localparam logic [15:0] REG_WAY_FAULT = 16'h0194;
  localparam logic [15:0] REG_PART_CNT_BASE = 16'h1000;
  localparam int unsigned PART_CNT_STRIDE = 32;
  localparam logic [15:0] REG_STASH_CNT_BASE = 16'h1200;
  localparam int unsigned STASH_CNT_STRIDE = 8;
  localparam logic [31:0] ID_VALUE = 32'h4257_4C43;

  // Functions take whole integers and use only their low bits
  /* verilator lint_off UNUSEDSIGNAL */
  // Line to home slice: (fold8(line) * slices) >> 8
  function automatic logic [SLICE_W-1:0] home_slice(line_addr_t line, int unsigned slices);
    logic [7:0] fold;
    fold = '0;
    for (int unsigned i = 0; i < LINE_ADDR_W; i += 8) begin
      fold ^= 8'(line >> i);
    end
    return SLICE_W'(((SLICE_W + 8)'(fold) * (SLICE_W + 8)'(slices)) >> 8);
  endfunction

  // Line to history index: XOR of log2(entries)-bit pieces
  function automatic logic [15:0] hist_index(line_addr_t line, int unsigned index_bits);
    logic [15:0] fold;
    logic [15:0] piece_mask;
    fold = '0;
    piece_mask = 16'((32'd1 << index_bits) - 1);
    for (int unsigned i = 0; i < LINE_ADDR_W; i += index_bits) begin
      fold ^= 16'(line >> i) & piece_mask;
    end
    return fold;
  endfunction

  // Victim search start way: (lfsr[7:0] * ways) >> 8
  function automatic logic [WAY_W-1:0] lfsr_start_way(logic [LFSR_W-1:0] lfsr, int unsigned ways);
    return WAY_W'(((WAY_W + 9)'(lfsr[7:0]) * (WAY_W + 9)'(ways)) >> 8);
  endfunction

  // SECDED check bits for a data width: Hamming bits plus overall parity
  function automatic int unsigned secded_check_w(int unsigned data_w);
    int unsigned hamming_bits;
    hamming_bits = 1;
    while ((32'd1 << hamming_bits) < data_w + hamming_bits + 1) begin
      hamming_bits++;
    end
    return hamming_bits + 1;
  endfunction

  // Check bits flipped to mark a poisoned word, read back as uncorrectable
  localparam logic [WORD_CHECK_W-1:0] POISON_FLIP = 8'h03;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [LFSR_W-1:0] lfsr_next(logic [LFSR_W-1:0] lfsr);
    return {lfsr[LFSR_W-2:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
  endfunction

  // Configuration after reset, every implemented way in every partition
  function automatic cfg_t cfg_reset_value(int unsigned ways, int unsigned parts);
    cfg_t value;
    value = '0;
    value.mode = MODE_AUTO;
    value.thresh_init = THRESH_RESET;
    value.thresh_lo = THRESH_LO_RESET;
    value.thresh_hi = THRESH_HI_RESET;
    value.band_lo = BAND_LO_RESET;
    value.band_hi = BAND_HI_RESET;
    value.period_log2 = PERIOD_LOG2_RESET;
    value.tolerance = TOLERANCE_RESET;
    value.stash_en = 1'b1;
    for (int unsigned p = 0; p < MAX_PARTS; p++) begin
      for (int unsigned w = 0; w < MAX_WAYS; w++) begin
        value.way_mask[p][w] = p < parts && w < ways;
      end
    end
    return value;
  endfunction

endpackage
