// Fetch orders from the decision stage to the write-back buffer and memory master

interface bw_fetch_if;
  import bw_pkg::*;

  logic   valid;
  fetch_t fetch;

  modport src(output valid, output fetch);
  modport dst(input valid, input fetch);
endinterface
