// SECDED code construction

package qd_secded_pkg;

  localparam int unsigned MAX_DATA_W = 256;
  localparam int unsigned MAX_CHECK_W = 10;

  typedef logic [MAX_DATA_W-1:0][MAX_CHECK_W-1:0] columns_t;

  // Count check bits: odd columns of weight three or more must cover the data
  function automatic int unsigned check_width(int unsigned data_w);
    int unsigned width;
    width = 4;
    while ((1 << (width - 1)) - width < data_w) begin
      width++;
    end
    return width;
  endfunction

  // Choose Hsiao columns, the lightest odd weights first. From a class that is only partly
  // needed, take candidates spread evenly over it so that the row loads stay balanced.
  function automatic columns_t columns(int unsigned data_w);
    int unsigned check_w;
    int unsigned filled;
    columns_t chosen;
    check_w = check_width(data_w);
    filled  = 0;
    chosen  = '0;
    for (int unsigned weight = 3; weight <= check_w && filled < data_w; weight += 2) begin
      int unsigned class_size;
      int unsigned take;
      int unsigned index;
      int unsigned picked;
      class_size = 0;
      for (int unsigned candidate = 1; candidate < (1 << check_w); candidate++) begin
        if (unsigned'($countones(candidate)) == weight) class_size++;
      end
      take   = (data_w - filled < class_size) ? data_w - filled : class_size;
      index  = 0;
      picked = 0;
      for (int unsigned candidate = 1; candidate < (1 << check_w); candidate++) begin
        if (unsigned'($countones(candidate)) == weight) begin
          if (picked < take && index == (picked * class_size) / take) begin
            chosen[filled] = MAX_CHECK_W'(candidate);
            filled++;
            picked++;
          end
          index++;
        end
      end
    end
    return chosen;
  endfunction

endpackage
