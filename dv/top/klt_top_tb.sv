// Top-level testbench

`timescale 1ns / 1ps

module klt_top_tb;
  import klt_tb_pkg::*;

  localparam real CLOCK_PERIOD = 3.0;
  localparam int unsigned INGRESS_TRANSIT = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Sensor stream
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [31:0] s_axis_tdata;
  logic [3:0] s_axis_tkeep;
  logic s_axis_tuser;
  logic s_axis_tlast;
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

  klt_tb_sensor sensor (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(s_axis_tvalid),
      .tready(s_axis_tready),
      .tdata (s_axis_tdata),
      .tkeep (s_axis_tkeep),
      .tuser (s_axis_tuser),
      .tlast (s_axis_tlast),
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
      .bready (m_axi_bready)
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

  assign detect = (m_axi_bvalid && m_axi_bready && m_axi_bresp[1]) || sensor_mark;

  klt_tb_safety_mon safety (
      .clk    (clk),
      .rst_n  (rst_n),
      .fault_p(fault_p),
      .fault_n(fault_n),
      .detect (detect)
  );

  klt_tb_scoreboard scoreboard ();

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
  // Common steps

  // Hold reset, release it between edges and return in the first cycle
  // after reset
  task automatic reset_block(input int unsigned cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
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

  task automatic bring_up(input int unsigned set);
    reset_block(16);
    wait_status(STATUS_INIT_BUSY, 1'b0, 20000);
    load_registers(set);
    commit();
    apb.write(REG_IRQ_ENABLE, 32'h1F);
    start();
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

  // ------------------------------------------------------------------
  // Tests

  // Frames of several sizes, formats, phases and ranges, one commit each
  task automatic test_frames();
    int unsigned frames;
    frames = scoreboard.slots;
    set_bus_load();
    sensor.gap_percent = 5;
    bring_up(0);
    for (int unsigned frame = 0; frame < frames; frame++) begin
      if (frame != 0) begin
        load_registers(frame);
        commit();
      end
      send(frame);
      wait_records(frame + 1, 400000);
    end
  endtask

  // Two frames back to back, the second committed while the first runs
  task automatic test_back_to_back_commit();
    set_bus_load();
    bring_up(0);
    sensor.line_blank = 8;
    fork
      begin
        send(0);
        send(1);
      end
      begin
        wait (sensor.current_line == 4);
        @(posedge clk);
        load_registers(1);
        apb.write(REG_CTRL, 32'd1 << CTRL_COMMIT);
        apb.read_check(REG_STATUS, 32'd1 << STATUS_BUSY, 32'd1 << STATUS_BUSY);
      end
    join
    wait_records(2, 400000);
    wait_status(STATUS_BUSY, 1'b0, 1000);
  endtask

  // Back-to-back small frames at minimum blanking
  task automatic test_minimum_blanking();
    int unsigned frames;
    frames = scoreboard.slots;
    set_bus_load();
    bring_up(0);
    sensor.line_blank = 2;
    for (int unsigned frame = 0; frame < frames; frame++) send(frame);
    wait_records(frames, 400000);
  endtask

  // Reset released while the sensor streams, then a clean first frame
  task automatic test_reset_midframe();
    int unsigned stop_after;
    int unsigned bursts;
    logic [31:0] value;
    set_bus_load();
    load_input(0);
    sensor.line_blank = 8;
    stop_after = 1000;
    rst_n <= 1'b0;
    fork
      begin
        while (sensor.frames_sent < stop_after) sensor.send_frame();
      end
      begin
        wait (sensor.frames_sent == 1 && sensor.current_line == int'(sensor.height / 2));
        @(negedge clk);
        rst_n <= 1'b1;
        repeat (2) @(posedge clk);

        // Access the block in the first cycle after reset
        apb.read_check(REG_ID, ID_VALUE, 32'hFFFF_FFFF);
        $display("reset: ID read in the first cycle after reset");
        apb.read_check(REG_STATUS, 32'd0, 32'd1 << STATUS_RUNNING);

        // Stay stopped for two frames with no fault and no write
        wait (sensor.frames_sent == 4);
        apb.read_check(REG_FAULT_STATUS, 32'd0, 32'hFFFF_FFFF);
        wait_status(STATUS_INIT_BUSY, 1'b0, 20000);
        load_registers(0);
        commit();
        if (mem.aw_count != 0 || mem.w_count != 0)
          tb_error(
              $sformatf(
              "reset: %0d addresses and %0d beats written before start", mem.aw_count, mem.w_count
              ));
        if (safety.rises != 0) tb_error($sformatf("reset: fault pair raised before start"));

        // Start in mid-frame so that exactly one full frame follows
        wait (sensor.current_line == int'(sensor.height / 2));
        @(posedge clk);
        stop_after = sensor.frames_sent + 2;
        start();
      end
    join
    wait_records(1, 400000);
    apb.read_check(REG_FAULT_STATUS, 32'd0, 32'hFFFF_FFFF);
    apb.read(REG_FRAME_COUNT, value);
    $display("reset: FRAME_COUNT %0d after the first frame", value);

    // Reset again while the next frame is being written
    bursts = mem.aw_count;
    fork
      send(0);
      begin
        wait (mem.aw_count >= bursts + 6);
        @(negedge clk);
        rst_n <= 1'b0;
        $display("reset: asserted at cycle %0d with %0d bursts outstanding", cycle,
                 mem.outstanding);
        repeat (8) @(posedge clk);
        scoreboard.restart();
        bursts = mem.aw_count;
        @(negedge clk);
        rst_n <= 1'b1;
        repeat (2) @(posedge clk);
        apb.read_check(REG_ID, ID_VALUE, 32'hFFFF_FFFF);
        apb.read_check(REG_FRAME_COUNT, 32'd0, 32'hFFFF_FFFF);
      end
    join

    // Bring the block up again without a new reset and check the next frame
    wait_status(STATUS_INIT_BUSY, 1'b0, 20000);
    load_registers(0);
    commit();
    if (mem.aw_count != bursts) tb_error("reset: memory written after reset before start");
    start();
    send(0);
    wait_records(1, 400000);
  endtask

  // A line one pixel short followed at once by SOF
  task automatic test_short_line_sof();
    set_bus_load();
    bring_up(0);
    sensor.short_line = 5;
    sensor.truncate_line = 5;
    send(0);
    send(1);
    wait_records(2, 400000);
    apb.read_check(REG_FAULT_STATUS, 32'd1 << klt_pkg::FLT_MALFORMED,
                   32'd1 << klt_pkg::FLT_MALFORMED);
    apb.read_check(REG_IRQ_STATUS, (32'd1 << IRQ_FRAME_ABORTED) | (32'd1 << IRQ_FRAME_DONE),
                   (32'd1 << IRQ_FRAME_ABORTED) | (32'd1 << IRQ_FRAME_DONE));
  endtask

  // SLVERR on the last burst of the Y plane, then of the UV plane
  task automatic test_slverr_last_burst();
    set_bus_load();
    bring_up(0);
    mem.inject_error(last_plane_byte(0, 0), RESP_SLVERR);
    send(0);
    wait_records(1, 400000);
    check_status_bit(REC_BUS_ERROR, 1'b1);
    send(1);
    wait_records(2, 400000);
    mem.inject_error(last_plane_byte(2, 1), RESP_SLVERR);
    send(2);
    wait_records(3, 400000);
    check_status_bit(REC_BUS_ERROR, 1'b1);
    send(3);
    wait_records(4, 400000);
    apb.read_check(REG_FAULT_STATUS, 32'd1 << klt_pkg::FLT_BUS_ERROR,
                   32'd1 << klt_pkg::FLT_BUS_ERROR);
    if (mem.error_q.size() != 0)
      tb_error($sformatf("slverr: %0d injected errors never hit a burst", mem.error_q.size()));
  endtask

  // Staging rewritten right after a grant and during a commit
  task automatic test_staging_rewrite();
    logic [31:0] count;
    logic [31:0] status;
    set_bus_load();
    bring_up(0);
    fork
      begin
        send(0);
        send(1);
        wait_records(2, 400000);
        send(2);
      end
      begin
        // Rewrite the staging as soon as frame 0 is granted
        do apb.read(REG_FRAME_COUNT, count); while (count == 32'd0);
        $display("staging: grant seen at cycle %0d", cycle);
        load_registers(1);
        apb.write(REG_CTRL, 32'd1 << CTRL_COMMIT);
        apb.read(REG_STATUS, status);
        if (!status[STATUS_BUSY] || sensor.frames_sent != 0)
          tb_error($sformatf(
                   "staging: the commit is not pending while frame 0 runs (status %h)", status));

        // Every staging write must fail while the commit is pending
        apb.expect_error(1'b1, REG_BAYER, 32'd3, 4'hF);
        apb.expect_error(1'b1, REG_FRAME_SIZE, 32'h0010_0040, 4'hF);
        apb.expect_error(1'b1, REG_GAMMA_BASE, 32'd0, 4'hF);
        apb.expect_error(1'b1, REG_Y_BASE_LO, 32'h0, 4'hF);
        wait_status(STATUS_BUSY, 1'b0, 200000);

        // Staging written after the commit must not reach a frame
        load_registers(2);
      end
    join
    wait_records(3, 400000);
  endtask

  // A frame aborted in its first rows between two good frames
  task automatic test_abort_early();
    set_bus_load();
    bring_up(0);
    send(0);
    sensor.short_line = 3;
    sensor.truncate_line = 3;
    send(1);
    send(2);
    wait_records(3, 400000);
  endtask

  // Detection to fault pair for a bus error and a malformed frame
  task automatic test_fault_latency();
    int unsigned bus_latency;
    int unsigned malformed_latency;
    set_bus_load();
    bring_up(0);

    // Bus error on the first Y burst
    mem.inject_error(scoreboard.plane_base(0, 0), RESP_SLVERR);
    send(0);
    wait_records(1, 400000);
    if (safety.measurements != 1) $fatal(1, "latency: no bus error detection was measured");
    bus_latency = safety.last_latency;
    send(1);
    wait_records(2, 400000);
    wait_pair_clear(2000);

    // Malformed frame: one long line in mid-frame
    sensor.long_line = 6;
    send(2);
    wait_records(3, 400000);
    if (safety.measurements != 2) $fatal(1, "latency: no malformed frame detection was measured");
    malformed_latency = safety.last_latency;
    send(3);
    wait_records(4, 400000);
    wait_pair_clear(2000);

    // The malformed beat is detected at the buffer output, which an empty
    // buffer reaches INGRESS_TRANSIT cycles after the input
    $display("latency: bus error response to fault pair %0d cycles (target 16)", bus_latency);
    $display(
        "latency: malformed beat at the input to fault pair %0d cycles, %0d from detection (target 16)",
        malformed_latency, malformed_latency - INGRESS_TRANSIT);
    if (bus_latency > 16) tb_error($sformatf("latency: bus error took %0d cycles", bus_latency));
    if (malformed_latency > 16 + INGRESS_TRANSIT)
      tb_error($sformatf(
               "latency: malformed frame took %0d cycles from the input", malformed_latency));
  endtask

  // Responses withheld past RESP_LIMIT, then released
  task automatic test_bvalid_withheld();
    logic [31:0] faults;
    set_bus_load();
    bring_up(0);
    fork
      send(0);
      begin
        wait (mem.aw_count != 0);
        mem.hold_b = 1;
        $display("memory: responses withheld from cycle %0d", cycle);
        repeat (4000) @(posedge clk);
        apb.read(REG_FAULT_STATUS, faults);
        if (!faults[klt_pkg::FLT_BUS_TIMEOUT])
          tb_error($sformatf("FAULT_STATUS %h lacks BUS_TIMEOUT after 4000 cycles", faults));
        if (scoreboard.records != 0) tb_error("a record was written while responses were held");
        mem.hold_b = 0;
        $display("memory: responses released at cycle %0d", cycle);
      end
    join
    wait_records(1, 400000);
    send(1);
    wait_records(2, 400000);
    wait_pair_clear(2000);
  endtask

  // A mid-line stall longer than the progress timeout, then clean frames
  task automatic test_midline_stall();
    set_bus_load();
    bring_up(0);
    sensor.stall_line   = 6;
    sensor.stall_cycles = 10000;
    send(0);
    wait_records(1, 400000);
    check_status_bit(REC_RECOVERY, 1'b1);
    apb.read_check(REG_FAULT_STATUS, 32'd1 << klt_pkg::FLT_PROGRESS,
                   32'd1 << klt_pkg::FLT_PROGRESS);
    send(1);
    send(2);
    wait_records(3, 400000);
    wait_pair_clear(2000);
  endtask

  // ------------------------------------------------------------------

  function automatic logic [39:0] last_plane_byte(input int unsigned slot, input bit uv);
    return scoreboard.plane_base(slot, uv) +
        40'((scoreboard.plane_rows(slot, uv) - 1) * scoreboard.plane_stride(slot, uv) +
            scoreboard.row_bytes(slot) - 1);
  endfunction

  task automatic check_status_bit(input int unsigned bit_index, input logic value);
    if (scoreboard.last_status[bit_index] !== value)
      tb_error($sformatf(
               "record status %h: bit %0d is not %b", scoreboard.last_status, bit_index, value));
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "no +TEST given");
    if (!$value$plusargs("VEC=%s", vector_directory)) $fatal(1, "no +VEC given");
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    $display("test %s, seed %0d, vectors %s, watchdog %0d cycles", test_name, seed,
             vector_directory, watchdog_cycles);
    sensor.set_seed(seed);
    mem.set_seed(seed);
    scoreboard.load(vector_directory);
    @(posedge clk);

    case (test_name)
      "frames": test_frames();
      "back_to_back_commit": test_back_to_back_commit();
      "minimum_blanking": test_minimum_blanking();
      "reset_midframe": test_reset_midframe();
      "short_line_sof": test_short_line_sof();
      "slverr_last_burst": test_slverr_last_burst();
      "staging_rewrite": test_staging_rewrite();
      "abort_early": test_abort_early();
      "fault_latency": test_fault_latency();
      "bvalid_withheld": test_bvalid_withheld();
      "midline_stall": test_midline_stall();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    // Settle and check the totals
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
    $display("summary: %0d checks failed", error_count);
    if (error_count == 0) $display("PASS");
    $finish;
  end

endmodule
