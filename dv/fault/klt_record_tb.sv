// Record attribution testbench

`timescale 1ns / 1ps

module klt_record_tb;
  import klt_tb_pkg::*;

  localparam logic [15:0] REG_SHADING_WORD = 16'h4000;
  localparam int unsigned FLT_ECC_DATA_BIT = 2;
  localparam int unsigned PAIR_LIMIT = 16;
  localparam int unsigned APPLY_LIMIT = 2000;
  localparam int unsigned CORRECTED_OFFSET = 16;
  localparam int unsigned TARGETS = 15;
  localparam int unsigned FLT_COUNTER_BIT = 9;
  localparam int unsigned COUNTER_TARGETS = 4;
  localparam int unsigned BIT_FIELD_END = 256;
  localparam int unsigned STATS_BYTES = 4096;

  // Injection targets by name
  localparam int unsigned WORKING = 0;
  localparam int unsigned SHADING_STAGING = 1;
  localparam int unsigned GAMMA_STAGING = 2;
  localparam int unsigned ELASTIC = 3;
  localparam int unsigned GREEN_ROW = 5;
  localparam int unsigned CHROMA_ROW = 8;
  localparam int unsigned SHADING_ACTIVE = 9;
  localparam int unsigned GAMMA_ACTIVE = 10;
  localparam int unsigned Y_FIFO = 11;
  localparam int unsigned UV_FIFO = 12;
  localparam int unsigned ZONE_BANK = 13;
  localparam int unsigned STATS_FIFO = 14;

  klt_tb_harness h (.extra_detect(1'b0));

  // ------------------------------------------------------------------
  // Expectations from the generator

  // Corrected-count bounds of each record, -1 for no upper bound
  int count_low [int unsigned];
  int count_high[int unsigned];

  task automatic load_counts();
    string file_name;
    int file;
    int unsigned frame;
    int low, high;
    file_name = {h.vector_directory, "/corrections.txt"};
    file = $fopen(file_name, "r");
    if (file == 0) $fatal(1, "cannot open %s", file_name);
    while ($fscanf(
        file, "%d %d %d\n", frame, low, high
    ) == 3) begin
      count_low[frame]  = low;
      count_high[frame] = high;
    end
    $fclose(file);
    $display("corrected: bounds for %0d records", count_low.num());
  endtask

  // ------------------------------------------------------------------
  // Write channel watch

  // Frame under watch: its slot, the bytes the model gives it, and the
  // first beat that differs from them
  int watch_slot = -1;
  logic [31:0] watch_count = 0;
  bit watch_open = 0;
  logic [31:0] model_y[$];
  logic [31:0] model_uv[$];
  logic [31:0] model_stats[$];
  bit flipped_seen = 0;
  longint unsigned flipped_cycle = 0;
  logic [39:0] flipped_addr = 0;
  int unsigned flipped_bits = 0;
  longint unsigned ahead_taken = 0;
  bit ahead_valid = 0;
  longint unsigned plane_taken[3][$];
  longint unsigned plane_bytes_shown = 0;
  longint unsigned planes_issued = 0;
  bit planes_issued_valid = 0;
  longint unsigned pair_risen = 0;
  bit pair_risen_valid = 0;
  int unsigned late_bursts = 0;
  int unsigned watch_bursts = 0;

  // Check the corrected count against its bounds; a count that is only
  // bounded is copied into the expectation for the scoreboard
  function automatic void take_record(input record_t record);
    int slot;
    int low, high;
    logic [31:0] count;
    count = record.words[0];
    $display("record: frame %0d status %h corrected %0d flags %h", count, record.words[1],
             record.words[4], record.words[5]);
    if (watch_open && count == watch_count) watch_open = 0;
    slot = h.expected_slot(count);
    if (slot < 0 || !count_low.exists(count)) return;
    low  = count_low[count];
    high = count_high[count];
    if (int'(record.words[4]) < low || (high >= 0 && int'(record.words[4]) > high))
      tb_error($sformatf(
               "record of frame %0d counts %0d corrections, expected %0d to %0d",
               count,
               record.words[4],
               low,
               high
               ));
    else if (low != high) h.patch_record(slot, CORRECTED_OFFSET, record.words[4]);
  endfunction

  function automatic bit in_range(input logic [39:0] addr, input logic [39:0] base,
                                  input longint unsigned size);
    return addr >= base && addr < base + 40'(size);
  endfunction

  // Model byte of the watched frame at an address, or -1 outside it
  function automatic int model_byte(input logic [39:0] addr);
    longint unsigned offset;
    int unsigned stride, row_bytes, row, column;
    int slot;
    slot = watch_slot;
    row_bytes = h.scoreboard.row_bytes(slot);
    for (int uv = 0; uv < 2; uv++) begin
      stride = h.scoreboard.plane_stride(slot, uv);
      if (!in_range(
              addr, h.scoreboard.plane_base(slot, uv), h.scoreboard.plane_rows(slot, uv) * stride
          ))
        continue;
      offset = addr - h.scoreboard.plane_base(slot, uv);
      row = int'(offset / stride);
      column = int'(offset % stride);
      if (column >= row_bytes) return -1;
      if (uv == 0) return int'(model_y[row*row_bytes+column][7:0]);
      return int'(model_uv[row*row_bytes+column][7:0]);
    end
    if (in_range(addr, h.scoreboard.slot_stats_base[slot], STATS_BYTES))
      return int'(model_stats[addr-h.scoreboard.slot_stats_base[slot]][7:0]);
    return -1;
  endfunction

  function automatic bit watched_address(input logic [39:0] addr);
    return watch_slot >= 0 && model_byte(addr) >= 0;
  endfunction

  // Plane of a watched address: 0 Y, 1 UV, 2 statistics
  function automatic int plane_of(input logic [39:0] addr);
    for (int uv = 0; uv < 2; uv++)
    if (in_range(
            addr,
            h.scoreboard.plane_base(
                watch_slot, uv
            ),
            h.scoreboard.plane_rows(
                watch_slot, uv
            ) * h.scoreboard.plane_stride(
                watch_slot, uv)
        ))
      return uv;
    return 2;
  endfunction

  function automatic longint unsigned plane_bytes();
    return longint'(h.scoreboard.row_bytes(watch_slot)) *
        (h.scoreboard.plane_rows(watch_slot, 0) + h.scoreboard.plane_rows(watch_slot, 1));
  endfunction

  // Compare one beat of the watched frame with the model
  function automatic void check_beat(input logic [39:0] addr, input watch_beat_t one_beat);
    int expected;
    int unsigned bits;
    int plane;
    bits  = 0;
    plane = plane_of(addr);
    for (int lane = 0; lane < int'(BEAT_BYTES); lane++) begin
      expected = model_byte(addr + 40'(lane));
      if (expected < 0) return;
      bits += $countones(one_beat.data[8*lane+:8] ^ 8'(expected));
    end
    if (bits != 0 && !flipped_seen) begin
      flipped_seen  = 1;
      flipped_cycle = one_beat.shown;
      flipped_addr  = addr;
      flipped_bits  = bits;
      ahead_valid   = plane_taken[plane].size() != 0;
      if (ahead_valid) ahead_taken = plane_taken[plane][$];
      $display("watch: beat at %h differs from the model in %0d bits, shown at cycle %0d", addr,
               bits, one_beat.shown);
    end
    plane_taken[plane].push_back(one_beat.taken);
  endfunction

  // Count the watched frame's bursts as they are shown, and note the rise
  // of the fault pair while it is under watch
  always @(posedge h.clk) begin
    if (h.rst_n === 1'b1 && watch_open) begin
      if (h.m_axi_awvalid === 1'b1 && !h.aw_waiting && watched_address(h.m_axi_awaddr)) begin
        watch_bursts++;
        if (plane_of(h.m_axi_awaddr) < 2) begin
          plane_bytes_shown += (h.m_axi_awlen + 1) * BEAT_BYTES;
          if (plane_bytes_shown == plane_bytes()) begin
            planes_issued = h.cycle;
            planes_issued_valid = 1;
          end
        end
        if (pair_risen_valid && h.cycle > pair_risen) begin
          late_bursts++;
          tb_error($sformatf(
                   "burst at %h of frame %0d shown %0d cycles after the fault pair rose",
                   h.m_axi_awaddr,
                   watch_count,
                   h.cycle - pair_risen
                   ));
        end
      end
      if (!pair_risen_valid && h.fault_p === 1'b1) begin
        pair_risen = h.cycle;
        pair_risen_valid = 1;
      end
    end
  end

  // Take records and compare the watched frame's beats
  always @(h.written) begin
    watch_burst_t burst;
    while (h.written_q.size() != 0) begin
      burst = h.written_q.pop_front();
      if (burst.record) take_record(h.record_of(burst));
      else if (watch_slot >= 0 && watch_open)
        for (int index = 0; index < int'(burst.address.beats); index++)
        check_beat(burst.address.addr + 40'(index * BEAT_BYTES), burst.beat[index]);
    end
  end

  // ------------------------------------------------------------------
  // Common steps

  function automatic logic [31:0] inject_word(input bit arm_bit, input bit double_flip,
                                              input int unsigned target,
                                              input int unsigned bit_index);
    return 32'(arm_bit) | (32'(double_flip) << 1) | (32'(target) << 8) | (32'(bit_index) << 16);
  endfunction

  function automatic logic [31:0] inject_counter(input bit arm_bit, input int unsigned target,
                                                 input int unsigned bit_index);
    return 32'(arm_bit) | (32'(KIND_COUNTER) << 1) | (32'(target) << 8) | (32'(bit_index) << 16);
  endfunction

  task automatic arm(input int unsigned target, input bit double_flip,
                     input int unsigned bit_index);
    h.apb.write(REG_INJ_CTRL, inject_word(1'b1, double_flip, target, bit_index));
    $display("inject: target %0d %s flip of bit %0d armed at cycle %0d, sensor frame %0d line %0d",
             target, double_flip ? "double" : "single", bit_index, h.cycle, h.sof_count,
             h.beat_line);
  endtask

  task automatic check_applied(input string when);
    logic [31:0] inj;
    h.apb.read(REG_INJ_CTRL, inj);
    if (inj[0]) tb_error($sformatf("INJ_CTRL %h: the flip was not applied %s", inj, when));
    else $display("inject: INJ_CTRL %h, flip applied %s", inj, when);
  endtask

  // Poll until ARM clears, for a flip that lands while the sensor runs
  task automatic wait_applied(input int unsigned limit);
    logic [31:0] inj;
    longint unsigned started;
    started = h.cycle;
    do begin
      h.apb.read(REG_INJ_CTRL, inj);
      if (h.cycle - started > limit) begin
        tb_error($sformatf("INJ_CTRL %h: the flip was not applied in %0d cycles", inj, limit));
        return;
      end
    end while (inj[0]);
    $display("inject: applied by cycle %0d, sensor frame %0d line %0d", h.cycle, h.sof_count,
             h.beat_line);
  endtask

  // Cycles from an APB write of a staging word to the scrubber's report, as
  // the generator gives them from the interface specification
  function automatic int unsigned scrub_found(input int unsigned target);
    case (target)
      WORKING: return h.param("register_found");
      SHADING_STAGING: return h.param("shading_found");
      default: return h.param("gamma_found");
    endcase
  endfunction

  // Rewrite one word with its own value, so that an armed flip lands in it
  longint unsigned rewritten = 0;

  task automatic rewrite(input logic [15:0] addr);
    logic [31:0] value;
    h.apb.read(addr, value);
    h.apb.write(addr, value);
    rewritten = h.cycle;
    $display("inject: word %h rewritten with %h at cycle %0d", addr, value, h.cycle);
  endtask

  // Hold the write channel so that a frame's words wait in the DMA
  task automatic hold_bus();
    h.mem.aw_drop_percent = 100;
    h.mem.w_drop_percent  = 100;
    $display("memory: AWREADY and WREADY held low from cycle %0d", h.cycle);
  endtask

  task automatic release_bus(input int unsigned drop_percent);
    h.mem.aw_drop_percent = drop_percent;
    h.mem.w_drop_percent  = drop_percent;
    $display("memory: released at cycle %0d, %0d%% ready drops, sensor frame %0d line %0d",
             h.cycle, drop_percent, h.sof_count, h.beat_line);
  endtask

  // Print the FIFO fill at the paths that the DMA specification gives
  task automatic report_fifos(input string when);
    $display("watch: Y FIFO %0d, UV FIFO %0d, statistics FIFO %0d words %s",
             h.dut.u_dma.data_count[0], h.dut.u_dma.data_count[1], h.dut.u_dma.data_count[2], when);
  endtask

  task automatic read_corrected(output logic [31:0] value);
    h.apb.read(REG_CORR_COUNT, value);
  endtask

  // The sum of the records' counts against CORR_COUNT
  task automatic check_count_sum(input logic [31:0] first_count, input int unsigned frames);
    logic [31:0] after;
    longint unsigned sum;
    read_corrected(after);
    sum = 0;
    for (int unsigned count = 1; count <= frames; count++) begin
      if (!h.records_seen.exists(count)) tb_error($sformatf("no record of frame %0d seen", count));
      else sum += h.records_seen[count].words[4];
    end
    $display("corrected: CORR_COUNT %0d before, %0d after, records of frames 1 to %0d count %0d",
             first_count, after, frames, sum);
    if (sum != longint'(after - first_count))
      tb_error($sformatf(
               "the records count %0d corrections, CORR_COUNT rose by %0d", sum, after - first_count
               ));
  endtask

  task automatic load_model_data();
    int y_bytes, uv_bytes, stats_bytes;
    y_bytes = read_hex({h.vector_directory, "/model_y.hex"}, model_y);
    uv_bytes = read_hex({h.vector_directory, "/model_uv.hex"}, model_uv);
    stats_bytes = read_hex({h.vector_directory, "/model_stats.hex"}, model_stats);
    if (y_bytes <= 0 || uv_bytes <= 0 || stats_bytes != int'(STATS_BYTES))
      $fatal(1, "cannot read the model data of the faulted frame in %s", h.vector_directory);
  endtask

  // ------------------------------------------------------------------
  // Double flip in a DMA FIFO word of the last frame in the DMA

  // A plane word can be read at the earliest when the word ahead of it in
  // its FIFO has left on W. A statistics word is read only after the frame's
  // last plane burst has been granted, one cycle before that burst is shown.
  task automatic report_latency(input int unsigned target, input longint rise,
                                input longint unsigned released);
    longint reference;
    string what;
    int plane;
    plane = target == STATS_FIFO ? 2 : target == UV_FIFO ? 1 : 0;
    reference = -1;
    if (flipped_seen)
      $display(
          "latency: flipped beat at %h (%0d bits off) shown on W %0d cycles before the pair rose",
          flipped_addr,
          flipped_bits,
          rise - longint'(flipped_cycle)
      );
    if (target == STATS_FIFO) begin
      if (planes_issued_valid) reference = longint'(planes_issued) - 1;
      what = "the grant of the last plane burst";
    end else if (flipped_seen && ahead_valid) begin
      reference = longint'(ahead_taken);
      what = "the word ahead of the flipped word left on W";
    end else begin
      // The flipped word never left: take the last word of its plane that
      // left before the pair rose
      for (int index = 0; index < plane_taken[plane].size(); index++)
      if (longint'(plane_taken[plane][index]) <= rise)
        reference = longint'(plane_taken[plane][index]);
      what = "the last word of the plane left on W before the pair rose";
    end
    if (reference < 0) begin
      tb_error($sformatf(
               "latency: no reference for target %0d; the pair rose %0d cycles after the release",
               target,
               rise - longint'(released)
               ));
      return;
    end
    $display("latency: pair %0d cycles after %s (%0d after the release)", rise - reference, what,
             rise - longint'(released));
    if (rise - reference > longint'(PAIR_LIMIT))
      tb_error($sformatf("the fault pair rose %0d cycles after %s", rise - reference, what));
  endtask

  task automatic test_fifo_double();
    int unsigned target;
    int unsigned flip_bit;
    int unsigned arm_delay;
    longint unsigned armed;
    longint unsigned released;
    longint rise;
    logic [31:0] corrected_before;
    target = h.param("target");
    flip_bit = h.param("flip_bit");
    arm_delay = h.param("arm_delay");
    load_model_data();
    h.set_bus_load();
    h.bring_up(0);

    // Frame 1 runs clean
    h.send(0);
    h.wait_records(1, RECORD_LIMIT);
    h.load_registers(1);
    h.commit();
    read_corrected(corrected_before);

    // Frame 2 drains into the DMA and waits there with the flip
    watch_slot  = 1;
    watch_count = 2;
    watch_open  = 1;
    hold_bus();
    if (target == STATS_FIFO) begin
      h.send(1);
      h.wait_cycles(h.param("drain"));
      arm(target, 1'b1, flip_bit);
      armed = h.cycle;
    end else begin
      fork
        h.send(1);
        begin
          wait (h.sof_count == 2 && h.beat_line == h.sensor.height);
          h.wait_cycles(arm_delay);
          arm(target, 1'b1, flip_bit);
          armed = h.cycle;
          report_fifos("at the arming");
        end
      join
      h.wait_cycles(h.param("drain"));
      check_applied("while the bus is held");
      report_fifos("before the release");
    end
    if (h.rises_after(armed) != 0) tb_error("the fault pair rose before the FIFO was read");
    if (h.scoreboard.records != 1)
      tb_error($sformatf("%0d records while the bus was held", h.scoreboard.records));

    // Let the DMA read the words
    released = h.cycle;
    release_bus(0);
    h.wait_records(2, RECORD_LIMIT);
    if (target == STATS_FIFO) check_applied("after the readout");

    // Time the pair from the earliest cycle in which the word can be read
    rise = h.first_rise_after(armed);
    if (rise < 0) tb_error("the fault pair never rose");
    else report_latency(target, rise, released);
    $display("watch: %0d bursts of frame 2 shown, %0d after the pair rose", watch_bursts,
             late_bursts);
    h.check_fault(FLT_ECC_DATA_BIT);
    h.load_registers(0);
    h.commit();

    // Frames 3 and 4 after the recovery, at the harness load
    h.wait_status(STATUS_RECOVERING, 1'b0, 1000);
    h.set_bus_load();
    h.send(2);
    h.wait_records(3, RECORD_LIMIT);
    h.wait_pair_clear(2000);
    h.send(3);
    h.wait_records(4, RECORD_LIMIT);
    h.check_faults_exactly(32'd1 << FLT_ECC_DATA_BIT, "after the recovery");
    if (h.rises_after(armed) != 1)
      tb_error($sformatf("the fault pair rose %0d times after the flip", h.rises_after(armed)));
    h.clear_faults();
    h.check_no_faults("after the clear");
    check_count_sum(corrected_before, 4);
  endtask

  // ------------------------------------------------------------------
  // Single flips in every store class, attributed to their records

  task automatic test_corrections();
    logic [31:0] corrected_start;
    logic [31:0] corrected_now;
    int unsigned single_bit;
    single_bit = h.param("single_bit");
    load_counts();
    h.set_bus_load();
    h.bring_up(0);
    read_corrected(corrected_start);

    // Frame 1 runs clean
    h.send(0);
    h.wait_records(1, RECORD_LIMIT);

    // A working register corrected between frames belongs to frame 2
    arm(WORKING, 1'b0, single_bit);
    rewrite(REG_COLOR_CTRL);
    check_applied("at the APB write");
    h.wait_until(rewritten + scrub_found(WORKING));
    read_corrected(corrected_now);
    $display("corrected: CORR_COUNT %0d between frames 1 and 2", corrected_now);
    if (corrected_now - corrected_start != 1)
      tb_error($sformatf(
               "CORR_COUNT rose by %0d between frames, expected 1", corrected_now - corrected_start
               ));
    h.send(1);
    h.wait_records(2, RECORD_LIMIT);

    // Frame 3 waits in the DMA with a Y and a UV flip
    hold_bus();
    arm(Y_FIFO, 1'b0, single_bit);
    fork
      h.send(2);
      begin
        wait_applied(APPLY_LIMIT * 4);
        arm(UV_FIFO, 1'b0, single_bit);
        wait_applied(APPLY_LIMIT * 4);
      end
    join
    h.wait_cycles(h.param("drain"));

    // Frame 4 runs through the pixel units with an elastic buffer, a green
    // row, a zone and a chroma row flip, and frame 3 leaves the DMA meanwhile
    arm(ELASTIC, 1'b0, single_bit);
    fork
      h.send(3);
      begin
        wait (h.sof_count == 4 && h.beat_line >= 1);
        check_applied("at the first beat");
        arm(GREEN_ROW, 1'b0, single_bit);
        wait_applied(APPLY_LIMIT);
        arm(ZONE_BANK, 1'b0, single_bit);
        wait_applied(APPLY_LIMIT * 4);
        arm(CHROMA_ROW, 1'b0, single_bit);
        wait_applied(APPLY_LIMIT * 4);
        release_bus(25);
      end
    join
    h.wait_records(4, RECORD_LIMIT);

    // Frame 5 waits in the DMA and takes a statistics FIFO flip while frame
    // 6 runs with an elastic buffer flip. Both counts are exact, so a
    // readout correction counted in the frame in flight shows.
    hold_bus();
    h.send(4);
    h.wait_cycles(h.param("drain"));
    arm(ELASTIC, 1'b0, single_bit);
    fork
      h.send(5);
      begin
        wait (h.sof_count == 6 && h.beat_line >= 1);
        check_applied("at the first beat");
        arm(STATS_FIFO, 1'b0, single_bit);
        wait (h.beat_line >= 13);
        release_bus(25);
      end
    join
    h.wait_records(6, RECORD_LIMIT);
    check_applied("in the readout of frame 5");

    // An active gamma word, written by a commit, read in frame 7
    arm(GAMMA_ACTIVE, 1'b0, single_bit);
    h.commit();
    check_applied("at the commit");
    h.send(6);
    h.wait_records(7, RECORD_LIMIT);

    // A clean commit rewrites the active copies, so frame 8 counts nothing
    h.commit();
    h.send(7);
    h.wait_records(8, RECORD_LIMIT);

    check_count_sum(corrected_start, 8);
    h.check_no_faults("after the corrected flips");
    if (h.rise_cycles.size() != 0) tb_error("the fault pair rose for a corrected flip");
  endtask

  // ------------------------------------------------------------------
  // BIT at the codeword edge of every target

  int target_width[TARGETS];
  int highest_single[TARGETS];
  int highest_double[TARGETS];
  int target_fault[TARGETS];
  int single_order[$];
  int double_order[$];

  task automatic load_targets();
    string file_name;
    int file;
    int target, width, single_edge, double_edge, fault;
    int value;
    file_name = {h.vector_directory, "/targets.txt"};
    file = $fopen(file_name, "r");
    if (file == 0) $fatal(1, "cannot open %s", file_name);
    while ($fscanf(
        file, "%d %d %d %d %d\n", target, width, single_edge, double_edge, fault
    ) == 5) begin
      target_width[target]   = width;
      highest_single[target] = single_edge;
      highest_double[target] = double_edge;
      target_fault[target]   = fault;
    end
    $fclose(file);
    file_name = {h.vector_directory, "/order.txt"};
    file = $fopen(file_name, "r");
    if (file == 0) $fatal(1, "cannot open %s", file_name);
    for (int index = 0; index < h.param("singles"); index++) begin
      if ($fscanf(file, "%d", value) != 1) $fatal(1, "%s lists too few single flips", file_name);
      single_order.push_back(value);
    end
    for (int index = 0; index < h.param("doubles"); index++) begin
      if ($fscanf(file, "%d", value) != 1) $fatal(1, "%s lists too few double flips", file_name);
      double_order.push_back(value);
    end
    $fclose(file);
  endtask

  // An armed write one past the edge must end in PSLVERR and change nothing
  task automatic check_refused(input int unsigned target, input bit double_flip);
    logic [31:0] previous;
    logic [31:0] refused;
    logic [31:0] value;
    int unsigned edge_bit;
    edge_bit = double_flip ? highest_double[target] : highest_single[target];
    previous = inject_word(1'b0, double_flip, target, edge_bit);
    refused  = inject_word(1'b1, double_flip, target, edge_bit + 1);
    h.apb.write(REG_INJ_CTRL, previous);
    h.apb.expect_error(1'b1, REG_INJ_CTRL, refused, 4'hF);
    h.apb.read(REG_INJ_CTRL, value);
    if (value != previous)
      tb_error($sformatf(
               "target %0d %s, BIT %0d: INJ_CTRL reads %h after the refused write, expected %h",
               target,
               double_flip ? "double" : "single",
               edge_bit + 1,
               value,
               previous
               ));
  endtask

  // An armed write at the edge must be taken as written
  task automatic check_accepted(input int unsigned target, input bit double_flip);
    logic [31:0] armed;
    logic [31:0] value;
    bit error;
    armed = inject_word(1'b1, double_flip, target,
                        double_flip ? highest_double[target] : highest_single[target]);
    h.apb.access(1'b1, REG_INJ_CTRL, armed, 4'hF, value, error);
    if (error) tb_error($sformatf("INJ_CTRL write %h ended in PSLVERR", armed));
    h.apb.read(REG_INJ_CTRL, value);
    if (value != armed)
      tb_error($sformatf("INJ_CTRL reads %h after the write of %h", value, armed));
    h.apb.write(REG_INJ_CTRL, 32'd0);
  endtask

  task automatic test_inject_range();
    logic [31:0] corrected_start;
    logic [31:0] corrected_now;
    logic [31:0] corrected_before;
    int unsigned frame;
    int unsigned target;
    longint unsigned armed;
    load_counts();
    load_targets();
    h.set_bus_load();
    h.bring_up(0);
    read_corrected(corrected_start);

    // Refused and accepted writes of every target, with the block idle
    for (int index = 0; index < int'(TARGETS); index++) begin
      for (int kind = 0; kind < 2; kind++) begin
        check_refused(index, kind != 0);
        check_accepted(index, kind != 0);
      end
    end
    $display("range: %0d refused writes checked, %0d APB errors seen", 2 * TARGETS,
             h.apb.errors_seen);

    // Nothing may have been flipped
    h.send(0);
    h.wait_records(1, RECORD_LIMIT);
    read_corrected(corrected_now);
    if (corrected_now != corrected_start)
      tb_error($sformatf(
               "CORR_COUNT rose by %0d after the refused writes", corrected_now - corrected_start));
    h.check_no_faults("after the refused writes");

    // A single flip of the highest bit of every target, one frame each
    frame = 1;
    foreach (single_order[index]) begin
      target = single_order[index];
      read_corrected(corrected_before);
      arm(target, 1'b0, highest_single[target]);
      case (target)
        WORKING: begin
          rewrite(REG_COLOR_CTRL);
          check_applied("at the APB write");
          h.wait_until(rewritten + scrub_found(target));
        end
        SHADING_STAGING, GAMMA_STAGING: begin
          rewrite(target == SHADING_STAGING ? REG_SHADING_WORD : REG_GAMMA_BASE);
          check_applied("at the APB write");
          h.wait_until(rewritten + scrub_found(target));
        end
        SHADING_ACTIVE, GAMMA_ACTIVE: begin
          h.commit();
          check_applied("at the commit");
        end
        default: ;
      endcase
      h.send(frame);
      frame++;
      h.wait_records(frame, RECORD_LIMIT);
      check_applied($sformatf("in frame %0d", frame));
      read_corrected(corrected_now);
      $display(
          "range: target %0d, BIT %0d (codeword %0d bits), CORR_COUNT rose by %0d, record %0d",
          target, highest_single[target], target_width[target], corrected_now - corrected_before,
          h.records_seen.exists(frame) ? h.records_seen[frame].words[4] : 0);
      if (corrected_now == corrected_before)
        tb_error($sformatf(
                 "target %0d: the flip of BIT %0d was not counted", target, highest_single[target]
                 ));

      // Rewrite the active tables so later frames read clean copies
      if (target == SHADING_ACTIVE || target == GAMMA_ACTIVE) h.commit();
    end

    // A double flip of the two highest bits, in the frame that follows
    foreach (double_order[index]) begin
      target = double_order[index];
      h.clear_faults();
      arm(target, 1'b1, highest_double[target]);
      armed = h.cycle;
      h.send(frame);
      frame++;
      h.wait_records(frame, RECORD_LIMIT);
      check_applied($sformatf("in frame %0d", frame));
      h.check_fault(target_fault[target]);
      if (h.rises_after(armed) == 0)
        tb_error($sformatf("target %0d: the fault pair never rose", target));
      h.wait_status(STATUS_RECOVERING, 1'b0, 1000);
      h.send(frame);
      frame++;
      h.wait_records(frame, RECORD_LIMIT);
      h.wait_pair_clear(2000);
    end
    h.clear_faults();
    h.check_no_faults("at the end");
    check_count_sum(corrected_start, frame);
  endtask

  // ------------------------------------------------------------------
  // Counter upsets: BIT past the counter refused, the highest BIT applied

  function automatic int unsigned counter_width(input int unsigned target);
    return target < 2 ? h.param("frame_counter_bits") : h.param("line_counter_bits");
  endfunction

  task automatic test_counter_range();
    logic [31:0] previous;
    logic [31:0] value;
    longint unsigned armed;
    int unsigned refused;
    int unsigned frame;
    int unsigned upset_line;
    upset_line = h.param("upset_line");
    h.set_bus_load();
    h.bring_up(0);

    // Every BIT from the width of the counter to 255, with the block idle
    refused = 0;
    for (int unsigned target = 0; target < COUNTER_TARGETS; target++) begin
      previous = inject_counter(1'b0, target, counter_width(target) - 1);
      h.apb.write(REG_INJ_CTRL, previous);
      for (
          int unsigned bit_index = counter_width(target); bit_index < BIT_FIELD_END; bit_index++
      ) begin
        h.apb.expect_error(1'b1, REG_INJ_CTRL, inject_counter(1'b1, target, bit_index), 4'hF);
        h.apb.read(REG_INJ_CTRL, value);
        refused++;
        if (value != previous)
          tb_error($sformatf(
                   "counter %0d, BIT %0d: INJ_CTRL reads %h after the refused write, expected %h",
                   target,
                   bit_index,
                   value,
                   previous
                   ));
      end
      $display("range: counter %0d (%0d bits), BIT %0d to %0d refused", target, counter_width(
               target), counter_width(target), BIT_FIELD_END - 1);
    end
    h.apb.write(REG_INJ_CTRL, 32'd0);
    $display("range: %0d refused writes, %0d APB errors seen", refused, h.apb.errors_seen);

    // Nothing may have been upset
    h.send(0);
    h.wait_records(1, RECORD_LIMIT);
    h.check_no_faults("after the refused writes");

    // The highest BIT of each counter in a frame in flight, then a clean frame
    frame = 1;
    for (int unsigned target = 0; target < COUNTER_TARGETS; target++) begin
      fork
        h.send(frame);
        begin
          wait (h.sof_count == frame + 1 && h.beat_line == upset_line);
          value = inject_counter(1'b1, target, counter_width(target) - 1);
          h.apb.write(REG_INJ_CTRL, value);
          armed = h.cycle;
          h.apb.read(REG_INJ_CTRL, previous);
          $display("upset: counter %0d BIT %0d written at cycle %0d, INJ_CTRL reads %h", target,
                   counter_width(target) - 1, armed, previous);
          if (previous != value && previous != (value & ~32'd1))
            tb_error($sformatf("INJ_CTRL reads %h after the write of %h", previous, value));
        end
      join
      h.wait_records(frame + 1, RECORD_LIMIT);
      h.apb.read(REG_INJ_CTRL, value);
      if (value[0])
        tb_error($sformatf("counter %0d: INJ_CTRL %h, the upset was not applied", target, value));
      h.check_fault(FLT_COUNTER_BIT);
      if (h.rises_after(armed) != 1)
        tb_error($sformatf(
                 "counter %0d: the fault pair rose %0d times", target, h.rises_after(armed)));
      h.wait_status(STATUS_RECOVERING, 1'b0, 1000);
      h.send(frame + 1);
      h.wait_records(frame + 2, RECORD_LIMIT);
      h.wait_pair_clear(2000);
      h.check_faults_exactly(32'd1 << FLT_COUNTER_BIT, $sformatf(
                             "after the upset of counter %0d", target));
      h.clear_faults();
      frame += 2;
    end
    h.apb.read(REG_FRAME_COUNT, value);
    $display("range: FRAME_COUNT %0d after %0d frames", value, frame);
    if (value != frame) tb_error($sformatf("FRAME_COUNT %0d after %0d frames", value, frame));
    h.check_no_faults("at the end");
  endtask

  // ------------------------------------------------------------------

  initial begin
    h.watch_writes = 1;
    h.begin_test();
    h.load_params("record.txt");
    case (h.test_name)
      "fifo_double": test_fifo_double();
      "corrections": test_corrections();
      "inject_range": test_inject_range();
      "counter_range": test_counter_range();
      default: $fatal(1, "unknown test %s", h.test_name);
    endcase
    h.end_test();
  end

endmodule
