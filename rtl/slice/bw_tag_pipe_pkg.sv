// Tag pipeline types

package bw_tag_pipe_pkg;
  import bw_pkg::*;

  // Replay queue size
  localparam int unsigned RQ_DEPTH = 8;
  localparam int unsigned RQ_W = $clog2(RQ_DEPTH);

  // State row entry, one per way
  localparam int unsigned STATE_W = 3 + COST_W + PART_W;

  typedef struct packed {
    logic valid;
    logic dirty;
    logic pending;
    cost_t cost;
    logic [PART_W-1:0] part;
  } way_state_t;

  // Why a replayed op waits
  typedef enum logic [1:0] {
    WAIT_LINE = 2'd0,
    WAIT_FILL = 2'd1,
    WAIT_TAG  = 2'd2
  } replay_wait_e;

  // One read target of an MSHR
  typedef struct packed {
    resp_tag_t tag;
    logic [SEQ_W-1:0] seq;
    word_mask_t words;
  } target_t;

  // Fixed fields of an MSHR, written at allocation
  typedef struct packed {
    line_addr_t line;
    logic [REQ_W-1:0] requester;
    logic io;
    count_t snapshot;
    logic [PART_W-1:0] part;
    logic [WAY_W-1:0] way;
    fill_kind_e kind;
    fill_src_e src;
    logic write;
    logic stash;
    cost_t stash_cost;
  } mshr_info_t;

  // Fill op fields gathered at arbitration
  typedef struct packed {
    logic [MSHR_W-1:0] mshr;
    fill_src_e src;
    count_t now;
    logic err;
    mshr_info_t info;
  } fill_op_t;

  // Op as it moves through the stages
  typedef struct packed {
    op_kind_e kind;
    logic set_walk;
    logic replay;
    logic [RQ_W-1:0] rq_idx;
    line_addr_t line;
    req_t req;
    fill_op_t fill;
  } op_t;

  // Decision carried from stage D to stage O
  typedef struct packed {
    outcome_e outcome;
    fill_src_e src;
    logic [WAY_W-1:0] way;
    logic [MSHR_W-1:0] mshr;
    logic mshr_alloc;
    logic evict;
    logic evict_dirty;
    logic [WB_W-1:0] wb_entry;
    logic state_we;
    logic fill_cost;
    logic data_read;
    logic data_write;
    logic fb_merge;
    logic merge_complete;
    logic answer;
    logic [MAX_TARGETS-1:0] target_valid;
    target_t [MAX_TARGETS-1:0] targets;
  } result_t;

  // Words a byte mask touches
  function automatic word_mask_t touched_words(byte_mask_t mask);
    word_mask_t words;
    for (int unsigned w = 0; w < WORDS; w++) begin
      words[w] = |mask[w*WORD_BYTES+:WORD_BYTES];
    end
    return words;
  endfunction

  // Words a byte mask covers whole
  function automatic word_mask_t whole_words(byte_mask_t mask);
    word_mask_t words;
    for (int unsigned w = 0; w < WORDS; w++) begin
      words[w] = &mask[w*WORD_BYTES+:WORD_BYTES];
    end
    return words;
  endfunction

endpackage
