// Noise filter fault testbench

`timescale 1ns / 1ps

module klt_tnr_fault_tb;
  import klt_tb_pkg::*;
  import klt_tb_axi_read_pkg::*;

  localparam int unsigned PAIR_LIMIT = 16;
  // A reference FIFO entry met by a waiting filter is checked at most this many
  // cycles after the handshake of its beat
  localparam int unsigned FIFO_CHECK_MAX = 8;
  localparam int unsigned CLEAR_LIMIT = 8000;
  localparam int unsigned RECOVERY_POLLS = 200;
  localparam int unsigned MAX_PATHS = 4;
  localparam int unsigned MAX_SLOTS = 64;
  localparam int unsigned KIND_TIMEOUT = 3;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned RELEASE_DELAY = 100;
  localparam int unsigned HOLD_MARGIN = 200;
  localparam int unsigned READ_DROPS = 25;

  // The block registers R at its port, so it acts on a beat one cycle
  // after taking it, and compares the reference CRCs four cycles after the
  // later plane's last beat
  localparam int unsigned PORT_REGISTER = 1;
  localparam int unsigned REF_DONE_DELAY = 4;

  localparam int unsigned FLT_ECC_DATA_BIT = 2;
  localparam int unsigned FLT_BUS_ERROR_BIT = 5;
  localparam int unsigned GEOMETRY_WORD = 6;
  localparam int unsigned REF_USED_BIT = 30;
  localparam int unsigned FAULTS_OFFSET = 20;
  localparam string FILE_KINDS[3] = '{"rec", "y", "uv"};

  // Read order kinds of the vector generator
  localparam int unsigned ORDER_STRAY = 0;
  localparam int unsigned ORDER_EARLY = 1;
  localparam int unsigned ORDER_LATE = 2;

  logic reference_mark;

  klt_tb_harness h (.extra_detect(reference_mark));

  // ------------------------------------------------------------------
  // Sensor reference beat: SOF number (1 for the first frame), line and pair

  int reference_sof = -1;
  int reference_line = 0;
  int reference_pair = 0;
  bit reference_seen = 0;
  longint unsigned reference_cycle = 0;

  assign reference_mark = h.s_axis_tvalid === 1'b1 && !reference_seen &&
      int'(h.s_axis_tuser ? h.sof_count + 1 : h.sof_count) == reference_sof &&
      int'(h.s_axis_tuser ? 0 : h.beat_line) == reference_line &&
      int'(h.s_axis_tuser ? 0 : h.beat_pair) == reference_pair;

  always @(posedge h.clk) begin
    if (h.rst_n === 1'b1 && reference_mark) begin
      reference_seen  = 1;
      reference_cycle = h.cycle;
    end
  end

  // ------------------------------------------------------------------
  // Read port watch. The outstanding bursts are counted here from the
  // ports alone, and kept through a reset of the block, because the memory
  // answers them after it.

  typedef struct {
    logic [39:0] addr;
    int unsigned beats;
    longint unsigned taken;
  } read_t;

  read_t port_reads[$];
  int unsigned port_beat = 0;
  longint unsigned ar_shown_q[$];
  longint unsigned ar_taken_q[$];
  int unsigned ar_waiting_reads[$];
  longint unsigned beat_q[$];
  longint unsigned first_beat[logic [39:0]];
  bit ar_waiting = 0;
  longint unsigned ar_first = 0;
  longint unsigned error_beat = 0;
  longint unsigned order_beat = 0;
  string order_what = "";
  longint unsigned error_response = 0;

  // Hold ARREADY low from the cycle after the address of one burst is taken
  logic [39:0] hold_after = '0;
  bit hold_armed = 0;
  longint unsigned hold_from = 0;

  function automatic void note_order(input string what);
    if (order_beat != 0) return;
    order_beat = h.cycle;
    order_what = what;
    $display("watch: %s at cycle %0d", what, h.cycle);
  endfunction

  always @(posedge h.clk) begin
    read_t head;

    // Addresses, with the cycle each was first shown
    if (h.m_axi_arvalid === 1'b1 && !ar_waiting) ar_first = h.cycle;
    if (h.m_axi_arvalid === 1'b1 && h.m_axi_arready === 1'b1) begin
      port_reads.push_back('{addr: h.m_axi_araddr, beats: h.m_axi_arlen + 1, taken: h.cycle});
      ar_shown_q.push_back(ar_first);
      ar_taken_q.push_back(h.cycle);
      ar_waiting_reads.push_back(port_reads.size() - 1);
      if (hold_armed && h.m_axi_araddr == hold_after) begin
        h.mem.hold_ar = 1;
        hold_armed = 0;
        hold_from = h.cycle;
        $display("memory: ARREADY held low after the address %h taken at cycle %0d", hold_after,
                 h.cycle);
      end
    end
    ar_waiting = h.m_axi_arvalid === 1'b1 && h.m_axi_arready !== 1'b1;

    // Beats, checked for order against the addresses taken
    if (h.m_axi_rvalid === 1'b1 && h.m_axi_rready === 1'b1) begin
      beat_q.push_back(h.cycle);
      if (port_reads.size() == 0) begin
        note_order("R beat with no read outstanding");
      end else begin
        head = port_reads[0];
        if (port_beat == 0 && !first_beat.exists(head.addr)) first_beat[head.addr] = h.cycle;
        if (h.m_axi_rresp[1] === 1'b1 && error_beat == 0) begin
          error_beat = h.cycle;
          $display("watch: %s on the beat of the burst at %h at cycle %0d",
                   h.m_axi_rresp[0] ? "DECERR" : "SLVERR", head.addr, h.cycle);
        end
        if (h.m_axi_rlast === 1'b1 && port_beat + 1 != head.beats)
          note_order(
              $sformatf(
              "RLAST on beat %0d of %0d of the burst at %h", port_beat + 1, head.beats, head.addr));
        if (h.m_axi_rlast !== 1'b1 && port_beat + 1 == head.beats)
          note_order($sformatf("no RLAST on the last beat of the burst at %h", head.addr));
        if (h.m_axi_rlast === 1'b1) begin
          void'(port_reads.pop_front());
          port_beat = 0;
        end else begin
          port_beat++;
        end
      end
    end

    // Write error responses
    if (h.rst_n === 1'b1 && h.m_axi_bvalid === 1'b1 && h.m_axi_bready === 1'b1 &&
        h.m_axi_bresp[1] === 1'b1 && error_response == 0) begin
      error_response = h.cycle;
      $display("watch: write error response at cycle %0d", h.cycle);
    end
  end

  // First address shown from a cycle on, or -1
  function automatic int first_shown_from(input longint unsigned from);
    foreach (ar_shown_q[index]) if (ar_shown_q[index] >= from) return index;
    return -1;
  endfunction

  function automatic int unsigned shown_between(input longint unsigned from,
                                                input longint unsigned to);
    int unsigned count;
    count = 0;
    foreach (ar_shown_q[index]) if (ar_shown_q[index] >= from && ar_shown_q[index] < to) count++;
    return count;
  endfunction

  // Last R beat taken before a cycle, or 0
  function automatic longint unsigned last_beat_before(input longint unsigned end_cycle);
    longint unsigned found;
    found = 0;
    foreach (beat_q[index]) if (beat_q[index] < end_cycle) found = beat_q[index];
    return found;
  endfunction

  // ------------------------------------------------------------------
  // Expectation paths. Each path folder holds the expected files of every
  // frame; the test copies the path it sees into a folder of its own run,
  // where a record field that the test checks itself may be patched.

  int unsigned path_count = 0;
  bit path_aborted[MAX_PATHS][MAX_SLOTS];
  int chosen_path = -1;
  string run_directory;

  task automatic load_paths();
    string file_name;
    int file;
    int index;
    int flag;
    file_name = {h.vector_directory, "/paths.txt"};
    file = $fopen(file_name, "r");
    if (file == 0) $fatal(1, "cannot open %s", file_name);
    while ($fscanf(
        file, "%d", index
    ) == 1) begin
      if (index != int'(path_count) || index >= int'(MAX_PATHS))
        $fatal(1, "%s: path %0d out of order", file_name, index);
      for (int slot = 0; slot < int'(h.scoreboard.slots); slot++) begin
        if ($fscanf(file, " %d", flag) != 1)
          $fatal(1, "%s: path %0d lists no frame %0d", file_name, index, slot);
        path_aborted[index][slot] = flag != 0;
      end
      path_count++;
    end
    $fclose(file);
    if (path_count == 0) $fatal(1, "%s lists no path", file_name);
  endtask

  task automatic make_run_directory();
    string name;
    name = h.vector_directory;
    for (int index = name.len() - 1; index >= 0; index--)
      if (name[index] == "/") begin
        name = name.substr(index + 1, name.len() - 1);
        break;
      end
    run_directory = $sformatf("build/tnr_fault_run/%s_%0d", name, h.seed);
    if ($system({"rm -rf ", run_directory, " && mkdir -p ", run_directory}) != 0)
      $fatal(1, "cannot make %s", run_directory);
    h.scoreboard.directory = run_directory;
    use_path(0);
  endtask

  // Copy one path's files for the frames not yet recorded
  function automatic void use_path(input int path);
    string source;
    if (path == chosen_path) return;
    source = $sformatf("%s/path_%0d", h.vector_directory, path);
    for (int slot = 0; slot < int'(h.scoreboard.slots); slot++) begin
      if (h.scoreboard.slot_recorded[slot]) continue;
      h.scoreboard.slot_aborted[slot] = path_aborted[path][slot];
      foreach (FILE_KINDS[kind])
      copy_file($sformatf("%s/%s_%0d.hex", source, FILE_KINDS[kind], slot), $sformatf(
                "%s/%s_%0d.hex", run_directory, FILE_KINDS[kind], slot));
    end
    chosen_path = path;
    $display("paths: expectations of path %0d of %0d", path, path_count);
  endfunction

  // A file that the path does not hold is written empty
  function automatic void copy_file(input string from, input string to);
    logic [31:0] values[$];
    int file;
    void'(read_hex(from, values));
    file = $fopen(to, "w");
    foreach (values[index]) $fwrite(file, "%02h\n", values[index][7:0]);
    $fclose(file);
  endfunction

  function automatic logic [31:0] expected_word(input int slot, input int unsigned offset);
    logic [31:0] bytes[$];
    void'(read_hex($sformatf("%s/rec_%0d.hex", run_directory, slot), bytes));
    if (bytes.size() != RECORD_BYTES) return 'x;
    return {bytes[offset+3][7:0], bytes[offset+2][7:0], bytes[offset+1][7:0], bytes[offset][7:0]};
  endfunction

  function automatic void patch_word(input int slot, input int unsigned offset,
                                     input logic [31:0] value);
    logic [31:0] bytes[$];
    int file;
    string file_name;
    file_name = $sformatf("%s/rec_%0d.hex", run_directory, slot);
    void'(read_hex(file_name, bytes));
    for (int index = 0; index < 4; index++) bytes[offset+index] = 32'(value[8*index+:8]);
    file = $fopen(file_name, "w");
    foreach (bytes[index]) $fwrite(file, "%02h\n", bytes[index][7:0]);
    $fclose(file);
  endfunction

  // ------------------------------------------------------------------
  // Records on the write channel, seen before their response reaches the
  // scoreboard

  // Slots whose records choose the path, by their reference bit
  bit path_slots[int];

  // Slots whose records may or may not carry a fault bit
  bit optional_slots[int];
  logic [31:0] optional_faults = '0;

  function automatic void take_record(input record_t record);
    int slot;
    logic [31:0] expected;
    slot = h.expected_slot(record.words[0]);
    if (slot < 0) return;
    if (path_slots.exists(slot)) use_path(record.words[GEOMETRY_WORD][REF_USED_BIT] ? 1 : 0);
    if (optional_slots.exists(slot)) begin
      expected = expected_word(slot, FAULTS_OFFSET);
      if (record.words[5] == (expected | optional_faults) && record.words[5] != expected) begin
        $display("record: frame %0d carries fault flags %h, raised after its grant",
                 record.words[0], record.words[5]);
        patch_word(slot, FAULTS_OFFSET, record.words[5]);
      end
    end
  endfunction

  always @(h.written) begin
    watch_burst_t burst;
    while (h.written_q.size() != 0) begin
      burst = h.written_q.pop_front();
      if (burst.record) take_record(h.record_of(burst));
    end
  end

  function automatic bit record_ref_used(input logic [31:0] count);
    if (!h.records_seen.exists(count)) return 1'b0;
    return h.records_seen[count].words[GEOMETRY_WORD][REF_USED_BIT];
  endfunction

  // ------------------------------------------------------------------
  // Common steps

  task automatic set_read_bus(input int unsigned latency, input int unsigned drops);
    h.mem.latency = latency;
    h.mem.ar_drop_percent = drops;
    h.mem.r_drop_percent = drops;
    $display("memory: reads after %0d cycles, %0d%% ARREADY and RVALID drops", latency, drops);
  endtask

  task automatic setup_bus();
    h.set_bus_load();
    set_read_bus(h.param("read_latency"), READ_DROPS);
    h.sensor.line_blank = h.param("line_blank");
    h.sensor.frame_blank_cycles = h.param("frame_blank");
  endtask

  task automatic send_frames(input int unsigned first, input int unsigned last);
    for (int unsigned index = first; index <= last; index++) h.send(index);
  endtask

  // Check the rise of the fault pair against a reference cycle and the
  // window after it in which the fault is detected
  task automatic check_rise(input longint unsigned from, input longint unsigned reference,
                            input string what, input int transit_min, input int transit_max,
                            input bit strict);
    longint rise;
    longint measured;
    rise = h.first_rise_after(from);
    if (rise < 0) begin
      tb_error($sformatf("latency: the fault pair never rose after %s", what));
      return;
    end
    measured = rise - longint'(reference);
    if (h.params.exists("target"))
      $display(
          "latency: target %0d (%s), pair %0d cycles after the reference, read after %0d to %0d cycles, so %0d to %0d cycles from the read",
          h.param(
              "target"
          ),
          what,
          measured,
          transit_min,
          transit_max,
          measured - transit_max,
          measured - transit_min
      );
    else
      $display(
          "latency: %s, pair %0d cycles after the reference, detected after %0d to %0d cycles, so %0d to %0d cycles from the detection",
          what,
          measured,
          transit_min,
          transit_max,
          measured - transit_max,
          measured - transit_min
      );
    if (measured < (strict ? longint'(transit_min) : 0))
      tb_error($sformatf(
               "latency: the pair rose %0d cycles after the reference, before the %s",
               measured,
               strict ? "documented detection" : "reference"
               ));
    else if (measured - transit_max > longint'(PAIR_LIMIT))
      tb_error($sformatf(
               "latency: pair %0d cycles after the latest detection", measured - transit_max));
  endtask

  // The block issues no read until R has been quiet for RESP_LIMIT cycles
  // after a fault; the next address must come later than that
  task automatic check_quiet_wait(input longint unsigned from, input string what);
    int index;
    longint unsigned quiet;
    longint unsigned limit;
    index = first_shown_from(from);
    limit = longint'(h.param("resp_limit"));
    if (index < 0) begin
      tb_error($sformatf("quiet: no read after %s", what));
      return;
    end
    quiet = last_rvalid_before(ar_shown_q[index]);
    $display(
        "quiet: first address after %s shown at cycle %0d, %0d cycles after RVALID was last high",
        what, ar_shown_q[index], ar_shown_q[index] - quiet);
    if (ar_shown_q[index] - quiet <= limit)
      tb_error($sformatf(
               "quiet: address shown %0d cycles after RVALID was last high, limit %0d",
               ar_shown_q[index] - quiet,
               limit
               ));
    if (ar_waiting_reads[index] != 0)
      tb_error(
          $sformatf(
          "quiet: %0d reads still outstanding when the next was issued", ar_waiting_reads[index]));
  endtask

  // RVALID history, one entry a cycle in which it was high
  longint unsigned rvalid_q[$];

  always @(posedge h.clk) if (h.m_axi_rvalid === 1'b1) rvalid_q.push_back(h.cycle);

  function automatic longint unsigned last_rvalid_before(input longint unsigned end_cycle);
    longint unsigned found;
    found = 0;
    foreach (rvalid_q[index]) if (rvalid_q[index] < end_cycle) found = rvalid_q[index];
    return found;
  endfunction

  // Called at the edge that ends the reset. The ports are sampled in the
  // middle of the first cycle after it, beside the APB access of that cycle.
  task automatic check_first_cycle(output longint unsigned first_cycle);
    @(negedge h.clk);
    first_cycle = h.cycle;
    if (h.m_axi_arvalid !== 1'b0 || h.m_axi_rready !== 1'b1)
      tb_error($sformatf(
               "reset: ARVALID %b RREADY %b in the first cycle after reset, cycle %0d",
               h.m_axi_arvalid,
               h.m_axi_rready,
               first_cycle
               ));
  endtask

  task automatic check_reads_complete(input string when);
    $display("axi read: %0d reads, %0d beats, %0d outstanding %s", h.mem.ar_count, h.mem.r_count,
             h.mem.read_outstanding, when);
    if (h.mem.read_outstanding != 0 || h.mem.pending() != 0)
      tb_error($sformatf("axi read: %0d reads still outstanding %s", h.mem.read_outstanding, when));
  endtask

  task automatic finish_checks(input logic [31:0] faults, input longint unsigned from,
                               input int unsigned rises);
    h.check_faults_exactly(faults, "at the end");
    if (h.rises_after(from) != rises)
      tb_error($sformatf("the fault pair rose %0d times, expected %0d", h.rises_after(from), rises
               ));
    h.clear_faults();
    h.check_no_faults("after the clear");
    h.check_bursts_complete("at the end");
    check_reads_complete("at the end");
  endtask

  // ------------------------------------------------------------------
  // SLVERR or DECERR on a reference burst of frame 2

  task automatic test_read_error();
    longint unsigned started;
    oddity_e kind;
    int unsigned frames;
    frames = h.param("frames");
    kind   = h.param("resp") == int'(RESP_DECERR) ? ODD_DECERR : ODD_SLVERR;
    setup_bus();
    h.bring_up(0);
    started = h.cycle;
    h.mem.misbehave(40'(h.param("error_address")), kind);
    $display("read error: %s on the reference burst at %h",
             kind == ODD_DECERR ? "DECERR" : "SLVERR", 40'(h.param("error_address")));
    send_frames(0, frames - 1);
    h.wait_records(frames, RECORD_LIMIT);
    h.wait_pair_clear(CLEAR_LIMIT);

    if (error_beat == 0) tb_error("the error response was never taken");
    else
      check_rise(started, error_beat, "the beat with the error response", PORT_REGISTER,
                 PORT_REGISTER, 1'b1);
    $display("read error: %0d addresses shown after the error until the SOF of frame 4",
             shown_between(error_beat + PORT_REGISTER + 1, h.sof_cycle[3]));
    if (shown_between(error_beat + PORT_REGISTER + 1, h.sof_cycle[3]) != 0)
      tb_error("a read was issued after the error response, or for frame 3");
    if (!record_ref_used(4)) tb_error("frame 4 was not filtered");
    finish_checks(32'(h.param("faults")), started, 1);
  endtask

  // ------------------------------------------------------------------
  // SLVERR on the last write burst of a plane of frame 2 with short frame
  // gaps, so that frame 3 may be granted with frame 2 as its reference
  // before the error comes back

  task automatic test_late_write();
    longint unsigned started;
    int unsigned frames;
    int unsigned third_reads;
    frames = h.param("frames");
    setup_bus();
    h.mem.resp_latency = h.param("write_latency");
    $display("late write: %0d-cycle write responses and reads, %0d-cycle frame gaps",
             h.mem.resp_latency, h.sensor.frame_blank_cycles);
    path_slots[2] = 1;
    optional_slots[2] = 1;
    optional_faults = 32'd1 << FLT_BUS_ERROR_BIT;
    h.bring_up(0);
    started = h.cycle;
    h.mem.inject_error(40'(h.param("error_address")), RESP_SLVERR);
    send_frames(0, frames - 1);
    h.wait_records(frames, RECORD_LIMIT);
    h.wait_pair_clear(CLEAR_LIMIT);

    third_reads = shown_between(h.sof_cycle[2], h.sof_cycle[3]);
    $display(
        "late write: error answered at cycle %0d, SOF of frame 3 at cycle %0d (%s), frame 3 %s its reference with %0d reads",
        error_response, h.sof_cycle[2], error_response > h.sof_cycle[2] ? "after it" : "before it",
        chosen_path == 1 ? "granted with" : "granted without", third_reads);
    if (error_response == 0) tb_error("the write error was never answered");
    if (h.param("slow") != 0 && error_response <= h.sof_cycle[2])
      tb_error("the error came back before frame 3 started, which the slow responses must follow");

    // The grant waits for the pixel units, not for the DMA, so with slow
    // responses frame 3 is granted with its reference before the error
    if (h.param("slow") != 0 && chosen_path != 1)
      tb_error("frame 3 was granted without its reference ahead of a slow error response");
    if (chosen_path == 0 && third_reads != 0)
      tb_error($sformatf("frame 3 passed through but issued %0d reads", third_reads));
    if (h.mem.error_reads != 0)
      tb_error("a read took bytes whose write was answered with an error");
    finish_checks(32'(h.param("faults")), started, 1);
  endtask

  // ------------------------------------------------------------------
  // A held SLVERR on the last Y row burst of frame n - 1, returned from the
  // cycle before frame n's grant to 11 cycles after it, one step a cycle

  localparam int unsigned READ_CYCLES = 4;
  localparam int unsigned POLL_LEAD = 40;
  localparam int unsigned POLL_LIMIT = 200;
  localparam longint NONE = -64'sd1000000;

  // FRAME_COUNT reads at the port, each with the cycle whose value it
  // returns, the one before the cycle that completes it
  longint unsigned count_cycle_q[$];
  logic [31:0] count_value_q[$];
  longint unsigned write_error_q[$];

  always @(posedge h.clk) begin
    if (h.psel === 1'b1 && h.penable === 1'b1 && h.pready === 1'b1 && h.pwrite === 1'b0 &&
        h.paddr === REG_FRAME_COUNT) begin
      count_cycle_q.push_back(h.cycle - 1);
      count_value_q.push_back(h.prdata);
    end
    if (h.rst_n === 1'b1 && h.m_axi_bvalid === 1'b1 && h.m_axi_bready === 1'b1 &&
        h.m_axi_bresp[1] === 1'b1)
      write_error_q.push_back(h.cycle);
  end

  // Poll FRAME_COUNT across the SOF of one frame, starting at a phase of
  // the read. The first cycle that shows the frame's count lies after the
  // last read before it and at or before the first read that shows it, both
  // given in cycles from the SOF.
  task automatic grant_window(input int unsigned slot, input int unsigned phase,
                              output longint after, output longint upto);
    logic [31:0] value;
    int first;
    int unsigned polls;
    longint offset;
    wait (h.sensor.frames_sent == slot);
    h.wait_cycles(h.sensor.frame_blank_cycles - POLL_LEAD + phase);
    first = count_cycle_q.size();
    polls = 0;
    do begin
      h.apb.read(REG_FRAME_COUNT, value);
      polls++;
      if (polls > POLL_LIMIT)
        $fatal(1, "grant: frame %0d not granted in %0d reads", slot + 1, polls);
    end while (value < slot + 1);

    // Let the watch take the last read, completed at this edge
    @(negedge h.clk);
    after = NONE;
    upto  = NONE;
    for (int index = first; index < count_cycle_q.size(); index++) begin
      offset = longint'(count_cycle_q[index]) - longint'(h.sof_cycle[slot]);
      if (count_value_q[index] < slot + 1) after = offset;
      else if (upto == NONE) upto = offset;
    end
    if (after == NONE) $fatal(1, "grant: frame %0d counted before the first read", slot + 1);
  endtask

  task automatic test_abort_at_start();
    longint unsigned started;
    longint unsigned release_cycle[$];
    longint after;
    longint upto;
    longint lowest;
    longint highest;
    longint unsigned sof;
    logic [31:0] status;
    logic [31:0] geometry;
    logic [39:0] address;
    int unsigned frames;
    int unsigned warm;
    int unsigned steps;
    int unsigned slot;
    int unsigned count;
    int unsigned aborted_steps;
    int first_release;
    int offset;
    bit seen_abort;
    frames  = h.param("frames");
    warm    = h.param("warm");
    steps   = h.param("steps");
    first_release = h.param("first_release");
    address = 40'(h.param("error_address"));
    setup_bus();
    optional_faults = 32'd1 << FLT_BUS_ERROR_BIT;
    for (int unsigned step = 0; step < steps; step++) begin
      path_slots[warm+2*step+1] = 1;
      optional_slots[warm+2*step+1] = 1;
    end
    h.bring_up(0);

    // Let the read quiet wait after reset end, so that no filtered frame
    // waits for it and every SOF meets an idle pipeline
    h.wait_until(h.reset_end_cycle + longint'(h.param("resp_limit")) + 16);
    started = h.cycle;
    fork
      send_frames(0, frames - 1);
      begin
        // Place the grant from FRAME_COUNT reads in four phases
        lowest  = NONE;
        highest = -NONE;
        for (int unsigned index = 1; index < warm; index++) begin
          grant_window(index, (index - 1) % READ_CYCLES, after, upto);
          $display("grant: frame %0d counted %0d to %0d cycles after its SOF", index + 1,
                   after + 1, upto);
          if (after > lowest) lowest = after;
          if (upto < highest) highest = upto;
        end
        if (highest != lowest + 1)
          $fatal(
              1,
              "grant: the warm-up frames leave %0d to %0d cycles from the SOF",
              lowest + 1,
              highest
          );
        $display("grant: FRAME_COUNT moves %0d cycles after the SOF, the grant a cycle earlier",
                 highest);

        // Each step answers frame n - 1's burst one cycle later
        for (int unsigned step = 0; step < steps; step++) begin
          slot = warm + 2 * step + 1;
          wait (h.sof_count >= slot);
          h.mem.inject_error(address, RESP_SLVERR);
          h.mem.hold_address = address;
          h.mem.hold_one = 1;
          fork
            begin
              grant_window(slot, step % READ_CYCLES, after, upto);
              if (!(after < highest && highest <= upto))
                tb_error($sformatf(
                         "grant: frame %0d counted %0d to %0d cycles after its SOF, not %0d",
                         slot + 1,
                         after + 1,
                         upto,
                         highest
                         ));
            end
            begin
              // Release at a negative edge, so that the response is shown
              // in the next cycle
              wait (h.sof_count >= slot + 1);
              sof = h.sof_cycle[slot];
              release_cycle.push_back(
                  sof + longint'(highest) - 1 + longint'(first_release) + longint'(step));
              do @(negedge h.clk); while (h.cycle + 1 < release_cycle[step]);
              h.mem.hold_one = 0;
              h.wait_until(release_cycle[step] + PAIR_LIMIT + 2);
              if (write_error_q.size() != step + 1 || write_error_q[step] != release_cycle[step])
                tb_error($sformatf(
                         "step %0d: the error response was not taken in cycle %0d",
                         step,
                         release_cycle[step]
                         ));
              if (h.fault_p !== 1'b1)
                tb_error($sformatf("step %0d: the fault pair is not at fault after the error", step
                         ));
            end
          join
        end
      end
    join
    h.wait_records(frames, RECORD_LIMIT);
    h.wait_pair_clear(CLEAR_LIMIT);

    // An error from the cycle after the grant on must abort frame n, and
    // no later error may leave it clean
    aborted_steps = 0;
    seen_abort = 0;
    for (int unsigned step = 0; step < steps; step++) begin
      count  = warm + 2 * step + 2;
      offset = first_release + int'(step);
      if (!h.records_seen.exists(count)) continue;
      status   = h.records_seen[count].words[1];
      geometry = h.records_seen[count].words[GEOMETRY_WORD];
      $display(
          "step %0d: error %0d cycles after the grant of frame %0d, which is %s", step, offset,
          count,
          status[REC_ABORTED] ? "aborted" : geometry[REF_USED_BIT] ? "clean with its reference" : "clean without a reference");
      if (status[REC_ABORTED]) begin
        aborted_steps++;
        seen_abort = 1;
        if (!status[REC_BUS_ERROR])
          tb_error($sformatf("step %0d: frame %0d is aborted without the bus error", step, count));
      end else begin
        if (offset > 0 || seen_abort)
          tb_error($sformatf("step %0d: frame %0d is not aborted by the bus error", step, count));
        if (geometry[REF_USED_BIT])
          tb_error($sformatf("step %0d: frame %0d is clean but used its reference", step, count));
      end
    end
    $display("abort at start: %0d of %0d frames n aborted, pair raised %0d times", aborted_steps,
             steps, h.rises_after(started));
    if (!record_ref_used(frames)) tb_error($sformatf("frame %0d was not filtered", frames));
    if (h.mem.error_q.size() != 0)
      tb_error($sformatf("%0d injected errors never hit a burst", h.mem.error_q.size()));
    h.check_faults_exactly(32'(h.param("faults")), "at the end");
    h.clear_faults();
    h.check_no_faults("after the clear");
    h.check_bursts_complete("at the end");
    check_reads_complete("at the end");
  endtask

  // Poll STATUS from the rise of the pair while the recovery may run
  bit recovering_seen = 0;

  task automatic watch_recovery();
    logic [31:0] status;
    longint unsigned rose;
    wait (h.fault_p === 1'b1);
    rose = h.cycle;
    repeat (RECOVERY_POLLS) begin
      h.read_status(status);
      if (status[STATUS_RECOVERING]) begin
        recovering_seen = 1;
        $display("recovery: STATUS %h %0d cycles after the pair rose", status, h.cycle - rose);
        return;
      end
    end
    $display("recovery: STATUS.RECOVERING not seen in %0d reads after the pair rose",
             RECOVERY_POLLS);
  endtask

  // ------------------------------------------------------------------
  // RLAST early or late on one burst of frame 2, or a stray beat after
  // its reads

  task automatic test_read_order();
    longint unsigned started;
    logic [31:0] status;
    int unsigned frames;
    int unsigned kind;
    int unsigned reads;
    frames = h.param("frames");
    kind   = h.param("kind");
    reads  = h.param("reads");
    setup_bus();
    h.bring_up(0);
    started = h.cycle;
    if (kind == ORDER_EARLY) h.mem.misbehave(40'(h.param("order_address")), ODD_LAST_EARLY);
    if (kind == ORDER_LATE) h.mem.misbehave(40'(h.param("order_address")), ODD_LAST_LATE);
    fork
      send_frames(0, frames - 1);
      if (kind == ORDER_STRAY) begin
        wait (h.mem.ar_count >= reads && h.mem.read_outstanding == 0);
        h.read_status(status);
        $display("stray: frame 2's %0d reads answered at cycle %0d, STATUS %h", reads, h.cycle,
                 status);
        if (!status[STATUS_FRAME_ACTIVE]) tb_error("frame 2 was no longer in flight");
        h.mem.stray(1);
      end
      watch_recovery();
    join
    h.wait_records(frames, RECORD_LIMIT);
    h.wait_pair_clear(CLEAR_LIMIT);
    h.wait_status(STATUS_RECOVERING, 1'b0, RECOVERY_POLLS);

    if (!recovering_seen) tb_error("STATUS.RECOVERING was never seen after the read order fault");
    if (order_beat == 0) tb_error("no read order fault was shown at the port");
    else begin
      check_rise(started, order_beat, order_what, PORT_REGISTER, PORT_REGISTER, 1'b1);
      check_quiet_wait(order_beat, "the read order fault");
    end
    if (!record_ref_used(4)) tb_error("frame 4 was not filtered");
    finish_checks(32'(h.param("faults")), started, 1);
  endtask

  // ------------------------------------------------------------------
  // Reset while frame 2 has reads outstanding

  task automatic test_reset_reads();
    longint unsigned first_cycle;
    longint unsigned last_stale;
    int unsigned stale;
    int index;
    setup_bus();
    h.bring_up(0);
    h.send(0);
    h.wait_records(1, RECORD_LIMIT);
    fork
      h.send(1);
      begin
        wait (h.mem.read_outstanding >= h.param("outstanding"));
        @(negedge h.clk);
        h.rst_n <= 1'b0;
        stale = h.mem.read_outstanding;
        $display("reset: asserted at cycle %0d with %0d reads outstanding", h.cycle, stale);
        repeat (RESET_CYCLES) @(posedge h.clk);
        h.scoreboard.restart();
        @(negedge h.clk);
        h.rst_n <= 1'b1;
        repeat (2) @(posedge h.clk);
        fork
          h.apb.read_check(REG_ID, ID_VALUE, 32'hFFFF_FFFF);
          check_first_cycle(first_cycle);
        join
        $display("reset: ID read in the first cycle after reset, cycle %0d", first_cycle);
        h.rise_cycles.delete();
      end
    join
    h.wait_status(STATUS_INIT_BUSY, 1'b0, 20000);
    h.load_registers(0);
    h.commit();
    h.apb.write(REG_IRQ_ENABLE, 32'h1F);
    h.start();
    h.send(0);
    h.wait_records(1, RECORD_LIMIT);
    h.send(1);
    h.wait_records(2, RECORD_LIMIT);
    h.send(2);
    h.wait_records(3, RECORD_LIMIT);

    index = first_shown_from(first_cycle);
    if (stale == 0) tb_error("no read was outstanding at the reset");
    if (index < 0) begin
      tb_error("no read after the reset");
    end else begin
      last_stale = last_beat_before(ar_shown_q[index]);
      $display(
          "reset: %0d reads were outstanding, their beats taken after the reset until cycle %0d",
          stale, last_stale);
      if (last_stale < first_cycle)
        tb_error("no beat of a read issued before the reset came back after it");
      check_quiet_wait(first_cycle, "the reset");
    end
    if (!record_ref_used(2)) tb_error("frame 2 after the reset was not filtered");
    h.check_no_faults("after the frames");
    if (h.rise_cycles.size() != 0) tb_error("the fault pair rose after the reset");
    h.check_bursts_complete("at the end");
    check_reads_complete("at the end");
  endtask

  // ------------------------------------------------------------------
  // Forced progress time-out while frame 2 has reads outstanding

  task automatic test_recovery_reads();
    longint unsigned started;
    longint unsigned armed;
    longint rise;
    int unsigned frames;
    int index;
    frames = h.param("frames");
    setup_bus();
    h.bring_up(0);
    started = h.cycle;
    fork
      send_frames(0, frames - 1);
      begin
        wait (h.mem.read_outstanding >= h.param("outstanding"));
        h.arm_injection(KIND_TIMEOUT, 0, 0);
        armed = h.cycle;
        $display("recovery: forced time-out armed at cycle %0d with %0d reads outstanding", armed,
                 h.mem.read_outstanding);
        wait (h.fault_p === 1'b1);
        $display("recovery: pair at fault at cycle %0d with %0d reads outstanding", h.cycle,
                 h.mem.read_outstanding);
        if (h.mem.read_outstanding == 0) tb_error("no read was outstanding at the recovery");
      end
    join
    h.wait_records(frames, RECORD_LIMIT);
    h.wait_pair_clear(CLEAR_LIMIT);
    h.wait_status(STATUS_RECOVERING, 1'b0, RECOVERY_POLLS);
    rise  = h.first_rise_after(armed);
    index = first_shown_from(longint'(rise));
    if (index >= 0) begin
      $display("recovery: next read shown at cycle %0d, %0d reads outstanding at the port",
               ar_shown_q[index], ar_waiting_reads[index]);
      if (ar_waiting_reads[index] != 0)
        tb_error("the next filtered frame issued a read while reads of frame 2 were outstanding");
    end
    if (order_beat != 0) tb_error($sformatf("read order broken at the port: %s", order_what));
    if (!record_ref_used(4)) tb_error("frame 4 was not filtered");
    finish_checks(32'(h.param("faults")), started, 1);
  endtask

  // ------------------------------------------------------------------
  // The first reference burst of frame 2 withheld past RESP_LIMIT, with or
  // without the next address held waiting for ARREADY

  task automatic test_overdue();
    longint unsigned started;
    longint unsigned timed_out;
    longint unsigned taken;
    int unsigned frames;
    int limit;
    bit held;
    frames = h.param("frames");
    limit  = h.param("resp_limit");
    held   = h.param("held") != 0;
    setup_bus();
    if (held) set_read_bus(h.param("read_latency"), 0);
    h.bring_up(0);
    started = h.cycle;
    h.mem.misbehave(40'(h.param("hang_address")), ODD_HANG);
    if (held) begin
      hold_after = 40'(h.param("hang_address"));
      hold_armed = 1;
    end
    fork
      send_frames(0, frames - 1);
      begin
        wait (h.fault_p === 1'b1);
        timed_out = h.cycle;
        $display(
            "overdue: pair at fault at cycle %0d, %0d reads outstanding, ARVALID %b ARREADY %b",
            timed_out, h.mem.read_outstanding, h.m_axi_arvalid, h.m_axi_arready);
        if (held) begin
          if (h.m_axi_arvalid !== 1'b1)
            tb_error("no address was waiting for ARREADY when the read timed out");
          h.wait_until(timed_out + longint'(limit) + HOLD_MARGIN);
          h.mem.hold_ar = 0;
          wait (h.m_axi_arvalid === 1'b1 && h.m_axi_arready === 1'b1);
          @(posedge h.clk);
          taken = h.cycle;
          $display("overdue: ARREADY low for %0d cycles, the waiting address taken at cycle %0d",
                   taken - hold_from, taken);
          if (taken - hold_from <= longint'(limit))
            tb_error("ARREADY was not held low for longer than RESP_LIMIT");
        end else begin
          h.wait_cycles(RELEASE_DELAY);
        end
        h.mem.release_hung = 1;
        $display("overdue: withheld data released at cycle %0d", h.cycle);
      end
    join
    h.wait_records(frames, RECORD_LIMIT);
    h.wait_pair_clear(CLEAR_LIMIT);

    // The time-out counts the cycle of the withheld burst's address, which
    // is the first taken, because no beat comes while it waits
    check_rise(started, ar_taken_q[0], "the withheld address taken", limit - 1,
               limit + int'(PORT_REGISTER), 1'b1);
    check_quiet_wait(held ? taken : timed_out, held ? "the held address" : "the time-out");
    if (order_beat != 0)
      $display("overdue: port order broken by the withheld burst: %s", order_what);
    if (!record_ref_used(4)) tb_error("frame 4 was not filtered");
    finish_checks(32'(h.param("faults")), started, 1);
  endtask

  // ------------------------------------------------------------------
  // A byte of frame 1's plane changed in memory before frame 2 reads it

  task automatic test_ref_crc();
    longint unsigned started;
    longint unsigned last;
    logic [39:0] address;
    logic [7:0] old;
    int unsigned frames;
    longint rise;
    frames  = h.param("frames");
    address = 40'(h.param("poke_address"));
    setup_bus();
    h.bring_up(0);
    started = h.cycle;
    h.send(0);
    h.wait_records(1, RECORD_LIMIT);
    old = h.mem.peek(address);
    $display("poke: byte at %h holds %h, the model gives %h, changed to %h", address, old,
             8'(h.param("poke_old")), 8'(h.param("poke_new")));
    if (old != 8'(h.param("poke_old"))) tb_error("the byte in memory differs from the model's");
    h.mem.poke(address, 8'(h.param("poke_new")));
    send_frames(1, frames - 1);
    h.wait_records(frames, RECORD_LIMIT);
    h.wait_pair_clear(CLEAR_LIMIT);

    rise = h.first_rise_after(started);
    last = last_beat_before(rise < 0 ? h.cycle : longint'(rise));
    check_rise(started, last, "the last reference beat of frame 2", PORT_REGISTER + REF_DONE_DELAY,
               PORT_REGISTER + REF_DONE_DELAY, 1'b1);
    $display("ref crc: %0d reads shown during frame 3", shown_between(
             h.sof_cycle[2], h.sof_cycle[3]));
    if (shown_between(h.sof_cycle[2], h.sof_cycle[3]) != 0)
      tb_error("frame 3 read a reference after a failed one");
    if (!record_ref_used(4)) tb_error("frame 4 was not filtered");
    finish_checks(32'(h.param("faults")), started, 1);
  endtask

  // ------------------------------------------------------------------
  // A stray beat shown through the reset and taken in the first cycle
  // after it, and an APB access in that cycle

  task automatic test_first_cycle();
    longint unsigned first_cycle;
    setup_bus();
    h.rst_n <= 1'b0;
    repeat (RESET_CYCLES) @(posedge h.clk);
    h.mem.stray(1);
    repeat (4) @(posedge h.clk);
    if (h.m_axi_rvalid !== 1'b1 || h.m_axi_rready !== 1'b0 || h.m_axi_arvalid !== 1'b0)
      tb_error($sformatf(
               "reset: RVALID %b RREADY %b ARVALID %b with a stray beat in reset",
               h.m_axi_rvalid,
               h.m_axi_rready,
               h.m_axi_arvalid
               ));
    if (beat_q.size() != 0) tb_error("an R beat was taken in reset");
    @(negedge h.clk);
    h.rst_n <= 1'b1;
    repeat (2) @(posedge h.clk);
    fork
      h.apb.read_check(REG_ID, ID_VALUE, 32'hFFFF_FFFF);
      check_first_cycle(first_cycle);
    join
    $display("reset: ID read in the first cycle after reset, cycle %0d", first_cycle);
    if (beat_q.size() != 1) tb_error($sformatf("%0d R beats taken after the reset", beat_q.size()));
    else begin
      $display("reset: stray beat taken at cycle %0d, the first cycle after reset is %0d",
               beat_q[0], first_cycle);
      if (beat_q[0] != first_cycle) tb_error("the stray beat was not taken in the first cycle");
    end

    h.wait_status(STATUS_INIT_BUSY, 1'b0, 20000);
    h.load_registers(0);
    h.commit();
    h.apb.write(REG_IRQ_ENABLE, 32'h1F);
    h.start();
    send_frames(0, h.param("frames") - 1);
    h.wait_records(h.param("frames"), RECORD_LIMIT);
    if (!record_ref_used(2) || !record_ref_used(3)) tb_error("frames 2 and 3 were not filtered");
    h.check_no_faults("after the frames");
    if (h.safety.rises != 0) tb_error("the fault pair rose");
    h.check_bursts_complete("at the end");
    check_reads_complete("at the end");
  endtask

  // ------------------------------------------------------------------
  // Single and double flips in the noise filter's stores, in frame 2

  task automatic check_applied(input string what);
    logic [31:0] inj;
    h.apb.read(REG_INJ_CTRL, inj);
    if (inj[0]) tb_error($sformatf("INJ_CTRL %h: the %s was never applied", inj, what));
    else $display("inject: INJ_CTRL %h, %s applied", inj, what);
  endtask

  // An arming past the codeword ends in PSLVERR and leaves nothing armed
  task automatic check_refused(input int unsigned kind, input int unsigned target,
                               input int unsigned flip_bit);
    logic [31:0] inj;
    h.apb.expect_error(1'b1, REG_INJ_CTRL,
                       32'd1 | (32'(kind) << 1) | (32'(target) << 8) | (32'(flip_bit) << 16), 4'hF);
    h.apb.read(REG_INJ_CTRL, inj);
    if (inj[0]) tb_error($sformatf("INJ_CTRL %h armed by a refused write", inj));
    else $display("inject: kind %0d target %0d bit %0d refused", kind, target, flip_bit);
  endtask

  task automatic arm(input int unsigned kind, input int unsigned target,
                     output longint unsigned armed);
    h.arm_injection(kind, target, h.param("flip_bit"));
    armed = h.cycle;
    $display("inject: kind %0d target %0d bit %0d armed at cycle %0d, sensor frame %0d line %0d",
             kind, target, h.param("flip_bit"), armed, h.sof_count, h.beat_line);
  endtask

  // Time the pair from the R beat of the flipped FIFO entry, the first beat of
  // the plane's first burst, which the waiting filter checks on arrival
  task automatic check_fifo_rise(input longint unsigned armed);
    logic [39:0] address;
    address = 40'(h.param("fifo_address"));
    if (!first_beat.exists(address)) begin
      tb_error($sformatf("the R beat of the flipped entry (burst at %h) never came", address));
      return;
    end
    check_rise(armed, first_beat[address], $sformatf("R beat of the burst at %h", address), 1,
               FIFO_CHECK_MAX, 1'b1);
  endtask

  task automatic test_inject();
    logic [31:0] corrected_before;
    logic [31:0] corrected_after;
    longint unsigned armed;
    int unsigned target;
    int unsigned kind;
    int unsigned codeword;
    int arm_line;
    bit double;
    target = h.param("target");
    double = h.param("double") != 0;
    codeword = h.param("codeword");
    kind = double ? KIND_DOUBLE : KIND_SINGLE;
    arm_line = h.param("arm_line");
    setup_bus();
    h.bring_up(0);
    check_refused(KIND_SINGLE, target, codeword);
    check_refused(KIND_DOUBLE, target, codeword - 1);
    h.send(0);
    h.wait_records(1, RECORD_LIMIT);

    h.apb.read(REG_CORR_COUNT, corrected_before);
    h.rise_cycles.delete();
    reference_sof  = 2;
    reference_line = h.param("ref_line");
    reference_pair = h.param("ref_pair");

    // A FIFO flip is armed before the frame's reads, a RAM flip in the
    // blanking before the row it lands in
    if (arm_line < 0) begin
      arm(kind, target, armed);
      if (!double) h.safety.expect_low();
      h.send(1);
    end else begin
      fork
        h.send(1);
        begin
          wait (h.sof_count == 2 && h.beat_line == arm_line);
          h.wait_cycles(h.param("arm_delay"));
          arm(kind, target, armed);
          if (!double) h.safety.expect_low();
        end
      join
    end
    h.wait_records(2, RECORD_LIMIT);
    check_applied(double ? "double flip" : "single flip");
    if (!reference_seen) tb_error("the beat that reads the flipped word was never sent");

    if (double) begin
      if (h.params.exists("fifo_address")) check_fifo_rise(armed);
      else
        check_rise(armed, reference_cycle, $sformatf(
                   "frame 2 line %0d pair %0d", reference_line, reference_pair), h.param(
                   "transit_min"), h.param("transit_max"), 1'b0);
      h.check_fault(FLT_ECC_DATA_BIT);
      h.wait_status(STATUS_RECOVERING, 1'b0, RECOVERY_POLLS);
      h.send(2);
      h.wait_records(3, RECORD_LIMIT);
      h.wait_pair_clear(CLEAR_LIMIT);
      h.send(3);
      h.wait_records(4, RECORD_LIMIT);
      if (!record_ref_used(4)) tb_error("frame 4 was not filtered");
      finish_checks(32'(h.param("faults")), armed, 1);
    end else begin
      h.send(2);
      h.wait_records(3, RECORD_LIMIT);
      h.send(3);
      h.wait_records(4, RECORD_LIMIT);
      h.apb.read(REG_CORR_COUNT, corrected_after);
      $display(
          "corrected: CORR_COUNT %0d before, %0d after, %0d expected; record of frame 2 counts %0d",
          corrected_before, corrected_after, h.param("corrections"), h.records_seen.exists(2
          ) ? h.records_seen[2].words[4] : 0);
      if (corrected_after - corrected_before != 32'(h.param("corrections")))
        tb_error($sformatf(
                 "CORR_COUNT rose by %0d, expected %0d",
                 corrected_after - corrected_before,
                 h.param(
                     "corrections"
                 )
                 ));
      if (h.rise_cycles.size() != 0) tb_error("the fault pair rose for a corrected flip");
      if (!record_ref_used(3)) tb_error("frame 3 was not filtered");
      finish_checks(32'(h.param("faults")), armed, 0);
    end
  endtask

  // ------------------------------------------------------------------

  initial begin
    h.watch_writes = 1;
    h.begin_test();
    h.load_params("tnr_fault.txt");
    load_paths();
    make_run_directory();
    case (h.test_name)
      "read_error": test_read_error();
      "late_write": test_late_write();
      "abort_at_start": test_abort_at_start();
      "read_order": test_read_order();
      "reset_reads": test_reset_reads();
      "recovery_reads": test_recovery_reads();
      "overdue": test_overdue();
      "ref_crc": test_ref_crc();
      "first_cycle": test_first_cycle();
      "inject": test_inject();
      default: $fatal(1, "unknown test %s", h.test_name);
    endcase
    h.end_test();
  end

endmodule
