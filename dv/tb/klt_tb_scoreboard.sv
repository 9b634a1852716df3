// Memory image scoreboard

`timescale 1ns / 1ps

module klt_tb_scoreboard
  import klt_tb_pkg::*;
#(
    parameter int unsigned MAX_SLOTS = 64
) ();

  localparam int unsigned META_SLOTS = 16;
  localparam int unsigned STATS_BYTES = 4096;

  typedef struct packed {
    int unsigned     slot;
    bit              uv;
    longint unsigned start_cycle;
    longint unsigned last_b_cycle;
    int unsigned     bytes;
    bit              claimed;
    bit              error_seen;
    longint unsigned next_offset;
    logic [31:0]     crc;
  } group_t;

  // Statistics block presence: none, written in full, or a prefix that may
  // be missing (a block ended early by an uncorrectable readout error)
  typedef enum int {
    STATS_NONE,
    STATS_WRITTEN,
    STATS_PARTIAL
  } stats_e;

  // Expected frames in grant order
  int unsigned slots = 0;
  logic [31:0] slot_count[MAX_SLOTS];
  bit slot_aborted[MAX_SLOTS];
  bit slot_p010[MAX_SLOTS];
  int unsigned slot_width[MAX_SLOTS];
  int unsigned slot_height[MAX_SLOTS];
  logic [39:0] slot_y_base[MAX_SLOTS];
  logic [39:0] slot_uv_base[MAX_SLOTS];
  int unsigned slot_y_stride[MAX_SLOTS];
  int unsigned slot_uv_stride[MAX_SLOTS];
  logic [39:0] slot_meta[MAX_SLOTS];
  stats_e slot_stats[MAX_SLOTS];
  logic [39:0] slot_stats_base[MAX_SLOTS];
  bit slot_recorded[MAX_SLOTS];
  string directory;

  // Tone grid bits [31:7] that each record may hold, read from grids.txt
  // where the swap rule leaves a choice. Other slots compare the word exactly.
  localparam logic [31:0] GRID_MASK = ~32'h7F;
  bit slot_grid_choice[MAX_SLOTS];
  logic [31:0] slot_grids[MAX_SLOTS][$];

  // Keep no plane bytes; check the row order and stream the CRC instead
  bit light = 0;
  logic [31:0] crc_table[256];

  // Captured plane bytes, keyed by group and offset
  group_t groups[$];
  logic [7:0] image[longint unsigned];
  int unsigned next_slot[2] = '{0, 0};

  // Captured statistics blocks
  group_t stats_groups[$];
  logic [7:0] stats_image[longint unsigned];
  int unsigned next_stats_slot = 0;

  logic [31:0] expected[$];
  logic [31:0] expected_record[$];

  // Results
  int unsigned records = 0;
  int unsigned good_records = 0;
  int unsigned aborted_records = 0;
  int unsigned failures = 0;
  int unsigned plane_bursts = 0;
  int unsigned stats_bursts = 0;
  int unsigned stats_blocks = 0;
  int unsigned reference_records = 0;
  int unsigned reference_failed_records = 0;
  logic [31:0] last_status = 0;
  logic [31:0] last_flags = 0;

  initial begin
    for (int index = 0; index < 256; index++) crc_table[index] = crc32_byte(32'(index), 8'd0);
  end

  function automatic void fail(input string message);
    failures++;
    tb_error($sformatf("scoreboard: %s", message));
  endfunction

  function automatic int unsigned row_bytes(input int unsigned slot);
    return slot_p010[slot] ? 2 * slot_width[slot] : slot_width[slot];
  endfunction

  function automatic int unsigned plane_rows(input int unsigned slot, input bit uv);
    return uv ? slot_height[slot] / 2 : slot_height[slot];
  endfunction

  function automatic logic [39:0] plane_base(input int unsigned slot, input bit uv);
    return uv ? slot_uv_base[slot] : slot_y_base[slot];
  endfunction

  function automatic int unsigned plane_stride(input int unsigned slot, input bit uv);
    return uv ? slot_uv_stride[slot] : slot_y_stride[slot];
  endfunction

  // Spell out the fields of a record, for a mismatch
  function automatic string describe_record(input logic [31:0] words[8]);
    return $sformatf(
        "frame %0d status %h faults %h (%s) CRC %h %h corrected %0d geometry %0dx%0d E %0d reference used %b failed %b statistics %h",
        words[0],
        words[1],
        words[5],
        fault_names(
            words[5]
        ),
        words[2],
        words[3],
        words[4],
        words[REC_GEOMETRY_WORD][11:0],
        words[REC_GEOMETRY_WORD][27:16],
        words[REC_GEOMETRY_WORD][29:28],
        words[REC_GEOMETRY_WORD][GEOM_REF_USED],
        words[REC_GEOMETRY_WORD][GEOM_REF_FAILED],
        words[7]
    );
  endfunction

  // Read the expected frame list written by the generator
  task automatic load(input string vector_directory);
    int file;
    int fields;
    int unsigned slot, aborted, p010, width, height, y_stride, uv_stride, stats;
    logic [31:0] count;
    logic [39:0] y_base, uv_base, meta, stats_base;
    directory = vector_directory;
    file = $fopen({directory, "/expect.txt"}, "r");
    if (file == 0) $fatal(1, "scoreboard: cannot open %s/expect.txt", directory);
    slots = 0;
    while (!$feof(
        file
    )) begin
      fields = $fscanf(
          file,
          "%d %h %d %d %d %d %h %d %h %d %h %d %h\n",
          slot,
          count,
          aborted,
          p010,
          width,
          height,
          y_base,
          y_stride,
          uv_base,
          uv_stride,
          meta,
          stats,
          stats_base
      );
      if (fields <= 0) break;
      if (fields != 13 || slot != slots || slot >= MAX_SLOTS || stats > 2)
        $fatal(1, "scoreboard: line %0d of expect.txt does not parse", slots + 1);
      slot_count[slot] = count;
      slot_aborted[slot] = aborted != 0;
      slot_p010[slot] = p010 != 0;
      slot_width[slot] = width;
      slot_height[slot] = height;
      slot_y_base[slot] = y_base;
      slot_y_stride[slot] = y_stride;
      slot_uv_base[slot] = uv_base;
      slot_uv_stride[slot] = uv_stride;
      slot_meta[slot] = meta;
      slot_stats[slot] = stats_e'(stats);
      slot_stats_base[slot] = stats_base;
      slot_recorded[slot] = 0;
      slot_grid_choice[slot] = 0;
      slot_grids[slot].delete();
      slots++;
    end
    $fclose(file);
    if (slots == 0) $fatal(1, "scoreboard: %s/expect.txt lists no frame", directory);
    $display("scoreboard: %0d expected frames from %s", slots, directory);
    load_grids();
  endtask

  // Read the tone grid choices, if the generator wrote any
  task automatic load_grids();
    int file;
    int fields;
    int unsigned slot, count, lines;
    logic [31:0] value;
    file = $fopen({directory, "/grids.txt"}, "r");
    if (file == 0) return;
    lines = 0;
    forever begin
      fields = $fscanf(file, "%d %d", slot, count);
      if (fields != 2) break;
      if (slot >= slots || count == 0)
        $fatal(1, "scoreboard: line %0d of grids.txt does not parse", lines + 1);
      for (int index = 0; index < int'(count); index++) begin
        if ($fscanf(file, " %h", value) != 1)
          $fatal(1, "scoreboard: line %0d of grids.txt lists too few grids", lines + 1);
        slot_grids[slot].push_back(value & GRID_MASK);
      end
      slot_grid_choice[slot] = 1;
      lines++;
    end
    $fclose(file);
    $display("scoreboard: tone grid choices of %0d frames from grids.txt", lines);
  endtask

  function automatic string grid_name(input logic [31:0] status);
    if (!status[klt_pkg::REC_GRID]) return "no grid";
    return $sformatf("the grid of frame %0d", status[31:klt_pkg::REC_GRID_FRAME_LSB]);
  endfunction

  // Bits of a record byte that are compared with the expected record
  function automatic logic [7:0] record_mask(input int unsigned slot, input int unsigned index);
    if (!slot_grid_choice[slot] || index < 4 || index > 7) return 8'hFF;
    return ~GRID_MASK[8*(index-4)+:8];
  endfunction

  // Check the tone grid of a record against the choices of its slot
  function automatic void check_grid(input int unsigned slot, input logic [31:0] count,
                                     input logic [31:0] status);
    foreach (slot_grids[slot][index]) begin
      if ((status & GRID_MASK) == slot_grids[slot][index]) begin
        $display("scoreboard: frame %0d mapped with %s, one of %0d that the swap rule allows",
                 count, grid_name(status), slot_grids[slot].size());
        return;
      end
    end
    fail($sformatf("record of frame %0d names %s against the swap rule", count, grid_name(status)));
  endfunction

  function automatic int find_group(input bit uv);
    for (int index = groups.size() - 1; index >= 0; index--)
    if (groups[index].uv == uv) return index;
    return -1;
  endfunction

  // Place a plane burst into its group; returns 0 if it is not in a plane
  function automatic bit take_plane(input burst_t burst, input bit uv);
    int index;
    int unsigned slot;
    longint unsigned offset;
    longint unsigned key;
    int unsigned beats;
    group_t group;
    beats = burst.len + 1;
    index = find_group(uv);

    // Start a group at the first byte of the plane
    if (next_slot[uv] < slots && burst.addr == plane_base(next_slot[uv], uv)) begin
      group = '0;
      group.slot = next_slot[uv];
      group.uv = uv;
      group.start_cycle = burst.aw_cycle;
      group.crc = 32'hFFFF_FFFF;
      groups.push_back(group);
      index = groups.size() - 1;
      next_slot[uv]++;
    end
    if (index < 0) return 0;
    slot = groups[index].slot;
    if (burst.addr < plane_base(slot, uv)) return 0;
    offset = burst.addr - plane_base(slot, uv);
    if (offset >= plane_rows(slot, uv) * plane_stride(slot, uv)) return 0;
    if (offset % plane_stride(slot, uv) + beats * BEAT_BYTES > row_bytes(slot))
      fail($sformatf(
           "%s burst at %h of %0d beats runs past the row end", plane_name(uv), burst.addr, beats));
    if (groups[index].claimed)
      fail($sformatf("%s burst at %h arrived after the frame's record", plane_name(uv), burst.addr
           ));
    if (light) stream_plane(index, burst, offset);
    else
      for (int beat = 0; beat < int'(beats); beat++) begin
        for (int lane = 0; lane < int'(BEAT_BYTES); lane++) begin
          key = (longint'(index) << 32) | (offset + beat * BEAT_BYTES + lane);
          if (image.exists(key))
            fail($sformatf(
                 "%s byte at %h written twice in one frame",
                 plane_name(
                     uv
                 ),
                 burst.addr + beat * BEAT_BYTES + lane
                 ));
          image[key] = burst.data[beat][8*lane+:8];
        end
      end
    groups[index].bytes += beats * BEAT_BYTES;
    if (burst.b_cycle > groups[index].last_b_cycle) groups[index].last_b_cycle = burst.b_cycle;
    if (burst.resp[1]) groups[index].error_seen = 1;
    plane_bursts++;
    return 1;
  endfunction

  // Fold a burst into the running CRC of its plane; the bursts of a plane
  // must then come in address order, row after row
  function automatic void stream_plane(input int index, input burst_t burst,
                                       input longint unsigned offset);
    int unsigned slot;
    int unsigned stride;
    logic [31:0] crc;
    logic [7:0] value;
    slot   = groups[index].slot;
    stride = plane_stride(slot, groups[index].uv);
    if (offset != groups[index].next_offset)
      fail($sformatf(
           "%s burst at %h is out of order, expected offset %0d",
           plane_name(
               groups[index].uv
           ),
           burst.addr,
           groups[index].next_offset
           ));
    crc = groups[index].crc;
    for (int beat = 0; beat <= int'(burst.len); beat++)
    for (int lane = 0; lane < int'(BEAT_BYTES); lane++) begin
      value = burst.data[beat][8*lane+:8];
      crc   = crc_table[crc[7:0]^value] ^ (crc >> 8);
    end
    groups[index].crc = crc;
    groups[index].next_offset = offset + (burst.len + 1) * BEAT_BYTES;
    if (groups[index].next_offset % stride == row_bytes(slot))
      groups[index].next_offset += stride - row_bytes(slot);
  endfunction

  // Place a statistics burst into its block; returns 0 if it is in none
  function automatic bit take_stats(input burst_t burst);
    int index;
    int unsigned slot;
    longint unsigned offset;
    longint unsigned key;
    group_t group;

    // Start a block at its base address. A partial block may be absent, so
    // the search goes on past it, and past it for good once its record is in,
    // but never past a block that is owed.
    for (int candidate = next_stats_slot; candidate < int'(slots); candidate++) begin
      if (slot_stats[candidate] == STATS_NONE) continue;
      if (slot_stats[candidate] == STATS_PARTIAL && slot_recorded[candidate]) continue;
      if (burst.addr == slot_stats_base[candidate]) begin
        group = '0;
        group.slot = candidate;
        group.start_cycle = burst.aw_cycle;
        stats_groups.push_back(group);
        next_stats_slot = candidate + 1;
        break;
      end
      if (slot_stats[candidate] == STATS_WRITTEN) break;
    end
    index = stats_groups.size() - 1;
    if (index < 0) return 0;
    slot = stats_groups[index].slot;
    if (burst.addr < slot_stats_base[slot] || burst.addr >= slot_stats_base[slot] + STATS_BYTES)
      return 0;
    offset = burst.addr - slot_stats_base[slot];
    if (offset + (burst.len + 1) * BEAT_BYTES > STATS_BYTES)
      fail($sformatf("statistics burst at %h runs past the block", burst.addr));
    if (stats_groups[index].claimed)
      fail($sformatf("statistics burst at %h arrived after the frame's record", burst.addr));
    for (int beat = 0; beat <= int'(burst.len); beat++)
    for (int lane = 0; lane < int'(BEAT_BYTES); lane++) begin
      key = (longint'(index) << 32) | (offset + beat * BEAT_BYTES + lane);
      if (stats_image.exists(key))
        fail($sformatf(
             "statistics byte at %h written twice in one frame",
             burst.addr + beat * BEAT_BYTES + lane
             ));
      stats_image[key] = burst.data[beat][8*lane+:8];
    end
    stats_groups[index].bytes += (burst.len + 1) * BEAT_BYTES;
    if (burst.b_cycle > stats_groups[index].last_b_cycle)
      stats_groups[index].last_b_cycle = burst.b_cycle;
    if (burst.resp[1]) stats_groups[index].error_seen = 1;
    stats_bursts++;
    return 1;
  endfunction

  // Compare a statistics block with the model; returns the CRC of its bytes
  function automatic logic [31:0] check_stats(input int index, input logic [31:0] frame_count,
                                              input int unsigned slot);
    string file;
    logic [31:0] crc;
    logic [7:0] seen;
    int unsigned mismatches;
    longint unsigned key;
    file = $sformatf("%s/stats_%0d.hex", directory, slot);
    if (read_hex(file, expected) != int'(STATS_BYTES)) begin
      fail($sformatf("%s does not hold %0d bytes", file, STATS_BYTES));
      return 32'd0;
    end
    if (stats_groups[index].bytes != STATS_BYTES)
      fail($sformatf(
           "frame %0d wrote %0d statistics bytes, expected %0d",
           frame_count,
           stats_groups[index].bytes,
           STATS_BYTES
           ));
    crc = 32'hFFFF_FFFF;
    mismatches = 0;
    for (int offset = 0; offset < int'(STATS_BYTES); offset++) begin
      key  = (longint'(index) << 32) | longint'(offset);
      seen = stats_image.exists(key) ? stats_image[key] : 8'hxx;
      if (stats_image.exists(key)) crc = crc32_byte(crc, seen);
      if (seen !== expected[offset][7:0]) begin
        if (mismatches < 8)
          $display(
              "scoreboard: frame %0d statistics byte %0d (word %0d) is %h, expected %h",
              frame_count,
              offset,
              offset / 4,
              seen,
              expected[offset][7:0]
          );
        mismatches++;
      end
    end
    if (mismatches != 0)
      fail($sformatf(
           "frame %0d statistics block differs from the model in %0d bytes", frame_count, mismatches
           ));
    stats_blocks++;
    return ~crc;
  endfunction

  // Compare the prefix of a block ended early with the model. The bytes
  // written must start at the base without a gap, stop short of the end and
  // differ from the model in at most the two bits of an injected flip.
  function automatic void check_partial_stats(input int index, input logic [31:0] frame_count,
                                              input int unsigned slot);
    string file;
    int unsigned written;
    int unsigned bits;
    longint unsigned key;
    file = $sformatf("%s/stats_%0d.hex", directory, slot);
    if (read_hex(file, expected) != int'(STATS_BYTES)) begin
      fail($sformatf("%s does not hold %0d bytes", file, STATS_BYTES));
      return;
    end
    written = stats_groups[index].bytes;
    if (written >= STATS_BYTES)
      fail($sformatf("frame %0d wrote its whole statistics block after the error", frame_count));
    bits = 0;
    for (int offset = 0; offset < int'(written) && offset < int'(STATS_BYTES); offset++) begin
      key = (longint'(index) << 32) | longint'(offset);
      if (!stats_image.exists(key)) begin
        fail($sformatf("frame %0d statistics block has a gap at byte %0d", frame_count, offset));
        return;
      end
      bits += $countones(stats_image[key] ^ expected[offset][7:0]);
    end
    $display("scoreboard: frame %0d wrote %0d of %0d statistics bytes, %0d bits off the model",
             frame_count, written, STATS_BYTES, bits);
    if (bits > 2)
      fail(
          $sformatf(
          "frame %0d partial statistics block differs from the model in %0d bits", frame_count, bits
          ));
  endfunction

  function automatic int find_stats(input int unsigned slot);
    foreach (stats_groups[index]) if (stats_groups[index].slot == slot) return index;
    return -1;
  endfunction

  // Oldest unclaimed group of a plane issued before a record
  function automatic int claim(input bit uv, input longint unsigned limit_cycle);
    foreach (groups[index])
    if (!groups[index].claimed && groups[index].uv == uv &&
          groups[index].start_cycle < limit_cycle) begin
      groups[index].claimed = 1;
      return index;
    end
    return -1;
  endfunction

  // CRC-32 of the captured rows in address order, padding excluded
  function automatic logic [31:0] group_crc(input int index);
    logic [31:0] crc;
    int unsigned slot;
    longint unsigned key;
    crc = 32'hFFFF_FFFF;
    if (index < 0) return 32'd0;
    if (light) return ~groups[index].crc;
    slot = groups[index].slot;
    for (int row = 0; row < int'(plane_rows(slot, groups[index].uv)); row++)
    for (int column = 0; column < int'(row_bytes(slot)); column++) begin
      key = (longint'(index) << 32) | longint'(row * plane_stride(slot, groups[index].uv) + column);
      if (image.exists(key)) crc = crc32_byte(crc, image[key]);
    end
    return ~crc;
  endfunction

  // Compare a complete plane with the model
  function automatic void compare_plane(input int index, input int unsigned slot, input bit uv);
    string file;
    int unsigned size;
    int unsigned mismatches;
    longint unsigned key;
    logic [7:0] seen;
    size = plane_rows(slot, uv) * row_bytes(slot);
    if (index < 0) begin
      fail($sformatf("frame %0d wrote no %s plane", slot_count[slot], plane_name(uv)));
      return;
    end
    if (groups[index].slot != slot)
      fail($sformatf(
           "frame %0d took the %s data of expected frame %0d",
           slot_count[slot],
           plane_name(
               uv
           ),
           groups[index].slot
           ));
    if (groups[index].bytes != size)
      fail($sformatf(
           "frame %0d wrote %0d %s bytes, expected %0d",
           slot_count[slot],
           groups[index].bytes,
           plane_name(
               uv
           ),
           size
           ));
    if (light) return;
    file = $sformatf("%s/%s_%0d.hex", directory, plane_name(uv).tolower(), slot);
    if (read_hex(file, expected) != int'(size)) begin
      fail($sformatf("%s does not hold %0d bytes", file, size));
      return;
    end
    mismatches = 0;
    for (int row = 0; row < int'(plane_rows(slot, uv)); row++)
    for (int column = 0; column < int'(row_bytes(slot)); column++) begin
      key  = (longint'(index) << 32) | longint'(row * plane_stride(slot, uv) + column);
      seen = image.exists(key) ? image[key] : 8'hxx;
      if (seen !== expected[row*row_bytes(slot)+column][7:0]) begin
        if (mismatches < 8)
          $display(
              "scoreboard: frame %0d %s row %0d byte %0d is %h, expected %h",
              slot_count[slot],
              plane_name(
                  uv
              ),
              row,
              column,
              seen,
              expected[row*row_bytes(
                  slot
              )+column][7:0]
          );
        mismatches++;
      end
    end
    if (mismatches != 0)
      fail($sformatf(
           "frame %0d %s plane differs from the model in %0d bytes",
           slot_count[slot],
           plane_name(
               uv
           ),
           mismatches
           ));
  endfunction

  // Check one metadata record against the model and the captured planes
  function automatic void take_record(input burst_t burst);
    logic [7:0] bytes[RECORD_BYTES];
    logic [31:0] words[8];
    logic [31:0] expected_words[8];
    int slot;
    int y_group, uv_group, stats_group;
    logic [31:0] y_crc, uv_crc, stats_crc;
    logic [7:0] mask;
    string file;
    for (int index = 0; index < int'(RECORD_BYTES); index++)
    bytes[index] = burst.data[index/BEAT_BYTES][8*(index%BEAT_BYTES)+:8];
    for (int word = 0; word < 8; word++)
    words[word] = {bytes[4*word+3], bytes[4*word+2], bytes[4*word+1], bytes[4*word]};
    records++;
    last_status = words[1];
    last_flags  = words[5];
    if (burst.len != 8'd1) fail($sformatf("record at %h has %0d beats", burst.addr, burst.len + 1));
    if (burst.resp[1]) $display("scoreboard: record at %h was answered with an error", burst.addr);

    slot = -1;
    for (int index = 0; index < int'(slots); index++)
    if (slot_count[index] == words[0] && !slot_recorded[index]) begin
      slot = index;
      break;
    end
    if (slot < 0) begin
      fail($sformatf(
           "record at %h for frame %0d matches no expected frame or is a second one",
           burst.addr,
           words[0]
           ));
      return;
    end
    slot_recorded[slot] = 1;
    if (burst.addr != slot_meta[slot])
      fail($sformatf("record of frame %0d at %h, expected %h", words[0], burst.addr, slot_meta[slot]
           ));

    // Claim the planes and check the record came after their responses
    y_group  = claim(0, burst.aw_cycle);
    uv_group = claim(1, burst.aw_cycle);
    if (y_group < 0 && next_slot[0] == slot) next_slot[0]++;
    if (uv_group < 0 && next_slot[1] == slot) next_slot[1]++;
    if (y_group >= 0 && groups[y_group].last_b_cycle >= burst.aw_cycle)
      fail($sformatf("record of frame %0d issued before its Y responses", words[0]));
    if (uv_group >= 0 && groups[uv_group].last_b_cycle >= burst.aw_cycle)
      fail($sformatf("record of frame %0d issued before its UV responses", words[0]));

    // Compare the record with the model
    file = $sformatf("%s/rec_%0d.hex", directory, slot);
    if (read_hex(file, expected_record) != int'(RECORD_BYTES)) begin
      fail($sformatf("%s does not hold a record", file));
      return;
    end
    if (slot_grid_choice[slot]) check_grid(slot, words[0], words[1]);
    for (int index = 0; index < int'(RECORD_BYTES); index++) begin
      if (slot_aborted[slot] && index >= 8 && index < 16) continue;
      mask = record_mask(slot, index);
      if ((bytes[index] & mask) !== (expected_record[index][7:0] & mask)) begin
        fail($sformatf(
             "record of frame %0d byte %0d is %h, expected %h",
             words[0],
             index,
             bytes[index],
             expected_record[index][7:0]
             ));
        for (int word = 0; word < 8; word++)
        expected_words[word] = {
          expected_record[4*word+3][7:0],
          expected_record[4*word+2][7:0],
          expected_record[4*word+1][7:0],
          expected_record[4*word][7:0]
        };
        $display("scoreboard:   written  %s", describe_record(words));
        $display("scoreboard:   expected %s", describe_record(expected_words));
        break;
      end
    end
    if (words[REC_GEOMETRY_WORD][GEOM_REF_USED]) reference_records++;
    if (words[REC_GEOMETRY_WORD][GEOM_REF_FAILED]) reference_failed_records++;

    // Check the CRCs against the captured bytes; an aborted record has none
    y_crc  = group_crc(y_group);
    uv_crc = group_crc(uv_group);
    if (!slot_aborted[slot] && words[2] !== y_crc)
      fail(
          $sformatf(
          "record of frame %0d gives Y CRC %h, the bytes written give %h", words[0], words[2], y_crc
          ));
    if (!slot_aborted[slot] && words[3] !== uv_crc)
      fail($sformatf(
           "record of frame %0d gives UV CRC %h, the bytes written give %h",
           words[0],
           words[3],
           uv_crc
           ));

    // Check the statistics block and its CRC word
    stats_group = find_stats(slot);
    if (slot_stats[slot] == STATS_WRITTEN && stats_group < 0)
      fail($sformatf("frame %0d wrote no statistics block", words[0]));
    if (slot_stats[slot] == STATS_PARTIAL && stats_group < 0)
      $display("scoreboard: frame %0d wrote none of its statistics block", words[0]);
    if (stats_group >= 0) begin
      stats_groups[stats_group].claimed = 1;
      if (stats_groups[stats_group].last_b_cycle >= burst.aw_cycle)
        fail($sformatf("record of frame %0d issued before its statistics responses", words[0]));
    end
    if (stats_group >= 0 && slot_stats[slot] == STATS_PARTIAL)
      check_partial_stats(stats_group, words[0], slot);
    else if (stats_group >= 0) begin
      stats_crc = check_stats(stats_group, words[0], slot);
      if (words[1][REC_STATS] && words[7] !== stats_crc)
        fail($sformatf(
             "record of frame %0d gives statistics CRC %h, the bytes written give %h",
             words[0],
             words[7],
             stats_crc
             ));
    end

    if (slot_aborted[slot]) begin
      aborted_records++;
      if (!words[1][REC_ABORTED]) fail($sformatf("frame %0d is not marked aborted", words[0]));
    end else begin
      good_records++;
      compare_plane(y_group, slot, 0);
      compare_plane(uv_group, slot, 1);
    end
    $display(
        "scoreboard: frame %0d record status %h flags %h CRC %h %h statistics %h reference %b%b, %0d failures so far",
        words[0], words[1], words[5], words[2], words[3], words[7],
        words[REC_GEOMETRY_WORD][GEOM_REF_FAILED], words[REC_GEOMETRY_WORD][GEOM_REF_USED],
        failures);
  endfunction

  // Route one answered burst
  function automatic void take(input burst_t burst);
    logic [39:0] meta_base;
    if (slots == 0) begin
      fail($sformatf("burst at %h before any expectation was loaded", burst.addr));
      return;
    end
    meta_base = slot_meta[0] - 40'((slot_count[0] % META_SLOTS) * RECORD_BYTES);
    if (burst.addr >= meta_base && burst.addr < meta_base + META_SLOTS * RECORD_BYTES) begin
      if (burst.addr[4:0] != 5'd0) fail($sformatf("record at %h is not aligned", burst.addr));
      take_record(burst);
    end else if (!take_stats(burst) && !take_plane(burst, 0) && !take_plane(burst, 1)) begin
      fail($sformatf(
           "burst at %h of %0d beats is outside every plane and record", burst.addr, burst.len + 1
           ));
    end
  endfunction

  // Compare the complete planes that still wait for their record, so that a
  // test that ends without a record still tells whether the data was right
  function automatic void check_waiting_planes();
    int unsigned failures_before;
    int unsigned size;
    foreach (groups[index]) begin
      if (groups[index].claimed || slot_aborted[groups[index].slot]) continue;
      $display("scoreboard: %s plane of expected frame %0d without a record, %0d bytes",
               plane_name(groups[index].uv), slot_count[groups[index].slot], groups[index].bytes);
      size = plane_rows(groups[index].slot, groups[index].uv) * row_bytes(groups[index].slot);
      if (groups[index].bytes != size) continue;
      failures_before = failures;
      compare_plane(index, groups[index].slot, groups[index].uv);
      if (failures == failures_before) $display("scoreboard: that plane matches the model");
    end
  endfunction

  // Forget every frame after a reset of the block; frame counts start again
  function automatic void restart();
    groups.delete();
    image.delete();
    next_slot = '{0, 0};
    stats_groups.delete();
    stats_image.delete();
    next_stats_slot = 0;
    for (int index = 0; index < int'(slots); index++) slot_recorded[index] = 0;
    records = 0;
    $display("scoreboard: restarted after reset");
  endfunction

  // Report frames still without a record
  function automatic int unsigned missing_records();
    int unsigned missing;
    missing = 0;
    for (int index = 0; index < int'(slots); index++) if (!slot_recorded[index]) missing++;
    return missing;
  endfunction

endmodule
