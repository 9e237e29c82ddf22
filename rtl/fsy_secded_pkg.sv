// Hsiao SECDED code construction

package fsy_secded_pkg;

  localparam int unsigned MAX_DATA_W = 128;
  localparam int unsigned MAX_CHECK_W = 9;
  localparam int unsigned MAX_VALUES = 2 ** MAX_CHECK_W;

  typedef logic [MAX_DATA_W-1:0][MAX_CHECK_W-1:0] columns_t;

  // Return the fewest check bits whose odd-weight columns of weight 3 or more cover the data
  function automatic int unsigned check_width(input int unsigned data_w);
    int unsigned width;
    width = 2;
    while ((2 ** (width - 1)) - width < data_w) begin
      width++;
    end
    return width;
  endfunction

  // Pick each data column greedily, lightest rows first, lowest value on a tie
  function automatic columns_t hsiao_columns(input int unsigned data_w);
    columns_t columns;
    logic [MAX_VALUES-1:0] used;
    int unsigned row_weight[MAX_CHECK_W];
    int unsigned check_w;
    int unsigned weight;
    int unsigned best_score;
    int unsigned best_value;
    int unsigned score;
    logic found;

    columns = '0;
    used = '0;
    check_w = check_width(data_w);
    weight = 3;
    for (int row = 0; row < MAX_CHECK_W; row++) begin
      row_weight[row] = 0;
    end

    for (int unsigned column = 0; column < data_w; column++) begin
      found = 1'b0;
      best_score = 0;
      best_value = 0;
      while (!found) begin
        for (int unsigned value = 1; value < 2 ** check_w; value++) begin
          if ($countones(value) == weight && !used[value]) begin
            score = 0;
            for (int row = 0; row < check_w; row++) begin
              if (value[row]) begin
                score += row_weight[row];
              end
            end
            if (!found || score < best_score) begin
              found = 1'b1;
              best_score = score;
              best_value = value;
            end
          end
        end
        if (!found) begin
          weight += 2;
        end
      end

      // Take the chosen column and update the row weights
      used[best_value] = 1'b1;
      columns[column]  = MAX_CHECK_W'(best_value);
      for (int row = 0; row < check_w; row++) begin
        if (best_value[row]) begin
          row_weight[row]++;
        end
      end
    end
    return columns;
  endfunction

endpackage
