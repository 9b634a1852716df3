// Top-level test harness

`timescale 1ns / 1ps

module klt_tb_harness
  import klt_tb_pkg::*;
  import klt_tb_axi_read_pkg::*;
#(
    parameter int unsigned MAX_PIXELS = 3840 * 32
) (
    input logic extra_detect
);

  localparam real CLOCK_PERIOD = 3.0;
  localparam int unsigned GRANT_LIMIT = 200000;
  localparam int unsigned EB_PAIRS = 1024;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Sensor stream
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [31:0] s_axis_tdata;
  logic [3:0] s_axis_tkeep;
  logic s_axis_tuser;
  logic s_axis_tlast;
  logic [1:0] s_axis_tdest;
  logic sensor_mark;

  // Memory port
  logic [3:0] m_axi_awid;
  logic [39:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [3:0] m_axi_arid;
  logic [39:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [3:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;

  // Host port
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic fault_p;
  logic fault_n;

  logic detect;

  string test_name;
  string vector_directory;
  int unsigned seed = 1;
  longint unsigned watchdog_cycles = 4_000_000;
  longint unsigned cycle = 0;
  int unsigned reset_edges = 0;
  bit seen_reset = 0;
  bit low_before = 0;

  always #(CLOCK_PERIOD / 2) clk = ~clk;

  klt_isp dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tdest (s_axis_tdest),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq),
      .fault_p      (fault_p),
      .fault_n      (fault_n)
  );

  klt_tb_sensor #(
      .MAX_PIXELS(MAX_PIXELS)
  ) sensor (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(s_axis_tvalid),
      .tready(s_axis_tready),
      .tdata (s_axis_tdata),
      .tkeep (s_axis_tkeep),
      .tuser (s_axis_tuser),
      .tlast (s_axis_tlast),
      .tdest (s_axis_tdest),
      .mark  (sensor_mark)
  );

  klt_tb_axi_mem mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awcache(m_axi_awcache),
      .awprot (m_axi_awprot),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arcache(m_axi_arcache),
      .arprot (m_axi_arprot),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready)
  );

  klt_tb_apb_host apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  // Time the fault pair from the bus, the sensor and any report the
  // testbench adds. A faulty read beat is timed unless +READ_MARK=0, which a
  // test sets when such a beat may fall where the block drops it unchecked.
  bit mark_reads = 1;
  assign detect = (m_axi_bvalid && m_axi_bready && m_axi_bresp[1]) ||
      (mark_reads && m_axi_rvalid && m_axi_rready && mem.shown_fault) || sensor_mark ||
      extra_detect;

  klt_tb_safety_mon safety (
      .clk    (clk),
      .rst_n  (rst_n),
      .fault_p(fault_p),
      .fault_n(fault_n),
      .detect (detect)
  );

  klt_tb_scoreboard scoreboard ();

  // Track the elastic buffer occupancy at the path that the ingress
  // specification gives. The probe bound into the netlist leaves it unknown,
  // and the peak is then reported as not measured.
  int unsigned eb_peak = 0;
  bit eb_measured = 0;
  always @(posedge clk) begin
    if (rst_n && !$isunknown(dut.u_ingress.held)) begin
      eb_measured <= 1'b1;
      if (dut.u_ingress.held > eb_peak) eb_peak <= dut.u_ingress.held;
    end
  end

  // Sensor beats at the port, counted on the clock edge so that a process
  // woken at the same edge sees the counts before the beat
  int unsigned sof_count = 0;
  int unsigned beat_line = 0;
  int unsigned beat_pair = 0;
  int unsigned frame_lines = 0;
  bit trace = 0;
  longint unsigned sof_cycle[int unsigned];
  longint unsigned last_beat[int unsigned];

  always @(posedge clk) begin
    int unsigned frames;
    int unsigned line;
    int unsigned pair;
    if (rst_n === 1'b1 && s_axis_tvalid === 1'b1) begin
      frames = s_axis_tuser ? sof_count + 1 : sof_count;
      line   = s_axis_tuser ? 0 : beat_line;
      pair   = s_axis_tuser ? 0 : beat_pair;
      if (s_axis_tuser) begin
        sof_cycle[frames-1] = cycle;
        if (trace) $display("trace: sensor SOF %0d at cycle %0d", frames, cycle);
      end
      if (s_axis_tlast) begin
        line++;
        pair = 0;
        if (line == frame_lines && frames != 0) begin
          last_beat[frames-1] = cycle;
          if (trace) $display("trace: sensor last beat %0d at cycle %0d", frames, cycle);
        end
      end else begin
        pair++;
      end
      sof_count <= frames;
      beat_line <= line;
      beat_pair <= pair;
    end
  end

  // Trace each read address and burst end with +TRACE_READS
  bit trace_reads = 0;
  always @(posedge clk) begin
    if (trace_reads && m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1)
      $display("trace: AR %h len %0d at cycle %0d", m_axi_araddr, m_axi_arlen, cycle);
    if (trace_reads && m_axi_rvalid === 1'b1 && m_axi_rready === 1'b1 && m_axi_rlast === 1'b1)
      $display("trace: R last, response %0d, at cycle %0d", m_axi_rresp, cycle);
  end

  // Fault pair rises
  longint unsigned rise_cycles[$];
  logic pair_before = 1'b1;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) pair_before = 1'b1;
    else begin
      if (fault_p === 1'b1 && pair_before !== 1'b1) rise_cycles.push_back(cycle);
      pair_before = fault_p;
    end
  end

  function automatic longint first_rise_after(input longint unsigned from);
    foreach (rise_cycles[index])
    if (rise_cycles[index] >= from) return longint'(rise_cycles[index]);
    return -1;
  endfunction

  function automatic int unsigned rises_after(input longint unsigned from);
    int unsigned count;
    count = 0;
    foreach (rise_cycles[index]) if (rise_cycles[index] >= from) count++;
    return count;
  endfunction

  // Write channel watch, off unless a testbench sets watch_writes. Every
  // burst paired with its beats goes to written_q, and the event wakes the
  // testbench in the same cycle, before the response can reach the
  // scoreboard.
  bit watch_writes = 0;
  watch_address_t address_q[$];
  watch_beat_t beat_q[$];
  watch_burst_t written_q[$];
  record_t records_seen[int unsigned];
  bit aw_waiting = 0;
  bit w_waiting = 0;
  longint unsigned aw_shown = 0;
  longint unsigned w_shown = 0;
  event written;

  function automatic record_t record_of(input watch_burst_t burst);
    record_t record;
    for (int word = 0; word < 8; word++)
    record.words[word] = burst.beat[word/4].data[32*(word%4)+:32];
    record.aw_shown = burst.address.shown;
    record.aw_taken = burst.address.taken;
    return record;
  endfunction

  always @(posedge clk) begin
    logic [39:0] meta_base;
    watch_burst_t burst;
    record_t record;
    if (watch_writes && rst_n !== 1'b1) begin
      address_q.delete();
      beat_q.delete();
      aw_waiting <= 1'b0;
      w_waiting  <= 1'b0;
    end else if (watch_writes) begin
      // Note when each address and beat is first shown
      if (m_axi_awvalid === 1'b1 && !aw_waiting) aw_shown = cycle;
      if (m_axi_wvalid === 1'b1 && !w_waiting) w_shown = cycle;
      if (m_axi_awvalid && m_axi_awready)
        address_q.push_back('{addr: m_axi_awaddr, beats: m_axi_awlen + 1, shown: aw_shown,
                            taken: cycle});
      if (m_axi_wvalid && m_axi_wready)
        beat_q.push_back('{data: m_axi_wdata, shown: w_shown, taken: cycle});
      aw_waiting <= m_axi_awvalid === 1'b1 && m_axi_awready !== 1'b1;
      w_waiting  <= m_axi_wvalid === 1'b1 && m_axi_wready !== 1'b1;

      // Pair beats with their addresses and keep every record
      while (address_q.size() != 0 && beat_q.size() >= int'(address_q[0].beats)) begin
        burst.address = address_q.pop_front();
        for (int index = 0; index < int'(burst.address.beats); index++)
        burst.beat[index] = beat_q.pop_front();
        meta_base = scoreboard.slot_meta[0] - 40'((scoreboard.slot_count[0] % 16) * RECORD_BYTES);
        burst.record = burst.address.beats == 2 && burst.address.addr >= meta_base &&
            burst.address.addr < meta_base + 16 * RECORD_BYTES;
        if (burst.record) begin
          record = record_of(burst);
          records_seen[record.words[0]] = record;
        end
        written_q.push_back(burst);
      end
      if (written_q.size() != 0)->written;
    end
  end

  // Slot of the expected frame that a record belongs to, or -1
  function automatic int expected_slot(input logic [31:0] count);
    for (int slot = 0; slot < int'(scoreboard.slots); slot++)
    if (scoreboard.slot_count[slot] == count && !scoreboard.slot_recorded[slot]) return slot;
    return -1;
  endfunction

  // Overwrite one word of an expected record, for a field that the
  // testbench checks itself
  function automatic void patch_record(input int slot, input int unsigned offset,
                                       input logic [31:0] value);
    string file_name;
    logic [31:0] bytes[$];
    int file;
    file_name = $sformatf("%s/rec_%0d.hex", vector_directory, slot);
    if (read_hex(file_name, bytes) != int'(RECORD_BYTES)) begin
      tb_error($sformatf("%s does not hold a record", file_name));
      return;
    end
    for (int index = 0; index < 4; index++) bytes[offset+index] = 32'(value[8*index+:8]);
    file = $fopen(file_name, "w");
    foreach (bytes[index]) $fwrite(file, "%02h\n", bytes[index][7:0]);
    $fclose(file);
  endfunction

  // Hand answered bursts to the scoreboard
  always @(posedge clk) begin
    while (mem.done_q.size() != 0) scoreboard.take(mem.done_q.pop_front());
  end

  // Count cycles and stop a hung test
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= watchdog_cycles) begin
      $display(
          "watchdog: %0d records, %0d bursts issued, %0d answered, %0d beats, %0d sensor beats",
          scoreboard.records, mem.aw_count, mem.b_count, mem.w_count, sensor.beats_sent);
      $fatal(1, "watchdog: %s ran %0d cycles without finishing", test_name, watchdog_cycles);
    end
  end

  // Check the other ports against the reset table
  always @(posedge clk) begin
    low_before <= !rst_n;
    if (!rst_n) begin
      if (low_before && {pready, m_axi_awvalid, m_axi_wvalid, m_axi_bready, irq} !== 5'b00000)
        tb_error($sformatf(
                 "reset: pready %b awvalid %b wvalid %b bready %b irq %b in reset",
                 pready,
                 m_axi_awvalid,
                 m_axi_wvalid,
                 m_axi_bready,
                 irq
                 ));
      seen_reset  <= 1'b1;
      reset_edges <= 0;
    end else if (seen_reset) begin
      if (reset_edges < 1000) reset_edges <= reset_edges + 1;
      if (reset_edges == 1 && {pready, m_axi_awvalid, m_axi_wvalid, m_axi_bready, irq} !== 5'b00000)
        tb_error($sformatf(
                 "reset: pready %b awvalid %b wvalid %b bready %b irq %b in reset",
                 pready,
                 m_axi_awvalid,
                 m_axi_wvalid,
                 m_axi_bready,
                 irq
                 ));
      if (reset_edges == 2 && {m_axi_awvalid, m_axi_wvalid, irq} !== 3'b000)
        tb_error($sformatf(
                 "reset: awvalid %b wvalid %b irq %b in the first cycle after reset",
                 m_axi_awvalid,
                 m_axi_wvalid,
                 irq
                 ));
      if (reset_edges >= 2 && m_axi_bready !== 1'b1)
        tb_error($sformatf(
                 "reset: bready is %b in cycle %0d after reset", m_axi_bready, reset_edges - 1));
      if (reset_edges >= 2 && $isunknown({pready, irq, fault_p, fault_n}))
        tb_error($sformatf("reset: unknown value on pready, irq or the fault pair out of reset"));
    end
  end

  // ------------------------------------------------------------------
  // Test start and end

  // Read the plusargs, seed the models and load the expected frames
  task automatic begin_test();
    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "no +TEST given");
    if (!$value$plusargs("VEC=%s", vector_directory)) $fatal(1, "no +VEC given");
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    trace = $test$plusargs("VERBOSE");
    trace_reads = $test$plusargs("TRACE_READS");
    $display("test %s, seed %0d, vectors %s, watchdog %0d cycles", test_name, seed,
             vector_directory, watchdog_cycles);
    sensor.set_seed(seed);
    mem.set_seed(seed);
    set_read_knobs();
    scoreboard.load(vector_directory);
    @(posedge clk);
  endtask

  // Settle, check the totals and print the verdict
  task automatic end_test();
    repeat (200) @(posedge clk);
    if (scoreboard.missing_records() != 0)
      tb_error($sformatf("%0d expected frames have no record", scoreboard.missing_records()));
    if (safety.invalid_states != 0)
      tb_error($sformatf("fault pair showed %0d invalid states", safety.invalid_states));
    $display("summary: %0d records (%0d good, %0d aborted), %0d plane bursts, %0d failures",
             scoreboard.records, scoreboard.good_records, scoreboard.aborted_records,
             scoreboard.plane_bursts, scoreboard.failures);
    $display("summary: %0d bursts, at most %0d outstanding, %0d cycles", mem.aw_count,
             mem.max_outstanding, cycle);
    if (scoreboard.reference_records != 0)
      $display(
          "summary: %0d records with the reference used, %0d of them failed",
          scoreboard.reference_records,
          scoreboard.reference_failed_records
      );
    if (mem.ar_count != 0 || mem.stray_sent != 0) mem.report();
    if (mem.keep_bytes && mem.unloaded_reads != 0)
      tb_error($sformatf(
               "axi read: %0d beats read where the block wrote nothing", mem.unloaded_reads));
    if (eb_measured) $display("summary: elastic buffer peak %0d of %0d pairs", eb_peak, EB_PAIRS);
    else $display("summary: elastic buffer peak not measured, occupancy unknown");
    $display("summary: pair raised %0d times, longest measured latency %0d cycles", safety.rises,
             safety.max_latency);
    if (safety.hold_low)
      $display("summary: pair checked low for %0d cycles after the flip", safety.held_cycles);
    $display("summary: %0d checks failed", error_count);
    if (error_count == 0) $display("PASS");
    $finish;
  endtask

  // ------------------------------------------------------------------
  // Common steps

  // Hold reset, release it between edges and return in the first cycle
  // after reset
  longint unsigned reset_end_cycle = 0;

  task automatic reset_block(input int unsigned cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    reset_end_cycle = cycle;
  endtask

  // Test parameters of the vector generator, one name and value a line
  int params[string];

  task automatic load_params(input string file_name);
    string path;
    string key;
    int value;
    int file;
    path = {vector_directory, "/", file_name};
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(file, "%s %d\n", key, value) == 2) params[key] = value;
    $fclose(file);
  endtask

  function automatic int param(input string key);
    if (!params.exists(key)) $fatal(1, "%s has no parameter %s", vector_directory, key);
    return params[key];
  endfunction

  task automatic wait_cycles(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_until(input longint unsigned target);
    while (cycle < target) @(posedge clk);
  endtask

  task automatic load_registers(input int unsigned set);
    string file_name;
    int file;
    int fields;
    logic [15:0] addr;
    logic [31:0] data;
    int unsigned writes;
    file_name = $sformatf("%s/regs_%0d.txt", vector_directory, set);
    file = $fopen(file_name, "r");
    if (file == 0) $fatal(1, "cannot open %s", file_name);
    writes = 0;
    while (!$feof(
        file
    )) begin
      fields = $fscanf(file, "%h %h\n", addr, data);
      if (fields <= 0) break;
      if (fields != 2) $fatal(1, "%s: line %0d does not parse", file_name, writes + 1);
      apb.write(addr, data);
      writes++;
    end
    $fclose(file);
    $display("registers: set %0d written, %0d words", set, writes);
  endtask

  task automatic wait_status(input int unsigned bit_index, input logic value,
                             input int unsigned limit);
    logic [31:0] status;
    int unsigned polls;
    polls = 0;
    do begin
      apb.read(REG_STATUS, status);
      polls++;
      if (polls > limit)
        $fatal(1, "STATUS bit %0d did not become %b in %0d reads", bit_index, value, limit);
    end while (status[bit_index] !== value);
  endtask

  task automatic commit();
    apb.write(REG_CTRL, 32'd1 << CTRL_COMMIT);
    wait_status(STATUS_BUSY, 1'b0, 200000);
    apb.read_check(REG_STATUS, 32'd1 << STATUS_COMMITTED, 32'd1 << STATUS_COMMITTED);
    $display("registers: commit done at cycle %0d", cycle);
  endtask

  task automatic start();
    apb.write(REG_CTRL, 32'd1 << CTRL_START);
    $display("control: started at cycle %0d", cycle);
  endtask

  // Reset, program and commit, without START
  task automatic program_block(input int unsigned set);
    reset_block(16);
    wait_status(STATUS_INIT_BUSY, 1'b0, 20000);
    load_registers(set);
    commit();
    apb.write(REG_IRQ_ENABLE, 32'h1F);
  endtask

  task automatic bring_up(input int unsigned set);
    program_block(set);
    start();
  endtask

  task automatic read_status(output logic [31:0] status);
    apb.read(REG_STATUS, status);
  endtask

  task automatic arm_injection(input int unsigned kind, input int unsigned target,
                               input int unsigned flip_bit);
    apb.write(REG_INJ_CTRL, 32'd1 | (32'(kind) << 1) | (32'(target) << 8) | (32'(flip_bit) << 16));
  endtask

  task automatic load_input(input int unsigned frame);
    string file_name;
    int file;
    int fields;
    int unsigned index, width, height;
    file_name = $sformatf("%s/frames.txt", vector_directory);
    file = $fopen(file_name, "r");
    if (file == 0) $fatal(1, "cannot open %s", file_name);
    do begin
      fields = $fscanf(file, "%d %d %d\n", index, width, height);
      if (fields != 3) $fatal(1, "%s lists no input frame %0d", file_name, frame);
    end while (index != frame);
    $fclose(file);
    sensor.load_frame($sformatf("%s/frame_%0d.hex", vector_directory, frame), width, height);
  endtask

  task automatic send(input int unsigned frame);
    load_input(frame);
    $display("sensor: frame %0d (%0dx%0d) at cycle %0d", frame, sensor.width, sensor.height, cycle);
    sensor.send_frame();
  endtask

  // Print what the host can see, before a test gives up
  task automatic report_state();
    logic [31:0] status, faults, frames, irqs;
    apb.read(REG_STATUS, status);
    apb.read(REG_FAULT_STATUS, faults);
    apb.read(REG_FRAME_COUNT, frames);
    apb.read(REG_IRQ_STATUS, irqs);
    $display("state: STATUS %h FAULT_STATUS %h FRAME_COUNT %0d IRQ_STATUS %h pair %b%b", status,
             faults, frames, irqs, fault_p, fault_n);
    $display("state: %0d records, %0d bursts issued, %0d answered, %0d sensor beats",
             scoreboard.records, mem.aw_count, mem.b_count, sensor.beats_sent);
    $display("state: %0d reads issued, %0d beats returned, %0d reads outstanding", mem.ar_count,
             mem.r_count, mem.read_outstanding);
    scoreboard.check_waiting_planes();
  endtask

  task automatic wait_records(input int unsigned count, input int unsigned limit);
    longint unsigned started;
    started = cycle;
    while (scoreboard.records < count) begin
      @(posedge clk);
      if (cycle - started > limit) begin
        report_state();
        $fatal(1, "%0d of %0d records written after %0d cycles", scoreboard.records, count, limit);
      end
    end
  endtask

  task automatic wait_pair(input logic value, input int unsigned limit);
    longint unsigned started;
    started = cycle;
    while (fault_p !== value) begin
      @(posedge clk);
      if (cycle - started > limit) begin
        tb_error($sformatf("fault pair not %b after %0d cycles", value, limit));
        return;
      end
    end
  endtask

  task automatic wait_pair_clear(input int unsigned limit);
    longint unsigned started;
    started = cycle;
    while (fault_p !== 1'b0) begin
      @(posedge clk);
      if (cycle - started > limit) begin
        tb_error($sformatf("fault pair still at fault %0d cycles after the clean frame", limit));
        return;
      end
    end
  endtask

  // Bus load of the targets, with overrides for debugging
  task automatic set_bus_load();
    int unsigned value;
    mem.aw_drop_percent = 25;
    mem.w_drop_percent = 25;
    mem.resp_latency = 300;
    if ($value$plusargs("DROP=%d", value)) begin
      mem.aw_drop_percent = value;
      mem.w_drop_percent  = value;
    end
    if ($value$plusargs("LATENCY=%d", value)) mem.resp_latency = value;
    $display("memory: %0d%% ready drops, %0d-cycle responses", mem.aw_drop_percent,
             mem.resp_latency);
  endtask

  // Read channel knobs, each off unless its plusarg is given. A burst is
  // chosen by its ordinal since reset (0 the first) or by an address in it.
  task automatic set_read_knobs();
    int unsigned value;
    logic [39:0] addr;
    bit given;
    given = 0;
    if ($value$plusargs("READ_LATENCY=%d", value)) begin
      mem.latency = value;
      given = 1;
    end
    if ($value$plusargs("READ_JITTER=%d", value)) begin
      mem.jitter = value;
      given = 1;
    end
    if ($value$plusargs("AR_DROP=%d", value)) begin
      mem.ar_drop_percent = value;
      given = 1;
    end
    if ($value$plusargs("AR_HOLD=%d", value)) begin
      mem.ar_hold_cycles = value;
      given = 1;
    end
    if ($value$plusargs("R_DROP=%d", value)) begin
      mem.r_drop_percent = value;
      given = 1;
    end
    if ($value$plusargs("READ_EXOKAY=%d", value)) begin
      mem.exokay_percent = value;
      given = 1;
    end
    if ($value$plusargs("READ_SLVERR=%d", value)) mem.misbehave_burst(value, ODD_SLVERR);
    if ($value$plusargs("READ_DECERR=%d", value)) mem.misbehave_burst(value, ODD_DECERR);
    if ($value$plusargs("RLAST_EARLY=%d", value)) mem.misbehave_burst(value, ODD_LAST_EARLY);
    if ($value$plusargs("RLAST_LATE=%d", value)) mem.misbehave_burst(value, ODD_LAST_LATE);
    if ($value$plusargs("READ_HANG=%d", value)) mem.misbehave_burst(value, ODD_HANG);
    if ($value$plusargs("READ_HANG_CYCLES=%d", value)) mem.hang_cycles = value;
    if ($value$plusargs("READ_SLVERR_AT=%h", addr)) mem.misbehave(addr, ODD_SLVERR);
    if ($value$plusargs("READ_DECERR_AT=%h", addr)) mem.misbehave(addr, ODD_DECERR);
    if ($value$plusargs("RLAST_EARLY_AT=%h", addr)) mem.misbehave(addr, ODD_LAST_EARLY);
    if ($value$plusargs("RLAST_LATE_AT=%h", addr)) mem.misbehave(addr, ODD_LAST_LATE);
    if ($value$plusargs("READ_HANG_AT=%h", addr)) mem.misbehave(addr, ODD_HANG);
    if ($value$plusargs("READ_STRAY=%d", value)) mem.stray_at(value);
    if ($value$plusargs("READ_MARK=%d", value)) mark_reads = value != 0;
    given = given || mem.order_q.size() != 0 || mem.ordinal_q.size() != 0 ||
        mem.stray_cycle_q.size() != 0;
    if (given)
      $display(
          "memory: reads after %0d+%0d cycles, %0d%% ARREADY drops of %0d cycles, %0d%% RVALID drops, %0d burst faults, %0d stray beats",
          mem.latency,
          mem.jitter,
          mem.ar_drop_percent,
          mem.ar_hold_cycles,
          mem.r_drop_percent,
          mem.order_q.size() + mem.ordinal_q.size(),
          mem.stray_cycle_q.size()
      );
  endtask

  // Poll FRAME_COUNT from a sensor SOF until that frame is granted. The SOF
  // holds the buffer head until the grant, so every beat of the frame that
  // arrived by then is still in the elastic buffer.
  task automatic measure_grant(input int unsigned sof_number, input logic [31:0] count,
                               output int unsigned held_pairs, output longint unsigned waited);
    logic [31:0] value;
    longint unsigned started;
    held_pairs = 0;
    waited = 0;
    wait (sensor.sofs_sent >= sof_number);
    started = cycle;
    do begin
      apb.read(REG_FRAME_COUNT, value);
      if (cycle - started > GRANT_LIMIT) begin
        tb_error(
            $sformatf(
            "grant: FRAME_COUNT %0d, frame %0d not granted in %0d cycles", value, count, GRANT_LIMIT
            ));
        return;
      end
    end while (value < count);
    if (sensor.sofs_sent != sof_number) begin
      $display("grant: frame %0d granted after a later SOF arrived", count);
      return;
    end
    held_pairs = sensor.beats_sent - sensor.sof_beats;
    waited = cycle - sensor.sof_cycle;
    $display("grant: frame %0d granted %0d cycles after its SOF, %0d pairs held", count, waited,
             held_pairs);
  endtask

  // ------------------------------------------------------------------
  // Checks

  task automatic clear_faults();
    apb.write(REG_FAULT_STATUS, 32'hFFFF_FFFF);
    apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  endtask

  task automatic check_fault(input int unsigned bit_index);
    logic [31:0] faults;
    apb.read(REG_FAULT_STATUS, faults);
    if (!faults[bit_index])
      tb_error($sformatf(
               "FAULT_STATUS %h (%s) lacks bit %0d", faults, fault_names(faults), bit_index));
    else $display("faults: FAULT_STATUS %h (%s)", faults, fault_names(faults));
  endtask

  task automatic check_no_faults(input string when);
    logic [31:0] faults;
    apb.read(REG_FAULT_STATUS, faults);
    if (faults != 32'd0) tb_error($sformatf("FAULT_STATUS %h %s", faults, when));
    if (fault_p !== 1'b0) tb_error($sformatf("fault pair at fault %s", when));
  endtask

  task automatic check_status_bit(input int unsigned bit_index, input logic value);
    if (scoreboard.last_status[bit_index] !== value)
      tb_error($sformatf(
               "record status %h: bit %0d is not %b", scoreboard.last_status, bit_index, value));
  endtask

  task automatic check_faults_exactly(input logic [31:0] expected, input string when);
    logic [31:0] faults;
    apb.read(REG_FAULT_STATUS, faults);
    $display("faults: FAULT_STATUS %h (%s) %s", faults, fault_names(faults), when);
    if (faults != expected)
      tb_error($sformatf(
               "FAULT_STATUS %h %s, expected %h (%s)", faults, when, expected, fault_names(expected)
               ));
  endtask

  task automatic check_test_record(input logic failed);
    check_status_bit(REC_TEST_FRAME, 1'b1);
    check_status_bit(REC_TEST_FAILED, failed);
    $display("record: test frame status %h flags %h", scoreboard.last_status,
             scoreboard.last_flags);
  endtask

  task automatic check_dropped(input logic [31:0] expected);
    logic [31:0] dropped;
    apb.read(REG_TEST_DROPPED, dropped);
    $display("control: TEST_DROPPED %0d, expected %0d", dropped, expected);
    if (dropped != expected)
      tb_error($sformatf("TEST_DROPPED is %0d, expected %0d", dropped, expected));
  endtask

  // Every address taken must have had its beats and its response
  task automatic check_bursts_complete(input string when);
    $display("axi: %0d bursts, %0d beats and %0d responses %s", mem.aw_count, mem.w_count,
             mem.b_count, when);
    if (mem.address_q.size() != 0)
      tb_error($sformatf("axi: %0d bursts still wait for beats %s", mem.address_q.size(), when));
    if (mem.beat_q.size() != 0)
      tb_error($sformatf("axi: %0d beats without an address %s", mem.beat_q.size(), when));
    if (mem.outstanding != 0)
      tb_error($sformatf("axi: %0d bursts still wait for a response %s", mem.outstanding, when));
  endtask

  function automatic logic [39:0] last_plane_byte(input int unsigned slot, input bit uv);
    return scoreboard.plane_base(slot, uv) +
        40'((scoreboard.plane_rows(slot, uv) - 1) * scoreboard.plane_stride(slot, uv) +
            scoreboard.row_bytes(slot) - 1);
  endfunction

endmodule
