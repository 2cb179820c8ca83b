// Tag pipeline to fill buffers

interface bw_fb_if;
  import bw_pkg::*;

  // Stage D: a new MSHR clears its merge mask and poison
  logic alloc;
  logic [MSHR_W-1:0] alloc_idx;

  // Stage M: write bytes merge into the buffer and win over any other data
  logic merge;
  logic [MSHR_W-1:0] merge_idx;
  byte_mask_t merge_mask;
  line_data_t merge_data;
  logic merge_complete;

  // Stage E: self-fill line read from the data array, written outside the merge mask
  logic line_wr;
  logic [MSHR_W-1:0] line_idx;
  line_data_t line_data;
  word_mask_t line_poison;

  // Stage M: fill op reads its buffer
  logic [MSHR_W-1:0] rd_idx;
  line_data_t rd_data;
  byte_mask_t rd_merged;
  word_mask_t rd_poison;

  modport pipe(
      output alloc,
      output alloc_idx,
      output merge,
      output merge_idx,
      output merge_mask,
      output merge_data,
      output merge_complete,
      output line_wr,
      output line_idx,
      output line_data,
      output line_poison,
      output rd_idx,
      input rd_data,
      input rd_merged,
      input rd_poison
  );
  modport buffer(
      input alloc,
      input alloc_idx,
      input merge,
      input merge_idx,
      input merge_mask,
      input merge_data,
      input merge_complete,
      input line_wr,
      input line_idx,
      input line_data,
      input line_poison,
      input rd_idx,
      output rd_data,
      output rd_merged,
      output rd_poison
  );
endinterface
