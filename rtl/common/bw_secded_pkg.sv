// SECDED code tables

package bw_secded_pkg;

  localparam int unsigned MAX_DATA_W = 512;
  localparam int unsigned MAX_CHECK_W = 11;

  typedef logic [MAX_DATA_W-1:0][MAX_CHECK_W-1:0] columns_t;

  // Hsiao code: data columns are the odd-weight check vectors of weight 3 and up, lightest first
  function automatic columns_t hsiao_columns(int unsigned data_w, int unsigned check_w);
    columns_t columns;
    int unsigned taken;
    columns = '0;
    taken   = 0;
    for (int unsigned weight = 3; weight <= check_w; weight += 2) begin
      for (int unsigned value = 0; value < (32'd1 << check_w); value++) begin
        if (taken < data_w && $countones(value) == weight) begin
          columns[taken] = MAX_CHECK_W'(value);
          taken++;
        end
      end
    end
    return columns;
  endfunction

endpackage
