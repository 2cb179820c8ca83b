// Tag pipeline to cost learning

interface bw_classify_if;
  import bw_pkg::*;

  // History lookup, in the cycle stage A picks a fill
  logic lookup_valid;
  line_addr_t lookup_line;

  // Classification, in the cycle the fill op leaves stage D
  logic commit_valid;
  classify_t commit;

  // Fill cost, in the cycle after commit_valid
  cost_t cost;

  modport pipe(
      output lookup_valid,
      output lookup_line,
      output commit_valid,
      output commit,
      input cost
  );
  modport cost_unit(
      input lookup_valid,
      input lookup_line,
      input commit_valid,
      input commit,
      output cost
  );
endinterface
