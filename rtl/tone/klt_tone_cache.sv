// Tone node-row caches and lookup

module klt_tone_cache
  import klt_pkg::*;
#(
    localparam int unsigned COL_W = $clog2(TONE_ZONES_X),
    localparam int unsigned ROW_W = $clog2(TONE_ZONES_Y),
    localparam int unsigned SLOTS = 3
) (
    input  logic                                                 clk,
    input  logic                                                 rst,
    input  logic                                                 flush,
    input  logic                                                 en,
    input  logic                                                 grid_valid,
    input  logic                                                 load_start,
    input  logic                                                 load_stop,
    input  logic       [             COL_W:0]                    zone_cols,
    input  logic       [             COL_W:0]                    zone_rows,
    input  logic       [           COL_W-1:0]                    last_zone_col,
    input  logic       [           ROW_W-1:0]                    last_zone_row,
    input  logic       [           ROW_W-1:0]                    built_row,
    input  logic       [                 7:0]                    zone_w,
    input  logic       [                 7:0]                    zone_h,
    input  logic       [                15:0]                    last_cx,
    input  logic       [                15:0]                    last_cy,
    input  logic       [                15:0]                    step_x,
    input  logic       [                15:0]                    step_x_last,
    input  logic       [                15:0]                    step_y,
    input  logic       [                15:0]                    step_y_last,
    input  logic                                                 look_valid,
    input  logic       [          PAIR_W-1:0]                    look_col,
    input  logic       [        HEIGHT_W-2:0]                    look_row,
    output tone_node_t [                 3:0]                    node,
    output logic       [                 3:0][TONE_WEIGHT_W-1:0] spatial,
    output logic                                                 read_req,
    output logic       [TONE_NODE_ADDR_W-1:0]                    read_addr,
    input  logic                                                 read_grant,
    input  tone_node_t                                           read_node,
    output logic                                                 busy
);

  localparam logic [TONE_FRAC_W-1:0] FRACTION_MAX = '1;

  typedef logic [1:0] slot_t;

  // Place node row r in slot r mod 3
  function automatic slot_t slot_of(logic [ROW_W-1:0] row);
    slot_t slot;
    slot = '0;
    for (int value = 0; value < 2 ** ROW_W; value++) begin
      if (row == ROW_W'(value)) slot = slot_t'(value % SLOTS);
    end
    return slot;
  endfunction

  // Step the quad position
  logic                   x_first;
  logic                   y_advance;
  logic [      COL_W-1:0] col0;
  logic [      COL_W-1:0] col1;
  logic [TONE_FRAC_W-1:0] fraction_x;
  logic [      COL_W-1:0] row0_index;
  logic [      COL_W-1:0] row1_index;
  logic [TONE_FRAC_W-1:0] fraction_y;
  logic [      ROW_W-1:0] row0;
  logic [      ROW_W-1:0] row1;

  assign x_first   = look_col == '0;
  assign y_advance = en && look_valid && x_first;

  klt_tone_cache_axis u_axis_x (
      .clk        (clk),
      .advance    (en && look_valid),
      .first      (x_first),
      .zones      (zone_cols),
      .size       (zone_w),
      .last_centre(last_cx),
      .step_inner (step_x),
      .step_last  (step_x_last),
      .index0     (col0),
      .index1     (col1),
      .fraction   (fraction_x)
  );

  klt_tone_cache_axis u_axis_y (
      .clk        (clk),
      .advance    (y_advance),
      .first      (look_row == '0),
      .zones      (zone_rows),
      .size       (zone_h),
      .last_centre(last_cy),
      .step_inner (step_y),
      .step_last  (step_y_last),
      .index0     (row0_index),
      .index1     (row1_index),
      .fraction   (fraction_y)
  );

  assign row0 = ROW_W'(row0_index);
  assign row1 = ROW_W'(row1_index);

  logic look1;
  logic row_start1;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      look1 <= 1'b0;
    end else if (en) begin
      look1 <= look_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      row_start1 <= look_valid && x_first;
    end
  end

  // Read the nodes and weigh them
  tone_node_t                          rows     [SLOTS][TONE_ZONES_X];
  tone_node_t [3:0]                    node2;
  logic       [3:0][TONE_WEIGHT_W-1:0] spatial2;
  logic       [1:0][  TONE_FRAC_W-1:0] across;
  logic       [1:0][  TONE_FRAC_W-1:0] down;

  assign across = {fraction_x, FRACTION_MAX - fraction_x};
  assign down   = {fraction_y, FRACTION_MAX - fraction_y};

  always_ff @(posedge clk) begin
    if (en) begin
      for (int corner = 0; corner < 4; corner++) begin
        logic [ROW_W-1:0] row;
        logic [COL_W-1:0] col;
        row = corner[1] ? row1 : row0;
        col = corner[0] ? col1 : col0;
        node2[corner] <= grid_valid ? rows[slot_of(row)][col] : '0;
        spatial2[corner] <= TONE_WEIGHT_W'((24'(across[corner[0]]) * 24'(down[corner[1]])) >> 8);
      end
    end
  end

  // Delay to the lookup latency
  tone_node_t [3:0]                    node3;
  logic       [3:0][TONE_WEIGHT_W-1:0] spatial3;

  always_ff @(posedge clk) begin
    if (en) begin
      node3    <= node2;
      spatial3 <= spatial2;
      node     <= node3;
      spatial  <= spatial3;
    end
  end

  // Load node rows ahead of the lookups
  logic              load_on;
  logic  [ROW_W-1:0] load_row;
  slot_t             load_slot;
  logic  [COL_W-1:0] load_col;
  logic  [ROW_W-1:0] target;
  logic  [ROW_W-1:0] ahead;
  logic              return_valid;
  slot_t             return_slot;
  logic  [COL_W-1:0] return_col;

  // Load rows past the last one the pass built from that row, because a zone
  // grid below the frame leaves their words unwritten. The load keeps its
  // length, so the timing stays the same.
  assign read_req = load_on && grid_valid && load_row <= target;
  assign read_addr = {(load_row > built_row) ? built_row : load_row, load_col};

  // Raise the target only once the first lookup of a row has read its rows,
  // so that no older lookup still needs the slot that the load overwrites.
  assign ahead = (row0 + ROW_W'(2) > last_zone_row) ? last_zone_row : row0 + ROW_W'(2);

  always_ff @(posedge clk) begin
    if (rst || flush || load_stop || !grid_valid) begin
      load_on <= 1'b0;
    end else if (load_start) begin
      load_on   <= 1'b1;
      load_row  <= '0;
      load_slot <= '0;
      load_col  <= '0;
      target    <= (last_zone_row > ROW_W'(2)) ? ROW_W'(2) : last_zone_row;
    end else begin
      if (read_grant) begin
        if (load_col == last_zone_col) begin
          load_col  <= '0;
          load_row  <= load_row + 1'b1;
          load_slot <= (load_slot == slot_t'(SLOTS - 1)) ? '0 : load_slot + 1'b1;
        end else begin
          load_col <= load_col + 1'b1;
        end
      end
      if (en && look1 && row_start1 && ahead > target) begin
        target <= ahead;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      return_valid <= 1'b0;
    end else begin
      return_valid <= read_grant;
    end
  end

  always_ff @(posedge clk) begin
    return_slot <= load_slot;
    return_col  <= load_col;
    if (return_valid) begin
      rows[return_slot][return_col] <= read_node;
    end
  end

  assign busy = read_req || return_valid;

endmodule
