// Tone grid checker

module klt_tone_grid_chk (
    input logic        clk,
    input logic        rst,
    input logic        en,
    input logic        flush,
    input logic        frame_start,
    input logic        grant,
    input logic        start,
    input logic        in_flight,
    input logic        test_start,
    input logic        test_end,
    input logic        zone_change,
    input logic        out_grid_valid,
    input logic [23:0] out_grid_frame,
    input logic        grid_valid,
    input logic        use_bank,
    input logic [ 4:0] grid_row,
    input logic        eligible,
    input logic        pass_active,
    input logic        pass_done,
    input logic        load_start,
    input logic [ 5:0] zone_cols,
    input logic [ 5:0] zone_rows,
    input logic [ 7:0] zone_w,
    input logic [ 7:0] zone_h,
    input logic [10:0] quad_cols,
    input logic [10:0] quad_rows,
    input logic        row_ready,
    input logic        build_busy,
    input logic        builder_read,
    input logic [ 9:0] builder_addr,
    input logic        cache_read,
    input logic [ 9:0] cache_addr,
    input logic [ 1:0] cache_slot,
    input logic        bank_read,
    input logic [ 9:0] read_addr,
    input logic [ 1:0] bank_reads,
    input logic [ 1:0] bank_writes,
    input logic        eligible_bank,
    input logic        store_valid,
    input logic        store_bank,
    input logic [ 9:0] store_addr,
    input logic        store_gain_high,
    input logic        store_gain_low,
    input logic        read_valid,
    input logic        read_bank,
    input logic        read_fixed,
    input logic        read_broken,
    input logic        lookup_read,
    input logic [ 4:0] lookup_row0,
    input logic [ 4:0] lookup_row1,
    input logic        look_valid,
    input logic [10:0] look_col,
    input logic [10:0] look_row,
    input logic        stat_valid,
    input logic [10:0] stat_col,
    input logic        busy
);

  localparam int unsigned NODES = 576;
  localparam int unsigned SLOTS = 3;

  // One access per bank, the pixel path on the bank in use, the builder on the other
  a_bank_one_access :
  assert property (@(posedge clk) disable iff (rst)
      !(store_valid && bank_read && store_bank == use_bank))
  else $error("tone grid bank read and written in one cycle");

  a_write_next_bank :
  assert property (@(posedge clk) disable iff (rst) store_valid |-> store_bank != use_bank)
  else $error("tone grid builder wrote the bank in use");

  a_read_valid_grid :
  assert property (@(posedge clk) disable iff (rst) bank_read |-> grid_valid)
  else $error("tone grid bank read with no valid grid");

  a_read_bank_in_use :
  assert property (@(posedge clk) disable iff (rst) bank_read |=> read_bank == $past(use_bank))
  else $error("tone grid read of the bank not in use");

  a_read_one_reader :
  assert property (@(posedge clk) disable iff (rst) bank_read |-> builder_read || cache_read)
  else $error("tone grid bank read by no reader");

  // Each RAM is read only while it is the bank in use, and written only while it is not
  a_bank_reads :
  assert property (@(posedge clk) disable iff (rst)
      bank_reads != '0 |-> grid_valid && bank_reads == (2'b01 << use_bank))
  else
    $error(
        "tone grid read of bank %b with bank %0d in use", $sampled(bank_reads), $sampled(use_bank)
    );

  a_bank_writes :
  assert property (@(posedge clk) disable iff (rst)
      bank_writes != '0 |-> bank_writes == (2'b10 >> use_bank))
  else
    $error(
        "tone grid write of bank %b with bank %0d in use", $sampled(bank_writes), $sampled(use_bank)
    );

  // Follow the swap rule: a pass from its first pair, spoiled by a flush, a
  // test edge, a zone-grid change or a grid fault. A start drops the grid in
  // use at the next grant, and an eligible pass at once only with nothing in
  // flight.
  logic spoil;
  logic discard;
  logic start_seen;
  logic pass_ok;
  logic rule_eligible;
  logic rule_bank;
  logic rule_valid;
  logic swap_due;

  assign spoil    = test_start || test_end || zone_change;
  assign discard  = (start && !in_flight) || spoil;
  assign swap_due = grant && rule_eligible && !discard;

  always_ff @(posedge clk) begin
    if (rst) begin
      start_seen    <= 1'b0;
      pass_ok       <= 1'b0;
      rule_eligible <= 1'b0;
      rule_valid    <= 1'b0;
    end else begin
      if (grant) start_seen <= 1'b0;
      else if (start) start_seen <= 1'b1;

      if (swap_due) rule_valid <= 1'b1;
      else if (grant && (start || start_seen)) rule_valid <= 1'b0;
      if (spoil || (read_valid && read_broken)) rule_valid <= 1'b0;

      if (en && frame_start && !flush) pass_ok <= 1'b1;
      if (flush || spoil || (read_valid && read_broken) || (row_ready && build_busy) || pass_done)
        pass_ok <= 1'b0;
      if (pass_done && pass_ok && !flush && !spoil && !(read_valid && read_broken)) begin
        rule_eligible <= 1'b1;
        rule_bank     <= store_bank;
      end else if (swap_due || discard || (en && frame_start)) begin
        rule_eligible <= 1'b0;
      end
    end
  end

  a_valid_rule :
  assert property (@(posedge clk) disable iff (rst) grid_valid == rule_valid)
  else
    $error(
        "tone grid valid %0d, the swap rule gives %0d", $sampled(grid_valid), $sampled(rule_valid)
    );

  a_eligible_rule :
  assert property (@(posedge clk) disable iff (rst) eligible == rule_eligible)
  else
    $error(
        "tone grid pass eligible %0d, the swap rule gives %0d",
        $sampled(
            eligible
        ),
        $sampled(
            rule_eligible
        )
    );

  a_eligible_bank :
  assert property (@(posedge clk) disable iff (rst) rule_eligible |-> eligible_bank == rule_bank)
  else
    $error(
        "tone grid eligible pass in bank %0d, written into bank %0d",
        $sampled(
            eligible_bank
        ),
        $sampled(
            rule_bank
        )
    );

  a_swap_rule :
  assert property (@(posedge clk) disable iff (rst) $changed(
      use_bank
  ) || $rose(
      grid_valid
  ) |-> $past(
      swap_due
  ))
  else $error("tone grid banks swapped against the swap rule");

  a_swap_taken :
  assert property (@(posedge clk) disable iff (rst) swap_due |=> use_bank == $past(rule_bank))
  else $error("tone grid eligible pass not swapped in at the grant");

  // Swap only at a grant after an eligible pass
  a_swap_at_grant :
  assert property (@(posedge clk) disable iff (rst) $changed(
      use_bank
  ) || $rose(
      grid_valid
  ) |-> $past(
      grant && eligible
  ))
  else $error("tone grid banks swapped without a grant after an eligible pass");

  a_eligible_after_pass :
  assert property (@(posedge clk) disable iff (rst) $rose(eligible) |-> $past(pass_done))
  else $error("tone grid pass eligible before its last zone row was written");

  // Hold the grid record between grants
  a_record_held :
  assert property (@(posedge clk) disable iff (rst) !$past(
      grant
  ) && !$past(
      rst
  ) |-> $stable(
      out_grid_valid
  ) && $stable(
      out_grid_frame
  ))
  else $error("tone grid record changed between grants");

  a_record_zero :
  assert property (@(posedge clk) disable iff (rst) !out_grid_valid |-> out_grid_frame == '0)
  else $error("tone grid frame not zero with no valid grid");

  // A zone row is built before the next one is ready, where every zone is at
  // least 4 quads a side
  int   rest_w;
  int   rest_h;
  logic zones_specified;

  assign rest_w = int'(quad_cols) - (int'(zone_cols) - 1) * int'(zone_w);
  assign rest_h = int'(quad_rows) - (int'(zone_rows) - 1) * int'(zone_h);
  assign zones_specified = zone_w >= 8'd4 && zone_h >= 8'd4 && rest_w >= 4 && rest_h >= 4;

  a_build_kept_up :
  assert property (@(posedge clk) disable iff (rst || flush)
      zones_specified && row_ready |-> !build_busy)
  else $error("tone zone row ready while the previous row is still building");

  // Lookups and statistics in quad order
  logic [10:0] look_next;
  logic [10:0] stat_next;

  always_ff @(posedge clk) begin
    if (rst) begin
      look_next <= '0;
      stat_next <= '0;
    end else begin
      if (en && look_valid) look_next <= (look_col == quad_cols - 1'b1) ? '0 : look_col + 1'b1;
      if (en && stat_valid) stat_next <= (stat_col == quad_cols - 1'b1) ? '0 : stat_col + 1'b1;
    end
  end

  a_look_order :
  assert property (@(posedge clk) disable iff (rst || flush)
      en && look_valid |-> look_col == look_next || look_col == '0)
  else $error("tone lookup out of quad order");

  a_stat_order :
  assert property (@(posedge clk) disable iff (rst || flush)
      en && stat_valid |-> stat_col == stat_next || stat_col == '0)
  else $error("tone statistic out of quad order");

  // Track the rows each cache slot holds
  logic [SLOTS-1:0][4:0] slot_row;
  logic [SLOTS-1:0][5:0] slot_have;
  logic                  fill;
  logic [      1:0]      fill_slot;
  logic [      9:0]      fill_addr;

  always_ff @(posedge clk) begin
    if (rst || load_start) begin
      fill      <= 1'b0;
      slot_have <= '0;
    end else begin
      fill <= cache_read;
      if (fill) begin
        if (fill_addr[4:0] == '0) begin
          slot_row[fill_slot]  <= fill_addr[9:5];
          slot_have[fill_slot] <= 6'd1;
        end else begin
          slot_have[fill_slot] <= slot_have[fill_slot] + 1'b1;
        end
      end
    end
    fill_slot <= cache_slot;
    fill_addr <= cache_addr;
  end

  function automatic logic [1:0] slot_of(logic [4:0] row);
    return 2'(row % 5'd3);
  endfunction

  logic holds_row0;
  logic holds_row1;

  assign holds_row0 = slot_row[slot_of(
      lookup_row0
  )] == lookup_row0 && slot_have[slot_of(
      lookup_row0
  )] == zone_cols;
  assign holds_row1 = slot_row[slot_of(
      lookup_row1
  )] == lookup_row1 && slot_have[slot_of(
      lookup_row1
  )] == zone_cols;

  a_cache_holds_rows :
  assert property (@(posedge clk) disable iff (rst || flush)
      lookup_read && grid_valid |-> holds_row0 && holds_row1)
  else $error("tone lookup of node rows %0d and %0d not in the cache", lookup_row0, lookup_row1);

  // Read every node once per reader in a frame. A zone grid below the frame
  // leaves rows past the last one built, which the builder never reads and
  // the cache loads only as far as the lookups reach.
  logic        [NODES-1:0] builder_seen;
  logic        [NODES-1:0] cache_seen;
  int unsigned             zone_count;
  int unsigned             built_count;
  int unsigned             builder_reads;
  int unsigned             cache_reads;
  logic                    frame_whole;
  logic                    frame_built;

  always_ff @(posedge clk) begin
    if (rst || grant) begin
      builder_seen  <= '0;
      cache_seen    <= '0;
      builder_reads <= 0;
      cache_reads   <= 0;
    end else begin
      if (builder_read) begin
        builder_seen[builder_addr] <= 1'b1;
        builder_reads <= builder_reads + 1;
      end
      if (cache_read) begin
        cache_seen[cache_addr] <= 1'b1;
        cache_reads <= cache_reads + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst || grant) begin
      frame_whole <= 1'b0;
      frame_built <= 1'b0;
    end else begin
      if (load_start) frame_whole <= 1'b1;
      else if (!grid_valid || flush) frame_whole <= 1'b0;
      if (pass_done && !flush) frame_built <= 1'b1;
      else if (flush) frame_built <= 1'b0;
    end
  end

  assign zone_count  = int'(zone_cols) * int'(zone_rows);
  assign built_count = (int'(grid_row) + 1) * int'(zone_cols);

  a_builder_once :
  assert property (@(posedge clk) disable iff (rst) builder_read |-> !builder_seen[builder_addr])
  else $error("tone node %0d read twice by the builder in one frame", builder_addr);

  a_cache_once :
  assert property (@(posedge clk) disable iff (rst) cache_read |-> !cache_seen[cache_addr])
  else $error("tone node %0d read twice into the cache in one frame", cache_addr);

  a_every_node :
  assert property (@(posedge clk) disable iff (rst)
      grant && frame_whole && frame_built |->
      builder_reads == built_count &&
      (cache_reads == zone_count || (built_count < zone_count && cache_reads < zone_count)))
  else
    $error(
        "tone frame read %0d nodes by the builder and %0d into the cache, %0d built of %0d",
        $sampled(
            builder_reads
        ),
        $sampled(
            cache_reads
        ),
        $sampled(
            built_count
        ),
        $sampled(
            zone_count
        )
    );

  // Read only words that the pass of the bank wrote
  logic [1:0][NODES-1:0] written;

  always_ff @(posedge clk) begin
    if (rst) begin
      written <= '0;
    end else begin
      if (en && frame_start) written[!use_bank] <= '0;
      if (store_valid) written[store_bank][store_addr] <= 1'b1;
    end
  end

  a_read_written :
  assert property (@(posedge clk) disable iff (rst) bank_read |-> written[use_bank][read_addr])
  else
    $error(
        "tone node %0d of bank %0d read, which its pass did not write",
        $sampled(
            read_addr
        ),
        $sampled(
            use_bank
        )
    );

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (rst) !busy |-> !bank_read && !store_valid)
  else $error("tone grid bank access while not busy");

  // Swap outcomes
  logic pass_flushed;

  always_ff @(posedge clk) begin
    if (rst || pass_done) pass_flushed <= 1'b0;
    else if (flush && pass_active) pass_flushed <= 1'b1;
  end

  c_swap :
  cover property (@(posedge clk) disable iff (rst) grant && eligible);

  c_no_swap_flushed :
  cover property (@(posedge clk) disable iff (rst) grant && pass_flushed && !eligible);

  c_kept_flush :
  cover property (@(posedge clk) disable iff (rst) flush && grid_valid ##1 grid_valid);

  c_invalid_start :
  cover property (@(posedge clk) disable iff (rst) start && (grid_valid || eligible));

  c_start_eligible_kept :
  cover property (@(posedge clk) disable iff (rst) start && eligible && in_flight);

  c_start_eligible_dropped :
  cover property (@(posedge clk) disable iff (rst) start && eligible && !in_flight);

  c_invalid_zone_change :
  cover property (@(posedge clk) disable iff (rst) zone_change && (grid_valid || eligible));

  c_invalid_test_start :
  cover property (@(posedge clk) disable iff (rst) test_start && (grid_valid || eligible));

  c_invalid_test_end :
  cover property (@(posedge clk) disable iff (rst) test_end && (grid_valid || eligible));

  c_invalid_fault :
  cover property (@(posedge clk) disable iff (rst) read_valid && read_broken && grid_valid);

  // Zone grids
  c_zone_remainder :
  cover property (@(posedge clk) disable iff (rst)
      pass_done && int'(quad_cols) != int'(zone_cols) * int'(zone_w) &&
      int'(quad_rows) != int'(zone_rows) * int'(zone_h));

  c_zones_full :
  cover property (@(posedge clk) disable iff (rst)
      pass_done && zone_cols == 6'd32 && zone_rows == 6'd18);

  // Gains at both limits
  c_gain_high :
  cover property (@(posedge clk) disable iff (rst) store_valid && store_gain_high);

  c_gain_low :
  cover property (@(posedge clk) disable iff (rst) store_valid && store_gain_low);

  // Errors in each bank
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    c_corrected :
    cover property (@(posedge clk) disable iff (rst)
        read_valid && read_fixed && read_bank == 1'(bank));

    c_uncorrectable :
    cover property (@(posedge clk) disable iff (rst)
        read_valid && read_broken && read_bank == 1'(bank));
  end

endmodule
