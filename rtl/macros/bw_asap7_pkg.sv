// ASAP7 memory macro tables

package bw_asap7_pkg;

  // One-port fakeram macros
  localparam int unsigned RAM_KINDS = 6;
  typedef logic [2:0] ram_kind_t;
  localparam int unsigned RAM_DEPTH[RAM_KINDS] = '{2048, 256, 256, 256, 128, 64};
  localparam int unsigned RAM_WIDTH[RAM_KINDS] = '{39, 256, 32, 34, 64, 256};

  // Macro areas in square microns, rounded up from the Liberty files
  localparam int unsigned RAM_AREA[RAM_KINDS] = '{3354, 2752, 344, 366, 344, 1518};

  // Two-port fakeregfile macros, with a write mask per bit
  localparam int unsigned REGFILE_KINDS = 3;
  typedef logic [1:0] regfile_kind_t;
  localparam int unsigned REGFILE_DEPTH[REGFILE_KINDS] = '{128, 64, 32};
  localparam int unsigned REGFILE_WIDTH[REGFILE_KINDS] = '{64, 64, 46};
  localparam int unsigned REGFILE_AREA[REGFILE_KINDS] = '{276, 230, 83};

  // Kinds open to the tiling. The router leaves spacing faults at the pins of fakeregfile_128x64
  // even when it routes one macro alone, and fakeregfile_32x46 would split the state rows into
  // many small macros, so only fakeregfile_64x64 is used.
  localparam bit REGFILE_USABLE[REGFILE_KINDS] = '{1'b0, 1'b1, 1'b0};

  function automatic int unsigned ceil_div(int unsigned value, int unsigned divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  // Columns of one write group, each group on macros of its own
  function automatic int unsigned ram_columns(ram_kind_t kind, int unsigned group_w);
    return ceil_div(group_w, RAM_WIDTH[kind]);
  endfunction

  // Cheapest fakeram tiling of a DEPTH x WIDTH array written in GROUPS groups
  function automatic ram_kind_t ram_kind(int unsigned depth, int unsigned width,
                                         int unsigned groups);
    ram_kind_t best_kind;
    longint unsigned best_area;
    longint unsigned area;
    best_kind = 0;
    best_area = '1;
    for (int unsigned index = 0; index < RAM_KINDS; index++) begin
      area = longint'(ceil_div(depth, RAM_DEPTH[index])) * groups *
          ram_columns(ram_kind_t'(index), width / groups) * RAM_AREA[index];
      if (area < best_area) begin
        best_area = area;
        best_kind = ram_kind_t'(index);
      end
    end
    return best_kind;
  endfunction

  // Entries packed side by side in one regfile word
  function automatic int unsigned regfile_fold(regfile_kind_t kind, int unsigned width);
    int unsigned fold;
    fold = 1;
    while (width * fold * 2 <= REGFILE_WIDTH[kind]) begin
      fold *= 2;
    end
    return fold;
  endfunction

  function automatic int unsigned regfile_rows(regfile_kind_t kind, int unsigned depth,
                                               int unsigned width);
    return ceil_div(ceil_div(depth, regfile_fold(kind, width)), REGFILE_DEPTH[kind]);
  endfunction

  function automatic int unsigned regfile_columns(regfile_kind_t kind, int unsigned width);
    return ceil_div(width * regfile_fold(kind, width), REGFILE_WIDTH[kind]);
  endfunction

  // Cheapest fakeregfile tiling of a DEPTH x WIDTH array
  function automatic regfile_kind_t regfile_kind(int unsigned depth, int unsigned width);
    regfile_kind_t   best_kind;
    longint unsigned best_area;
    longint unsigned area;
    best_kind = 1;
    best_area = '1;
    for (int unsigned index = 0; index < REGFILE_KINDS; index++) begin
      area = longint'(regfile_rows(regfile_kind_t'(index), depth, width)) *
          regfile_columns(regfile_kind_t'(index), width) * REGFILE_AREA[index];
      if (REGFILE_USABLE[index] && area < best_area) begin
        best_area = area;
        best_kind = regfile_kind_t'(index);
      end
    end
    return best_kind;
  endfunction

endpackage
