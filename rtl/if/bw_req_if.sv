// Ingress to slice request channel

interface bw_req_if;
  import bw_pkg::*;

  logic valid;
  logic ready;
  logic [SLICE_W-1:0] slice;
  req_t req;

  modport src(output valid, output slice, output req, input ready);
  modport dst(input valid, input slice, input req, output ready);
endinterface
