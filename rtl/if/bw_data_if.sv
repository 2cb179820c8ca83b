// Tag pipeline to data array

interface bw_data_if;
  import bw_pkg::*;

  // Stage M access, at most one per cycle
  logic req;
  logic write;
  logic [15:0] set;
  logic [WAY_W-1:0] way;
  word_mask_t word_en;
  line_data_t wdata;
  word_mask_t wpoison;

  // Stage E codewords of the read issued in the previous stage M, held until the next read
  logic [WORDS-1:0][WORD_CODE_W-1:0] rcode;

  modport pipe(
      output req,
      output write,
      output set,
      output way,
      output word_en,
      output wdata,
      output wpoison,
      input rcode
  );
  modport array(
      input req,
      input write,
      input set,
      input way,
      input word_en,
      input wdata,
      input wpoison,
      output rcode
  );
endinterface
