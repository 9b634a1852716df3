// Hsiao SECDED code construction

package klt_secded_pkg;

  localparam int unsigned MAX_DATA_W = 120;
  localparam int unsigned MAX_CHECK_W = 8;

  typedef logic [MAX_DATA_W-1:0][MAX_CHECK_W-1:0] columns_t;

  function automatic int unsigned weight(logic [MAX_CHECK_W-1:0] vector);
    int unsigned count;
    count = 0;
    for (int unsigned bit_index = 0; bit_index < MAX_CHECK_W; bit_index++) begin
      count += int'(vector[bit_index]);
    end
    return count;
  endfunction

  // Data columns: odd weight of three or more, lowest weight first. Inside one
  // weight the column whose rows hold the fewest ones so far is taken next,
  // which keeps the parity trees balanced.
  function automatic columns_t hsiao_columns(int unsigned data_w, int unsigned check_w);
    columns_t columns;
    logic [(1<<MAX_CHECK_W)-1:0] used;
    int unsigned row_load[MAX_CHECK_W];
    int unsigned column_weight;
    int unsigned best_cost;
    int unsigned best_vector;
    int unsigned cost;
    logic found;

    columns = '0;
    used = '0;
    for (int unsigned row = 0; row < MAX_CHECK_W; row++) begin
      row_load[row] = 0;
    end
    column_weight = 3;

    for (int unsigned column = 0; column < data_w; column++) begin
      found = 1'b0;
      best_cost = 0;
      best_vector = 0;
      while (!found && column_weight <= check_w) begin
        for (int unsigned vector = 0; vector < (1 << check_w); vector++) begin
          if (!used[vector] && weight(MAX_CHECK_W'(vector)) == column_weight) begin
            cost = 0;
            for (int unsigned row = 0; row < check_w; row++) begin
              if (vector[row]) cost += row_load[row];
            end
            if (!found || cost < best_cost) begin
              found = 1'b1;
              best_cost = cost;
              best_vector = vector;
            end
          end
        end
        if (!found) column_weight += 2;
      end
      used[best_vector] = 1'b1;
      columns[column]   = MAX_CHECK_W'(best_vector);
      for (int unsigned row = 0; row < check_w; row++) begin
        if (best_vector[row]) row_load[row]++;
      end
    end
    return columns;
  endfunction

endpackage
