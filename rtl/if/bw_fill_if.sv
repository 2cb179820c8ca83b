// Fill-ready events from the memory side to stage A

interface bw_fill_if;
  import bw_pkg::*;

  logic  valid;
  logic  ready;
  fill_t fill;

  modport src(output valid, output fill, input ready);
  modport dst(input valid, input fill, output ready);
endinterface
