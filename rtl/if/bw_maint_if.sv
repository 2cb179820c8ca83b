// Maintenance engine to one slice

interface bw_maint_if;
  import bw_pkg::*;

  // Settings of the running operation
  maint_cfg_t cfg;

  // Ops into the slice's stage A
  logic valid;
  logic ready;
  maint_req_t req;

  // Registered report of an op that left stage D with outcome maintenance
  logic done;
  logic again;
  line_addr_t done_line;

  // Write-back entries that have not received their B
  logic [WB_ENTRIES-1:0] wb_busy;

  modport engine(
      output cfg,
      output valid,
      input ready,
      output req,
      input done,
      input again,
      input done_line,
      input wb_busy
  );
  modport slice(
      input cfg,
      input valid,
      output ready,
      input req,
      output done,
      output again,
      output done_line,
      output wb_busy
  );
endinterface
