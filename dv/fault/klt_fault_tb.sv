// Fault and recovery testbench

`timescale 1ns / 1ps

module klt_fault_tb;
  import klt_tb_pkg::*;

  localparam real CLOCK_PERIOD = 3.0;
  localparam int unsigned FLT_ECC_DATA_BIT = 2;
  localparam int unsigned FLT_ECC_CONFIG_BIT = 3;
  localparam int unsigned FLT_ECC_STAGING_BIT = 4;
  localparam int unsigned FLT_COUNTER_BIT = 9;
  localparam int unsigned FLT_ECC_BACKUP_BIT = 10;
  localparam int unsigned STATUS_LOCKED = 4;
  localparam int unsigned STATUS_RECOVERING = 5;
  localparam int unsigned STATUS_COMMIT_FAILED = 7;
  localparam int unsigned IRQ_COMMIT_DONE = 3;
  localparam int unsigned IRQ_COMMIT_FAILED = 4;
  localparam int unsigned LB_SLOTS = 7;
  localparam int unsigned LB_CODE_W = 36;
  localparam int unsigned CFG_WORDS = klt_regs_pkg::CFG_WORDS;
  localparam int unsigned REG_CODE_W = 39;
  localparam int unsigned PAIR_LIMIT = 16;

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

  // Time the fault pair from the decoders' reports as well as from the bus
  // and the sensor
  logic linebuf_report;
  logic shadow_report;
  assign linebuf_report = dut.u_green.u_linebuf.uncorrectable;
  assign shadow_report = dut.u_regs.u_file.ecc_config;
  assign detect = (m_axi_bvalid && m_axi_bready && m_axi_bresp[1]) || sensor_mark ||
      linebuf_report || shadow_report;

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

  // Frame time of the loaded geometry for a given horizontal blanking
  function automatic int unsigned line_time(input int unsigned width, input int unsigned blank);
    return width / 2 + blank;
  endfunction

  // ------------------------------------------------------------------
  // Upsets in the block's storage

  `define LB_RAM(slot) dut.u_green.u_linebuf.g_slot[slot].u_ram
  `define LB_MEM(slot) `LB_RAM(slot).g_macros.g_row[0].g_column[0].u_macro.mem

  // Find a green line-buffer slot that reads at the coming edge; call
  // between edges
  function automatic int reading_slot(output logic [10:0] addr);
    logic [LB_SLOTS-1:0] en, we;
    logic [LB_SLOTS-1:0][10:0] slot_addr;
    en[0] = `LB_RAM(0).en;
    en[1] = `LB_RAM(1).en;
    en[2] = `LB_RAM(2).en;
    en[3] = `LB_RAM(3).en;
    en[4] = `LB_RAM(4).en;
    en[5] = `LB_RAM(5).en;
    en[6] = `LB_RAM(6).en;
    we[0] = `LB_RAM(0).we;
    we[1] = `LB_RAM(1).we;
    we[2] = `LB_RAM(2).we;
    we[3] = `LB_RAM(3).we;
    we[4] = `LB_RAM(4).we;
    we[5] = `LB_RAM(5).we;
    we[6] = `LB_RAM(6).we;
    slot_addr[0] = `LB_RAM(0).addr;
    slot_addr[1] = `LB_RAM(1).addr;
    slot_addr[2] = `LB_RAM(2).addr;
    slot_addr[3] = `LB_RAM(3).addr;
    slot_addr[4] = `LB_RAM(4).addr;
    slot_addr[5] = `LB_RAM(5).addr;
    slot_addr[6] = `LB_RAM(6).addr;
    for (int slot = 0; slot < int'(LB_SLOTS); slot++) begin
      if (en[slot] === 1'b1 && we[slot] === 1'b0) begin
        addr = slot_addr[slot];
        return slot;
      end
    end
    return -1;
  endfunction

  // Tell whether a slot accesses an address at the coming edge
  function automatic bit slot_access(input int slot, input logic [10:0] addr, input bit write);
    logic en, we;
    logic [10:0] slot_addr;
    case (slot)
      0: {en, we, slot_addr} = {`LB_RAM(0).en, `LB_RAM(0).we, `LB_RAM(0).addr};
      1: {en, we, slot_addr} = {`LB_RAM(1).en, `LB_RAM(1).we, `LB_RAM(1).addr};
      2: {en, we, slot_addr} = {`LB_RAM(2).en, `LB_RAM(2).we, `LB_RAM(2).addr};
      3: {en, we, slot_addr} = {`LB_RAM(3).en, `LB_RAM(3).we, `LB_RAM(3).addr};
      4: {en, we, slot_addr} = {`LB_RAM(4).en, `LB_RAM(4).we, `LB_RAM(4).addr};
      5: {en, we, slot_addr} = {`LB_RAM(5).en, `LB_RAM(5).we, `LB_RAM(5).addr};
      default: {en, we, slot_addr} = {`LB_RAM(6).en, `LB_RAM(6).we, `LB_RAM(6).addr};
    endcase
    return en === 1'b1 && we === write && slot_addr === addr;
  endfunction

  task automatic flip_linebuf(input int slot, input logic [10:0] addr,
                              input logic [LB_CODE_W-1:0] mask);
    case (slot)
      0: `LB_MEM(0) [addr] = `LB_MEM(0) [addr] ^ mask;
      1: `LB_MEM(1) [addr] = `LB_MEM(1) [addr] ^ mask;
      2: `LB_MEM(2) [addr] = `LB_MEM(2) [addr] ^ mask;
      3: `LB_MEM(3) [addr] = `LB_MEM(3) [addr] ^ mask;
      4: `LB_MEM(4) [addr] = `LB_MEM(4) [addr] ^ mask;
      5: `LB_MEM(5) [addr] = `LB_MEM(5) [addr] ^ mask;
      default: `LB_MEM(6) [addr] = `LB_MEM(6) [addr] ^ mask;
    endcase
    $display("upset: green line buffer slot %0d word %0d, mask %h, at cycle %0d (line %0d)", slot,
             addr, mask, cycle, sensor.current_line);
  endtask

  // Flip bits of a word read at the next edge once the sensor reaches a line
  task automatic upset_linebuf_read(input int unsigned line, input logic [LB_CODE_W-1:0] mask,
                                    output int slot, output logic [10:0] addr);
    wait (sensor.current_line == int'(line));
    do begin
      @(negedge clk);
      slot = reading_slot(addr);
    end while (slot < 0 || addr < 11'd4);
    flip_linebuf(slot, addr, mask);
  endtask

  // Flip bits of one register file word
  typedef enum int {
    SET_WORKING,
    SET_BACKUP,
    SET_RESERVE,
    SET_SHADOW
  } reg_set_e;

  task automatic flip_register(input reg_set_e set, input int unsigned slot,
                               input logic [REG_CODE_W-1:0] mask);
    case (set)
      SET_WORKING: dut.u_regs.u_file.working[slot] = dut.u_regs.u_file.working[slot] ^ mask;
      SET_BACKUP: dut.u_regs.u_file.backup[slot] = dut.u_regs.u_file.backup[slot] ^ mask;
      SET_SHADOW: dut.u_regs.u_file.shadow_code[slot] = dut.u_regs.u_file.shadow_code[slot] ^ mask;
      default: dut.u_regs.u_file.reserve[slot] = dut.u_regs.u_file.reserve[slot] ^ mask;
    endcase
    $display("upset: %s register slot %0d (offset %h), mask %h, at cycle %0d", set.name(), slot,
             klt_regs_pkg::slot_offset(slot), mask, cycle);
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
    if (!faults[bit_index]) tb_error($sformatf("FAULT_STATUS %h lacks bit %0d", faults, bit_index));
    else $display("faults: FAULT_STATUS %h", faults);
  endtask

  task automatic check_no_faults(input string when);
    logic [31:0] faults;
    apb.read(REG_FAULT_STATUS, faults);
    if (faults != 32'd0) tb_error($sformatf("FAULT_STATUS %h %s", faults, when));
    if (fault_p !== 1'b0) tb_error($sformatf("fault pair at fault %s", when));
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

  task automatic wait_recovered(input int unsigned limit);
    logic [31:0] status;
    int unsigned polls;
    polls = 0;
    do begin
      apb.read(REG_STATUS, status);
      polls++;
      if (polls > limit) begin
        tb_error($sformatf("STATUS.RECOVERING still set after %0d reads", limit));
        return;
      end
    end while (status[STATUS_RECOVERING]);
  endtask

  // Commit the staging and expect the stage pass to cancel it
  task automatic commit_cancelled();
    logic [31:0] status;
    logic [31:0] irqs;
    apb.write(REG_CTRL, 32'd1 << CTRL_COMMIT);
    wait_status(STATUS_BUSY, 1'b0, 200000);
    apb.read(REG_STATUS, status);
    apb.read(REG_IRQ_STATUS, irqs);
    $display("registers: commit ended at cycle %0d, STATUS %h IRQ_STATUS %h", cycle, status, irqs);
    if (!status[STATUS_COMMIT_FAILED]) tb_error("commit: STATUS.COMMIT_FAILED not set");
    if (!status[STATUS_COMMITTED]) tb_error("commit: STATUS.COMMITTED lost by a cancelled commit");
    if (!irqs[IRQ_COMMIT_FAILED]) tb_error("commit: IRQ_STATUS.COMMIT_FAILED not set");
    check_fault(FLT_ECC_STAGING_BIT);
    wait_pair(1'b1, PAIR_LIMIT);
  endtask

  // Arm a double flip and rewrite one table word with its staged value
  task automatic upset_table_write(input int unsigned target, input logic [15:0] addr);
    logic [31:0] value;
    logic [31:0] inj;
    apb.read(addr, value);
    apb.write(REG_INJ_CTRL, 32'd1 | (32'd1 << 1) | (target << 8));
    apb.write(addr, value);
    apb.read(REG_INJ_CTRL, inj);
    if (inj[0]) tb_error($sformatf("INJ_CTRL %h still armed after the table write", inj));
    $display("upset: double flip armed for table word %h (value %h) at cycle %0d", addr, value,
             cycle);
  endtask

  // ------------------------------------------------------------------
  // Tests

  // Double-bit errors in shading and gamma staging before a commit
  task automatic test_staging_ecc();
    logic [31:0] value;
    logic [31:0] status;
    set_bus_load();
    bring_up(0);
    send(0);
    wait_records(1, 400000);
    load_registers(1);

    // Shading grid staging word
    upset_table_write(1, 16'h4000 + 16'd4 * 16'd300);
    commit_cancelled();
    apb.read(16'h4000 + 16'd4 * 16'd300, value);
    apb.write(16'h4000 + 16'd4 * 16'd300, value);
    clear_faults();
    send(1);
    wait_records(2, 400000);
    wait_pair(1'b0, 2000);

    // Gamma staging word
    upset_table_write(2, REG_GAMMA_BASE + 16'd4 * 16'd200);
    commit_cancelled();
    apb.read(REG_GAMMA_BASE + 16'd4 * 16'd200, value);
    apb.write(REG_GAMMA_BASE + 16'd4 * 16'd200, value);
    clear_faults();
    send(2);
    wait_records(3, 400000);
    wait_pair(1'b0, 2000);

    // Clean staging commits and reaches the next frame
    commit();
    apb.read(REG_STATUS, status);
    if (status[STATUS_COMMIT_FAILED])
      tb_error("commit: COMMIT_FAILED not cleared by a clean commit");
    send(3);
    wait_records(4, 400000);
    check_no_faults("after the clean commit");
  endtask

  // Double-bit error in a green line-buffer word during a frame
  task automatic test_linebuf_double();
    int slot;
    logic [10:0] addr;
    longint unsigned report_cycle;
    longint unsigned pair_cycle;
    set_bus_load();
    bring_up(0);
    send(0);
    wait_records(1, 400000);
    fork
      send(1);
      begin
        upset_linebuf_read(8, LB_CODE_W'(3), slot, addr);
        wait (linebuf_report === 1'b1);
        report_cycle = cycle;
        $display("upset: decoder reported the word at cycle %0d", cycle);
        wait (fault_p === 1'b1);
        pair_cycle = cycle;
        $display("latency: line-buffer report to fault pair %0d cycles (target %0d)",
                 pair_cycle - report_cycle, PAIR_LIMIT);
        if (pair_cycle - report_cycle > PAIR_LIMIT)
          tb_error($sformatf("latency: %0d cycles", pair_cycle - report_cycle));
      end
    join
    send(2);
    send(3);
    wait_records(4, 400000);
    check_fault(FLT_ECC_DATA_BIT);
    wait_pair(1'b0, 2000);
    if (safety.max_latency > PAIR_LIMIT)
      tb_error($sformatf("latency: monitor measured %0d cycles", safety.max_latency));
  endtask

  // Double-bit error in the reserve word that the grant loads
  task automatic test_shadow_double();
    int unsigned candidates[2];
    int unsigned slot;
    int unsigned walk;
    bit shadow_upset;

    // The register checker holds the reserve stable outside an apply pass, so
    // +UPSET=shadow upsets the shadow word in the cycle after the load instead
    shadow_upset = $test$plusargs("UPSET=shadow");
    set_bus_load();
    bring_up(0);
    send(0);
    wait_records(1, 400000);
    candidates[0] = klt_regs_pkg::slot_of(REG_BAYER);
    candidates[1] = klt_regs_pkg::slot_of(REG_COLOR_CTRL);

    // Commit again so that the next grant loads the shadow set
    commit();
    fork
      send(1);
      begin
        // Pick the slot the scrubber reaches last, so that it cannot raise
        // ECC_BACKUP on the reserve before the frame is aborted
        do @(negedge clk); while (dut.u_regs.u_file.grant_load !== 1'b1);
        walk = int'(dut.u_regs.u_file.walk_q);
        slot = candidates[0];
        if ((candidates[0] + CFG_WORDS - walk) % CFG_WORDS < 24) slot = candidates[1];
        if (shadow_upset) begin
          @(negedge clk);
          flip_register(SET_SHADOW, slot, REG_CODE_W'(3));
        end else begin
          flip_register(SET_RESERVE, slot, REG_CODE_W'(3));
        end
        wait (fault_p === 1'b1);
        $display("upset: fault pair at cycle %0d", cycle);

        // The repair must restore the word in its first cycle; the slot was
        // chosen so that the scrubber cannot reach it first
        do @(negedge clk); while (dut.u_regs.u_file.repair !== 1'b1);
        @(negedge clk);
        if (dut.u_regs.u_file.shadow_code[slot] !== dut.u_regs.u_file.backup[slot])
          tb_error($sformatf(
                   "shadow slot %0d is %h after the first repair cycle, backup %h",
                   slot,
                   dut.u_regs.u_file.shadow_code[slot],
                   dut.u_regs.u_file.backup[slot]
                   ));
        else $display("upset: shadow slot %0d repaired at cycle %0d", slot, cycle);
      end
    join
    send(2);
    send(3);
    wait_records(4, 400000);
    check_fault(FLT_ECC_CONFIG_BIT);
    if (dut.u_regs.u_file.shadow_code[slot] !== dut.u_regs.u_file.backup[slot] ||
        dut.u_regs.u_file.reserve[slot] !== dut.u_regs.u_file.backup[slot])
      tb_error($sformatf(
               "slot %0d not repaired: shadow %h reserve %h backup %h",
               slot,
               dut.u_regs.u_file.shadow_code[slot],
               dut.u_regs.u_file.reserve[slot],
               dut.u_regs.u_file.backup[slot]
               ));
    wait_pair(1'b0, 2000);
  endtask

  // Frame counter upsets, by injection and by a direct flip
  task automatic test_counter_upset();
    logic [31:0] count;
    logic [31:0] inj;
    set_bus_load();
    bring_up(0);
    send(0);
    wait_records(1, 400000);

    // Copy A by INJ_CTRL, kind 2, bit 1
    fork
      send(1);
      begin
        wait (sensor.current_line == 6);
        apb.write(REG_INJ_CTRL, 32'd1 | (32'd2 << 1) | (32'd0 << 8) | (32'd1 << 16));
        $display("upset: counter injection written at cycle %0d", cycle);
        apb.read(REG_INJ_CTRL, inj);
        if (inj[0]) tb_error($sformatf("INJ_CTRL %h still armed", inj));
      end
    join
    send(2);
    send(3);
    wait_records(4, 400000);
    check_fault(FLT_COUNTER_BIT);
    wait_pair(1'b0, 2000);
    clear_faults();

    // Copy B of the safety manager, flipped directly
    fork
      send(4);
      begin
        wait (sensor.current_line == 6);
        @(negedge clk);
        dut.u_safety.frame_b_q = dut.u_safety.frame_b_q ^ 32'h4;
        $display("upset: frame counter copy B flipped at cycle %0d", cycle);
      end
    join
    send(5);
    send(6);
    wait_records(7, 400000);
    check_fault(FLT_COUNTER_BIT);
    wait_pair(1'b0, 2000);
    apb.read(REG_FRAME_COUNT, count);
    if (count != 32'd7) tb_error($sformatf("FRAME_COUNT %0d after 7 frames", count));
    if (dut.u_safety.frame_a_q !== count || dut.u_safety.frame_b_q !== count)
      tb_error($sformatf(
               "counter copies %0d %0d, FRAME_COUNT %0d",
               dut.u_safety.frame_a_q,
               dut.u_safety.frame_b_q,
               count
               ));

    // The fault must not come back
    clear_faults();
    repeat (2000) @(posedge clk);
    check_no_faults("2,000 cycles after the second recovery");
  endtask

  // Double-bit error in a locked working word
  task automatic test_locked_double();
    int unsigned slot;
    logic [31:0] status;
    int unsigned rises;
    set_bus_load();
    bring_up(0);
    apb.read(REG_STATUS, status);
    if (!status[STATUS_LOCKED]) tb_error($sformatf("STATUS %h: LOCKED not set", status));
    send(0);
    wait_records(1, 400000);
    slot = klt_regs_pkg::slot_of(REG_PAIR_MASK);
    fork
      send(1);
      begin
        wait (sensor.current_line == 3);
        @(negedge clk);
        flip_register(SET_WORKING, slot, REG_CODE_W'(3));
        wait_pair(1'b1, 200);
        $display("upset: fault pair at cycle %0d", cycle);
      end
    join
    wait_records(2, 400000);
    if (dut.u_regs.u_file.working[slot] !== dut.u_regs.u_file.reserve[slot])
      tb_error($sformatf(
               "locked working word %h not repaired from the reserve %h",
               dut.u_regs.u_file.working[slot],
               dut.u_regs.u_file.reserve[slot]
               ));
    apb.read_check(REG_PAIR_MASK, 32'd0, 32'hFFFF_FFFF);
    check_fault(FLT_ECC_STAGING_BIT);
    clear_faults();
    rises = safety.rises;
    send(2);
    wait_records(3, 400000);
    wait_pair(1'b0, 2000);
    send(3);
    wait_records(4, 400000);
    check_no_faults("after the clean frames");
    if (safety.rises != rises) tb_error("the fault pair rose again after the repair");
    if (safety.falls == 0) tb_error("the fault pair never dropped");
  endtask

  // Double-bit error in a backup word between a passed commit and the grant
  task automatic test_backup_double();
    int unsigned slot;
    set_bus_load();
    bring_up(0);
    send(0);
    wait_records(1, 400000);
    load_registers(1);
    commit();
    slot = klt_regs_pkg::slot_of(REG_BAYER);
    @(negedge clk);
    flip_register(SET_BACKUP, slot, REG_CODE_W'(3));
    repeat (400) @(posedge clk);
    check_fault(FLT_ECC_BACKUP_BIT);
    if (dut.u_regs.u_file.backup[slot] !== dut.u_regs.u_file.reserve[slot])
      tb_error($sformatf(
               "backup word %h not rewritten from the reserve %h",
               dut.u_regs.u_file.backup[slot],
               dut.u_regs.u_file.reserve[slot]
               ));
    if (fault_p !== 1'b1) tb_error("fault pair not at fault after ECC_BACKUP");
    clear_faults();
    send(1);
    wait_records(2, 400000);
    wait_pair(1'b0, 2000);
    send(2);
    wait_records(3, 400000);
    check_no_faults("after the new set");
  endtask

  // Single-bit error in a green line-buffer word
  task automatic test_linebuf_single();
    int slot;
    logic [10:0] addr;
    logic [31:0] count_before;
    logic [31:0] count_after;
    int unsigned reads;
    bit tracking;
    set_bus_load();
    bring_up(0);
    send(0);
    wait_records(1, 400000);
    apb.read(REG_CORR_COUNT, count_before);
    reads = 0;
    fork
      send(1);
      begin
        upset_linebuf_read(8, LB_CODE_W'(1) << 5, slot, addr);

        // Count the reads of the upset word until it is overwritten
        tracking = 1;
        while (tracking) begin
          if (slot_access(slot, addr, 1'b0)) reads++;
          if (slot_access(slot, addr, 1'b1)) tracking = 0;
          if (sensor.current_line < 0) tracking = 0;
          @(negedge clk);
        end
        $display("upset: word read %0d times before it was overwritten", reads);
      end
    join
    wait_records(2, 400000);
    apb.read(REG_CORR_COUNT, count_after);
    $display("corrected: CORR_COUNT %0d before, %0d after", count_before, count_after);
    if (count_after - count_before != reads)
      tb_error($sformatf("CORR_COUNT rose by %0d for %0d reads", count_after - count_before, reads
               ));
    if (scoreboard.last_flags != 32'd0)
      tb_error($sformatf("record fault word %h", scoreboard.last_flags));
    send(2);
    wait_records(3, 400000);
    check_no_faults("after a corrected error");
    if (safety.rises != 0) tb_error("the fault pair rose for a corrected error");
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
      "staging_ecc": test_staging_ecc();
      "linebuf_double": test_linebuf_double();
      "shadow_double": test_shadow_double();
      "counter_upset": test_counter_upset();
      "locked_double": test_locked_double();
      "backup_double": test_backup_double();
      "linebuf_single": test_linebuf_single();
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
    $display("summary: pair raised %0d times, longest measured latency %0d cycles, %0d cycles",
             safety.rises, safety.max_latency, cycle);
    $display("summary: %0d checks failed", error_count);
    if (error_count == 0) $display("PASS");
    $finish;
  end

endmodule
