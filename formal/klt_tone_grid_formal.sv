// Tone grid bank proof harness

module klt_tone_grid_formal
  import klt_pkg::*;
#(
    parameter int unsigned QUAD_COLS = 32,
    parameter int unsigned QUAD_ROWS = 8,
    parameter int unsigned ZONE_SIZE = 4
) (
    input logic                      clk,
    input logic                      en,
    input logic                      flush,
    input logic                      zone_pick,
    input logic                      grant,
    input logic     [          31:0] frame_count,
    input logic                      start,
    input logic                      in_flight,
    input logic                      test_start,
    input logic                      test_end,
    input logic                      frame_start,
    input logic                      look_valid,
    input logic     [    PAIR_W-1:0] look_col,
    input logic     [  HEIGHT_W-2:0] look_row,
    input logic                      stat_valid,
    input logic     [TONE_LOG_W-1:0] stat_level,
    input inj_req_t                  inj
);

  localparam int unsigned COL_W = $clog2(TONE_ZONES_X);
  localparam int unsigned ROW_W = $clog2(TONE_ZONES_Y);

  logic rst = 1'b1;
  geom_cfg_t geom;
  tone_cfg_t cfg;
  tone_node_t [3:0] node;
  logic [3:0][TONE_WEIGHT_W-1:0] spatial;
  logic busy;
  logic [CORR_W-1:0] corrected;
  logic uncorrectable;
  logic inj_done;

  klt_tone_if seq ();

  always_ff @(posedge clk) rst <= 1'b0;

  // Two zone grids: 2 x 2 zones that tile the frame, and 3 x 3 zones whose
  // last row lies below it
  assign geom = '{
          width: WIDTH_W'(2 * QUAD_COLS),
          height: HEIGHT_W'(2 * QUAD_ROWS),
          bayer: BAYER_RGGB
      };

  always_comb begin
    cfg = '0;
    cfg.zone_cols = zone_pick ? 6'd3 : 6'd2;
    cfg.zone_rows = zone_pick ? 5'd3 : 5'd2;
    cfg.zone_w = 8'(ZONE_SIZE);
    cfg.zone_h = 8'(ZONE_SIZE);
  end

  function automatic logic [COL_W-1:0] last_zone_col(logic pick);
    return pick ? COL_W'(2) : COL_W'(1);
  endfunction

  function automatic logic [ROW_W-1:0] last_zone_row(logic pick);
    return pick ? ROW_W'(2) : ROW_W'(1);
  endfunction

  // Last node of a pass: the zone row of the last quad row, last column
  function automatic logic [TONE_NODE_ADDR_W-1:0] last_node(logic pick);
    logic [ROW_W-1:0] row;
    row = ROW_W'((QUAD_ROWS - 1) / ZONE_SIZE);
    if (row > last_zone_row(pick)) row = last_zone_row(pick);
    return {row, last_zone_col(pick)};
  endfunction

  assign seq.grant = grant;
  assign seq.frame_count = frame_count;
  assign seq.start = start;
  assign seq.in_flight = in_flight;
  assign seq.test_start = test_start;
  assign seq.test_end = test_end;

  // Statistics in quad order, counted by the harness
  logic [  PAIR_W-1:0] stat_col;
  logic [HEIGHT_W-2:0] stat_row;

  klt_tone_grid u_dut (
      .clk          (clk),
      .rst          (rst),
      .en           (en),
      .flush        (flush),
      .geom         (geom),
      .cfg          (cfg),
      .seq          (seq),
      .frame_start  (frame_start),
      .look_valid   (look_valid),
      .look_col     (look_col),
      .look_row     (look_row),
      .node         (node),
      .spatial      (spatial),
      .stat_valid   (stat_valid),
      .stat_col     (stat_col),
      .stat_row     (stat_row),
      .stat_level   (stat_level),
      .busy         (busy),
      .corrected    (corrected),
      .uncorrectable(uncorrectable),
      .inj          (inj),
      .inj_done     (inj_done)
  );

  // Bank enables and the last node write of a pass
  logic [1:0] bank_write;
  logic [1:0] bank_read;
  logic written_last;

  assign bank_write = {u_dut.g_bank[1].bank_write, u_dut.g_bank[0].bank_write};
  assign bank_read = {u_dut.g_bank[1].bank_read, u_dut.g_bank[0].bank_read};
  assign written_last = bank_write != '0 && u_dut.store_addr == last_node(zone_pick);

  // Frame in the unit: a grant, then one frame start, then its statistics
  logic granted;
  logic in_frame;
  logic stat_take;
  logic stat_last;
  logic pass_begin;
  logic pick_q;
  logic busy_q;
  logic zone_change;
  logic building;
  logic take_q;
  logic last_q;

  assign stat_take = en && stat_valid;
  assign stat_last  = stat_col == PAIR_W'(QUAD_COLS - 1) && stat_row == (HEIGHT_W - 1)'(QUAD_ROWS - 1);
  assign pass_begin = en && frame_start;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      granted  <= 1'b0;
      in_frame <= 1'b0;
      stat_col <= '0;
      stat_row <= '0;
    end else begin
      if (grant) granted <= 1'b1;
      if (pass_begin) begin
        granted  <= 1'b0;
        in_frame <= 1'b1;
      end
      if (stat_take) begin
        if (stat_col == PAIR_W'(QUAD_COLS - 1)) begin
          stat_col <= '0;
          stat_row <= stat_last ? '0 : stat_row + 1'b1;
        end else begin
          stat_col <= stat_col + 1'b1;
        end
        if (stat_last) in_frame <= 1'b0;
      end
    end
    pick_q <= zone_pick;
    busy_q <= !rst && busy;
  end

  // The build of the last zone row runs from the last statistic to the last
  // node write
  always_ff @(posedge clk) begin
    if (rst || flush) begin
      building <= 1'b0;
      take_q   <= 1'b0;
    end else begin
      if (stat_take && stat_last) building <= 1'b1;
      else if (written_last) building <= 1'b0;
      take_q <= stat_take;
    end
    last_q <= stat_last;
  end

  assign zone_change = !rst && zone_pick != pick_q;

  // Zone counters against the quad position, for the induction
  function automatic logic [COL_W-1:0] zone_of(logic [PAIR_W-1:0] position, logic [COL_W-1:0] last);
    logic [PAIR_W-1:0] zone;
    zone = position / PAIR_W'(ZONE_SIZE);
    return (zone > PAIR_W'(last)) ? last : COL_W'(zone);
  endfunction

  always_comb begin
    logic [COL_W-1:0] zone_col;
    logic [COL_W-1:0] zone_row;
    if (!rst) begin
      zone_col = zone_of(stat_col, last_zone_col(zone_pick));
      zone_row = zone_of(PAIR_W'(stat_row), COL_W'(last_zone_row(zone_pick)));
      assert (u_dut.u_zones.zone_col == zone_col);
      assert (u_dut.u_zones.col_count == 8'(stat_col - PAIR_W'(zone_col) * PAIR_W'(ZONE_SIZE)));
      assert (u_dut.u_zones.zone_row == ROW_W'(zone_row));
      assert (u_dut.u_zones.row_count == 8'(PAIR_W'(stat_row) - PAIR_W'(zone_row) * PAIR_W'(ZONE_SIZE)));
      assert (u_dut.u_zones.add_valid == take_q);
      if (take_q) assert (u_dut.u_zones.add_last == last_q);
      assert (stat_col < PAIR_W'(QUAD_COLS) && stat_row < (HEIGHT_W - 1)'(QUAD_ROWS));
      if (!in_frame) assert (stat_col == '0 && stat_row == '0);
    end
  end

  // Input contract of the unit: a grant only to an idle unit between
  // frames, one frame start per grant, statistics only inside a frame and the
  // zone grid held over a frame
  always_comb begin
    if (!rst) begin
      if (grant) assume (!in_frame && !busy && !frame_start);
      if (frame_start) assume (granted && !in_frame);
      if (stat_valid) assume (in_frame);
      if (in_frame || building || busy_q) assume (zone_pick == pick_q);
    end
  end

  // Reference swap rule
  logic spoil;
  logic discard;
  logic grid_fault;
  logic start_seen;
  logic use_ref;
  logic valid_ref;
  logic pass_ref;
  logic pass_bank_ref;
  logic stats_done;
  logic eligible_ref;
  logic eligible_bank_ref;
  logic swap_ref;
  logic complete;

  assign spoil = test_start || test_end || zone_change;
  assign discard = (start && !in_flight) || spoil;

  // Take the grid fault from the decoder, because the module reports it on
  // uncorrectable one cycle after the grid goes invalid
  assign grid_fault = u_dut.read_valid && u_dut.read_broken;

  assign swap_ref = grant && eligible_ref && !discard;
  assign complete = pass_ref && stats_done && written_last && !flush && !spoil && !grid_fault;

  always_ff @(posedge clk) begin
    if (rst) begin
      start_seen   <= 1'b0;
      use_ref      <= 1'b0;
      valid_ref    <= 1'b0;
      pass_ref     <= 1'b0;
      stats_done   <= 1'b0;
      eligible_ref <= 1'b0;
    end else begin
      if (grant) start_seen <= 1'b0;
      else if (start) start_seen <= 1'b1;

      if (swap_ref) begin
        use_ref   <= eligible_bank_ref;
        valid_ref <= 1'b1;
      end else if (grant && (start || start_seen)) begin
        valid_ref <= 1'b0;
      end
      if (spoil || grid_fault) valid_ref <= 1'b0;

      if (pass_begin && !flush) begin
        pass_ref      <= 1'b1;
        pass_bank_ref <= !use_ref;
        stats_done    <= 1'b0;
      end
      if (flush || spoil || grid_fault || complete) pass_ref <= 1'b0;
      if (u_dut.row_ready && u_dut.build_busy) pass_ref <= 1'b0;
      if (stat_take && stat_last) stats_done <= 1'b1;

      if (complete) begin
        eligible_ref      <= 1'b1;
        eligible_bank_ref <= pass_bank_ref;
      end else if (swap_ref || discard || pass_begin) begin
        eligible_ref <= 1'b0;
      end
    end
  end

  // The bank in use and the grid state follow the swap rule
  always_comb begin
    if (!rst) begin
      assert (u_dut.use_bank == use_ref);
      assert (u_dut.grid_valid == valid_ref);
      assert (u_dut.start_seen == start_seen);
      assert (u_dut.eligible == eligible_ref);
      if (eligible_ref) assert (u_dut.eligible_bank == eligible_bank_ref);
    end
  end

  // The last zone row is on its way to the bank while it is built
  logic [ROW_W-1:0] last_row;
  logic last_pending;

  assign last_row = last_node(zone_pick) [TONE_NODE_ADDR_W-1:COL_W];
  assign last_pending = (u_dut.u_zones.add_valid && u_dut.u_zones.add_last) ||
      (u_dut.u_zones.row_ready && u_dut.u_zones.ready_last) ||
      (u_dut.u_build.a_state != 4'd0 && u_dut.u_build.a_last_row) ||
      (u_dut.u_build.hand_full && u_dut.u_build.hand_last) ||
      (u_dut.u_build.b_state != 3'd0 && u_dut.u_build.b_last) || (u_dut.store_valid && u_dut.store_last);

  // Pass state of the module against the reference. These facts make the
  // properties inductive and are checked like them.
  always_comb begin
    if (!rst) begin
      assert (!(in_frame && building));
      if (granted) assert (!in_frame && !building);
      if (u_dut.pass_active && u_dut.pass_clean) assert (in_frame || building);
      if (in_frame || building) begin
        assert (u_dut.pass_active);
        assert (!eligible_ref);
        assert (busy || in_frame);
        assert (u_dut.pass_bank == pass_bank_ref);
        assert (pass_bank_ref != use_ref);
        assert (u_dut.pass_clean == pass_ref);
        assert (stats_done == building);
      end else begin
        assert (!pass_ref);
        assert (!u_dut.zones_busy && !u_dut.build_busy && !u_dut.store_valid);
      end
      if (u_dut.u_build.a_state != 4'd0) assert (u_dut.u_build.a_col <= last_zone_col(zone_pick));
      if (building) assert (last_pending);
      if (u_dut.u_zones.add_valid && u_dut.u_zones.add_last) begin
        assert (u_dut.u_zones.add_done && u_dut.u_zones.add_row == last_row);
      end
      if (u_dut.u_zones.row_ready && u_dut.u_zones.ready_last)
        assert (u_dut.u_zones.ready_row == last_row);
      if (u_dut.u_build.a_state != 4'd0 && u_dut.u_build.a_last_row)
        assert (u_dut.u_build.a_row == last_row);
      if (u_dut.u_build.hand_full && u_dut.u_build.hand_last)
        assert ({u_dut.u_build.hand_row, u_dut.u_build.hand_col} == last_node(zone_pick));
      if (u_dut.u_build.b_state != 3'd0 && u_dut.u_build.b_last)
        assert ({u_dut.u_build.b_row, u_dut.u_build.b_col} == last_node(zone_pick));
      if (u_dut.store_valid && u_dut.store_last) assert (u_dut.store_addr == last_node(zone_pick));
      if (in_frame) begin
        if (u_dut.u_zones.add_valid && u_dut.u_zones.add_done)
          assert (u_dut.u_zones.add_row < u_dut.u_zones.zone_row);
        if (u_dut.u_zones.row_ready) assert (u_dut.u_zones.ready_row < u_dut.u_zones.zone_row);
        if (u_dut.u_build.a_state != 4'd0) assert (u_dut.u_build.a_row < u_dut.u_zones.zone_row);
        if (u_dut.u_build.hand_full) assert (u_dut.u_build.hand_row < u_dut.u_zones.zone_row);
        if (u_dut.u_build.b_state != 3'd0) assert (u_dut.u_build.b_row < u_dut.u_zones.zone_row);
        if (u_dut.store_valid)
          assert (u_dut.store_addr[TONE_NODE_ADDR_W-1:COL_W] < u_dut.u_zones.zone_row);
        if (u_dut.u_zones.row_ready) assert (!u_dut.u_zones.ready_last);
        if (u_dut.u_build.a_state != 4'd0) assert (!u_dut.u_build.a_last_row);
        if (u_dut.u_build.hand_full) assert (!u_dut.u_build.hand_last);
        if (u_dut.u_build.b_state != 3'd0) assert (!u_dut.u_build.b_last);
        if (u_dut.store_valid) assert (!u_dut.store_last);
      end
    end
  end

  // Reads only of the valid bank in use, by the builder or the cache, and
  // only of node rows that its pass wrote
  always_comb begin
    if (!rst) begin
      if (valid_ref && !zone_change) assert (u_dut.grid_row == last_row);
      if (eligible_ref && !zone_change) assert (u_dut.eligible_row == last_row);
      if (bank_read != '0) assert (u_dut.read_addr[TONE_NODE_ADDR_W-1:COL_W] <= last_row);
      assert (bank_read == '0 || (valid_ref && bank_read == (2'b01 << use_ref)));
      if (u_dut.prev_read) assert (bank_read == (2'b01 << use_ref));
      if (u_dut.cache_grant) assert (bank_read == (2'b01 << use_ref));
      assert ((bank_read & bank_write) == '0);
    end
  end

  // Writes only of the next bank, the one the pass took at its start
  always_comb begin
    if (!rst) begin
      assert (bank_write == '0 || bank_write == (2'b01 << !use_ref));
      if (pass_ref && bank_write != '0) assert (bank_write == (2'b01 << pass_bank_ref));
    end
  end

  // Swap only at a grant after an eligible pass
  logic rst_q;
  logic use_q;
  logic valid_q;
  logic grant_eligible_q;

  always_ff @(posedge clk) begin
    rst_q <= rst;
    use_q <= u_dut.use_bank;
    valid_q <= u_dut.grid_valid;
    grant_eligible_q <= grant && eligible_ref;
  end

  always_comb begin
    if (!rst && !rst_q) begin
      if (u_dut.use_bank != use_q || (u_dut.grid_valid && !valid_q)) assert (grant_eligible_q);
    end
  end

  // Note an eligible pass that a start with a frame in flight left alone
  logic start_kept;

  always_ff @(posedge clk) begin
    if (rst || grant) start_kept <= 1'b0;
    else if (start && in_flight && eligible_ref) start_kept <= 1'b1;
  end

  // Reach swaps into both banks, the reads, a spoiled pass, a grid fault, a
  // pass that a start did not spoil, a start on an eligible pass with a frame
  // in flight and without, and the swap of a pass kept that way
  always_comb begin
    if (!rst) begin
      cover (swap_ref && start_seen);
      cover (start && eligible_ref && in_flight);
      cover (start && eligible_ref && !in_flight);
      cover (swap_ref && start_kept);
      cover (swap_ref && eligible_bank_ref);
      cover (swap_ref && !eligible_bank_ref);
      cover (swap_ref && zone_pick);
      cover (u_dut.prev_read);
      cover (u_dut.cache_grant && use_ref);
      cover (grant && stats_done && !eligible_ref && valid_ref);
      cover (grid_fault && valid_ref);
    end
  end

endmodule
