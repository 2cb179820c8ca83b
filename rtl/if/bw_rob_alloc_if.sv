// Reorder entry allocation from ingress to the response unit of the same port

interface bw_rob_alloc_if;
  import bw_pkg::*;

  // Read entries
  logic rd_avail;
  logic [ROB_W-1:0] rd_entry;
  logic rd_alloc;
  rob_info_t rd_info;

  // Write entries
  logic wr_avail;
  logic [ROB_W-1:0] wr_entry;
  logic wr_alloc;
  rob_info_t wr_info;

  modport ingress(
      input rd_avail,
      input rd_entry,
      output rd_alloc,
      output rd_info,
      input wr_avail,
      input wr_entry,
      output wr_alloc,
      output wr_info
  );
  modport resp(
      output rd_avail,
      output rd_entry,
      input rd_alloc,
      input rd_info,
      output wr_avail,
      output wr_entry,
      input wr_alloc,
      input wr_info
  );
endinterface
