// Tag pipeline to the write-back buffer

interface bw_wb_if;
  import bw_pkg::*;

  // Admission: entries neither allocated nor waiting for B
  logic [WB_W:0] free_count;

  // Stage C match, newest entry for the line
  logic match_valid;
  line_addr_t match_line;
  logic advance;
  logic match_hit;
  logic [WB_W-1:0] match_entry;

  // Entries a miss in D may still take: not past their B, or B in the cycle before
  logic [WB_ENTRIES-1:0] findable;

  // Stage D allocation of the entry offered in alloc_entry
  logic alloc;
  logic [WB_W-1:0] alloc_entry;
  line_addr_t alloc_line;

  // Stage O victim data after correction
  logic data_valid;
  logic [WB_W-1:0] data_entry;
  line_data_t data;
  word_mask_t poison;

  modport pipe(
      input free_count,
      output match_valid,
      output match_line,
      output advance,
      input match_hit,
      input match_entry,
      input findable,
      output alloc,
      input alloc_entry,
      output alloc_line,
      output data_valid,
      output data_entry,
      output data,
      output poison
  );
  modport wbuf(
      output free_count,
      input match_valid,
      input match_line,
      input advance,
      output match_hit,
      output match_entry,
      output findable,
      input alloc,
      output alloc_entry,
      input alloc_line,
      input data_valid,
      input data_entry,
      input data,
      input poison
  );
endinterface
