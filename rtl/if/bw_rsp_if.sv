// Slice to response unit answer channel

interface bw_rsp_if;
  import bw_pkg::*;

  logic valid;
  logic ready;
  rsp_t rsp;

  modport src(output valid, output rsp, input ready);
  modport dst(input valid, input rsp, output ready);
endinterface
