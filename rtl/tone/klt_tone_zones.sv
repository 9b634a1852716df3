// Tone zone sums

module klt_tone_zones
  import klt_pkg::*;
#(
    localparam int unsigned COL_W = $clog2(TONE_ZONES_X),
    localparam int unsigned ROW_W = $clog2(TONE_ZONES_Y)
) (
    input  logic                                    clk,
    input  logic                                    rst,
    input  logic                                    flush,
    input  logic                                    en,
    input  logic                                    frame_start,
    input  logic                                    stat_valid,
    input  logic [      PAIR_W-1:0]                 stat_col,
    input  logic [    HEIGHT_W-2:0]                 stat_row,
    input  logic [  TONE_LOG_W-1:0]                 stat_level,
    input  logic [       COL_W-1:0]                 last_zone_col,
    input  logic [       ROW_W-1:0]                 last_zone_row,
    input  logic [             7:0]                 zone_w,
    input  logic [             7:0]                 zone_h,
    input  logic [      PAIR_W-1:0]                 last_col,
    input  logic [    HEIGHT_W-2:0]                 last_row,
    output logic                                    row_ready,
    output logic [       ROW_W-1:0]                 ready_row,
    output logic                                    ready_last,
    output logic [TONE_ZONES_X-1:0][TONE_SUM_W-1:0] shadow,
    output logic                                    busy
);

  // Track the zone of each quad
  logic             take;
  logic             row_end;
  logic             frame_end;
  logic             zone_row_end;
  logic [COL_W-1:0] zone_col;
  logic [      7:0] col_count;
  logic [ROW_W-1:0] zone_row;
  logic [      7:0] row_count;

  assign take = en && stat_valid;
  assign row_end = stat_col == last_col;
  assign frame_end = row_end && stat_row == last_row;
  assign zone_row_end = row_end &&
      (frame_end || (zone_row != last_zone_row && row_count + 8'd1 == zone_h));

  always_ff @(posedge clk) begin
    if (rst || flush || (en && frame_start)) begin
      zone_col  <= '0;
      col_count <= '0;
      zone_row  <= '0;
      row_count <= '0;
    end else if (take) begin
      if (row_end) begin
        zone_col  <= '0;
        col_count <= '0;
      end else if (zone_col != last_zone_col && col_count + 8'd1 == zone_w) begin
        zone_col  <= zone_col + 1'b1;
        col_count <= '0;
      end else begin
        col_count <= col_count + 8'd1;
      end
      if (frame_end) begin
        zone_row  <= '0;
        row_count <= '0;
      end else if (zone_row_end) begin
        zone_row  <= zone_row + 1'b1;
        row_count <= '0;
      end else if (row_end) begin
        row_count <= row_count + 8'd1;
      end
    end
  end

  // Register the quad and its zone sum
  logic                                    add_valid;
  logic [TONE_ZONES_X-1:0]                 add_select;
  logic [  TONE_LOG_W-1:0]                 add_level;
  logic [  TONE_SUM_W-1:0]                 add_base;
  logic                                    add_done;
  logic                                    add_last;
  logic [       ROW_W-1:0]                 add_row;
  logic [TONE_ZONES_X-1:0][TONE_SUM_W-1:0] sum;
  logic [  TONE_SUM_W-1:0]                 next_sum;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      add_valid <= 1'b0;
    end else begin
      add_valid <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      add_select <= TONE_ZONES_X'(1) << zone_col;
      add_level  <= stat_level;
      add_done   <= zone_row_end;
      add_last   <= frame_end;
      add_row    <= zone_row;
    end
  end

  // Take the sum as it will be after the add in flight, which clears every
  // sum at the end of a zone row. It is loaded in every cycle, because the
  // late stall enable does not fit in front of the select.
  always_ff @(posedge clk) begin
    if (add_valid && add_done) begin
      add_base <= '0;
    end else if (add_valid && add_select[zone_col]) begin
      add_base <= next_sum;
    end else begin
      add_base <= sum[zone_col];
    end
  end

  // Accumulate and hand the row over
  assign next_sum = add_base + TONE_SUM_W'(add_level);

  always_ff @(posedge clk) begin
    if (rst || flush || (add_valid && add_done)) begin
      sum <= '0;
    end else if (add_valid) begin
      for (int zone = 0; zone < TONE_ZONES_X; zone++) begin
        if (add_select[zone]) sum[zone] <= next_sum;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (add_valid && add_done) begin
      for (int zone = 0; zone < TONE_ZONES_X; zone++) begin
        shadow[zone] <= add_select[zone] ? next_sum : sum[zone];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      row_ready <= 1'b0;
    end else begin
      row_ready <= add_valid && add_done;
    end
  end

  always_ff @(posedge clk) begin
    if (add_valid && add_done) begin
      ready_row  <= add_row;
      ready_last <= add_last;
    end
  end

  assign busy = add_valid || row_ready;

endmodule
