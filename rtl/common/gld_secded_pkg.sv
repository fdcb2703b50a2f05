// Column patterns of the SECDED code shared by gld_secded_enc and gld_secded_dec
package gld_secded_pkg;

  // This is a Hsiao code, so every column has odd weight. Check bit k has the column with only
  // bit k set, and data bit i takes the i-th pattern of weight three or more, lighter weights
  // first and ascending within a weight. The sum of two odd columns is even and never zero, so
  // two flips can never look like one.
  function automatic int unsigned secded_column(int unsigned check_w, int unsigned index);
    int unsigned found;
    int unsigned column;
    found  = 0;
    column = 0;
    for (int unsigned weight = 3; weight <= check_w; weight += 2) begin
      for (int unsigned pattern = 0; pattern < (32'd1 << check_w); pattern++) begin
        if ($countones(pattern) == weight) begin
          if (found == index) begin
            column = pattern;
          end
          found++;
        end
      end
    end
    return column;
  endfunction

endpackage
