// Memory side writes into the fill buffers

interface bw_fb_wr_if;
  import bw_pkg::*;

  // Memory read beat, or a whole line copied from the write-back buffer
  logic valid;
  logic [MSHR_W-1:0] idx;
  fill_src_e source;
  byte_mask_t mask;
  line_data_t data;
  word_mask_t poison;
  logic last;
  count_t now;
  depth_t depth;
  weight_t weight;
  logic err;

  modport src(
      output valid,
      output idx,
      output source,
      output mask,
      output data,
      output poison,
      output last,
      output now,
      output depth,
      output weight,
      output err
  );
  modport buffer(
      input valid,
      input idx,
      input source,
      input mask,
      input data,
      input poison,
      input last,
      input now,
      input depth,
      input weight,
      input err
  );
endinterface
