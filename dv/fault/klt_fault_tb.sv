// Fault and recovery testbench

`timescale 1ns / 1ps

module klt_fault_tb;
  import klt_tb_pkg::*;

  localparam int unsigned FLT_MALFORMED_BIT = 1;
  localparam int unsigned FLT_ECC_DATA_BIT = 2;
  localparam int unsigned FLT_ECC_CONFIG_BIT = 3;
  localparam int unsigned FLT_ECC_STAGING_BIT = 4;
  localparam int unsigned FLT_PROGRESS_BIT = 8;
  localparam int unsigned FLT_COUNTER_BIT = 9;
  localparam int unsigned FLT_ECC_BACKUP_BIT = 10;
  localparam int unsigned STATUS_LOCKED = 4;
  localparam int unsigned STATUS_COMMIT_FAILED = 7;
  localparam int unsigned IRQ_COMMIT_FAILED = 4;
  localparam int unsigned LB_SLOTS = 7;
  localparam int unsigned LB_CODE_W = 36;
  localparam int unsigned CFG_WORDS = klt_regs_pkg::CFG_WORDS;
  localparam int unsigned REG_CODE_W = 39;
  localparam int unsigned PAIR_LIMIT = 16;
  localparam int unsigned PAIR_RETURN = 2;
  localparam int unsigned RECORD_WAIT = 400000;

  // The register scrubber finds a working word by 425 cycles after it is
  // stored when nothing else accesses the RAM, and by 637 under the most APB
  // traffic
  localparam int unsigned REG_SCRUB_FOUND = 425;

  // Time the fault pair from the decoders' reports as well
  logic linebuf_report;
  logic shadow_report;

  klt_tb_harness h (.extra_detect(linebuf_report || shadow_report));

  assign linebuf_report = h.dut.u_green.u_linebuf.uncorrectable;
  assign shadow_report  = h.dut.u_regs.u_file.ecc_config;

  // ------------------------------------------------------------------
  // Upsets in the block's storage

  `define LB_RAM(slot) h.dut.u_green.u_linebuf.g_slot[slot].u_ram
  `define REG_MEM(ram, r, c) h.dut.u_regs.u_file.ram.g_macros.g_row[r].g_column[c].u_macro.mem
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
             addr, mask, h.cycle, h.sensor.current_line);
  endtask

  // Flip bits of a word read at the next edge once the sensor reaches a line
  task automatic upset_linebuf_read(input int unsigned line, input logic [LB_CODE_W-1:0] mask,
                                    output int slot, output logic [10:0] addr);
    wait (h.sensor.current_line == int'(line));
    do begin
      @(negedge h.clk);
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

  // Read and flip the register RAMs through their tiling
  `include "klt_tb_regs_ram.svh"

  function automatic logic [REG_CODE_W-1:0] set_word(input reg_set_e set, input int unsigned slot);
    return REG_CODE_W'(reg_ram_word(set == SET_BACKUP, slot));
  endfunction

  task automatic flip_register(input reg_set_e set, input int unsigned slot,
                               input logic [REG_CODE_W-1:0] mask);
    case (set)
      SET_WORKING, SET_BACKUP: reg_ram_flip(set == SET_BACKUP, slot, mask);
      SET_SHADOW:
      h.dut.u_regs.u_file.shadow_code[slot] = h.dut.u_regs.u_file.shadow_code[slot] ^ mask;
      default: h.dut.u_regs.u_file.reserve[slot] = h.dut.u_regs.u_file.reserve[slot] ^ mask;
    endcase
    $display("upset: %s register slot %0d (offset %h), mask %h, at cycle %0d", set.name(), slot,
             klt_regs_pkg::slot_offset(slot), mask, h.cycle);
  endtask

  // Commit the staging and expect the stage pass to cancel it
  task automatic commit_cancelled();
    logic [31:0] status;
    logic [31:0] irqs;
    h.apb.write(REG_CTRL, 32'd1 << CTRL_COMMIT);
    h.wait_status(STATUS_BUSY, 1'b0, 200000);
    h.apb.read(REG_STATUS, status);
    h.apb.read(REG_IRQ_STATUS, irqs);
    $display("registers: commit ended at cycle %0d, STATUS %h IRQ_STATUS %h", h.cycle, status,
             irqs);
    if (!status[STATUS_COMMIT_FAILED]) tb_error("commit: STATUS.COMMIT_FAILED not set");
    if (!status[STATUS_COMMITTED]) tb_error("commit: STATUS.COMMITTED lost by a cancelled commit");
    if (!irqs[IRQ_COMMIT_FAILED]) tb_error("commit: IRQ_STATUS.COMMIT_FAILED not set");
    h.check_fault(FLT_ECC_STAGING_BIT);
    h.wait_pair(1'b1, PAIR_LIMIT);
  endtask

  // Arm a double flip and rewrite one table word with its staged value
  task automatic upset_table_write(input int unsigned target, input logic [15:0] addr);
    logic [31:0] value;
    logic [31:0] inj;
    h.apb.read(addr, value);
    h.apb.write(REG_INJ_CTRL, 32'd1 | (32'd1 << 1) | (target << 8));
    h.apb.write(addr, value);
    h.apb.read(REG_INJ_CTRL, inj);
    if (inj[0]) tb_error($sformatf("INJ_CTRL %h still armed after the table write", inj));
    $display("upset: double flip armed for table word %h (value %h) at cycle %0d", addr, value,
             h.cycle);
  endtask

  // ------------------------------------------------------------------
  // Tests

  // Double-bit errors in shading and gamma staging before a commit
  task automatic test_staging_ecc();
    logic [31:0] value;
    logic [31:0] status;
    h.set_bus_load();
    h.bring_up(0);
    h.send(0);
    h.wait_records(1, 400000);
    h.load_registers(1);

    // Shading grid staging word
    upset_table_write(1, 16'h4000 + 16'd4 * 16'd300);
    commit_cancelled();
    h.apb.read(16'h4000 + 16'd4 * 16'd300, value);
    h.apb.write(16'h4000 + 16'd4 * 16'd300, value);
    h.clear_faults();
    h.send(1);
    h.wait_records(2, 400000);
    h.wait_pair(1'b0, 2000);

    // Gamma staging word
    upset_table_write(2, REG_GAMMA_BASE + 16'd4 * 16'd200);
    commit_cancelled();
    h.apb.read(REG_GAMMA_BASE + 16'd4 * 16'd200, value);
    h.apb.write(REG_GAMMA_BASE + 16'd4 * 16'd200, value);
    h.clear_faults();
    h.send(2);
    h.wait_records(3, 400000);
    h.wait_pair(1'b0, 2000);

    // Clean staging commits and reaches the next frame
    h.commit();
    h.apb.read(REG_STATUS, status);
    if (status[STATUS_COMMIT_FAILED])
      tb_error("commit: COMMIT_FAILED not cleared by a clean commit");
    h.send(3);
    h.wait_records(4, 400000);
    h.check_no_faults("after the clean commit");
  endtask

  // Double-bit error in a green line-buffer word during a frame
  task automatic test_linebuf_double();
    int slot;
    logic [10:0] addr;
    longint unsigned report_cycle;
    longint unsigned pair_cycle;
    h.set_bus_load();
    h.bring_up(0);
    h.send(0);
    h.wait_records(1, 400000);
    fork
      h.send(1);
      begin
        upset_linebuf_read(8, LB_CODE_W'(3), slot, addr);
        wait (linebuf_report === 1'b1);
        report_cycle = h.cycle;
        $display("upset: decoder reported the word at cycle %0d", h.cycle);
        wait (h.fault_p === 1'b1);
        pair_cycle = h.cycle;
        $display("latency: line-buffer report to fault pair %0d cycles (target %0d)",
                 pair_cycle - report_cycle, PAIR_LIMIT);
        if (pair_cycle - report_cycle > PAIR_LIMIT)
          tb_error($sformatf("latency: %0d cycles", pair_cycle - report_cycle));
      end
    join
    h.send(2);
    h.send(3);
    h.wait_records(4, 400000);
    h.check_fault(FLT_ECC_DATA_BIT);
    h.wait_pair(1'b0, 2000);
    if (h.safety.max_latency > PAIR_LIMIT)
      tb_error($sformatf("latency: monitor measured %0d cycles", h.safety.max_latency));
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
    h.set_bus_load();
    h.bring_up(0);
    h.send(0);
    h.wait_records(1, 400000);
    candidates[0] = klt_regs_pkg::slot_of(REG_BAYER);
    candidates[1] = klt_regs_pkg::slot_of(REG_COLOR_CTRL);

    // Commit again so that the next grant loads the shadow set
    h.commit();
    fork
      h.send(1);
      begin
        // Pick the slot the scrubber reaches last, so that it cannot raise
        // ECC_BACKUP on the reserve before the frame is aborted
        do @(negedge h.clk); while (h.dut.u_regs.u_file.grant_load !== 1'b1);
        walk = int'(h.dut.u_regs.u_file.walk_q);
        slot = candidates[0];
        if ((candidates[0] + CFG_WORDS - walk) % CFG_WORDS < 24) slot = candidates[1];
        if (shadow_upset) begin
          @(negedge h.clk);
          flip_register(SET_SHADOW, slot, REG_CODE_W'(3));
        end else begin
          flip_register(SET_RESERVE, slot, REG_CODE_W'(3));
        end
        wait (h.fault_p === 1'b1);
        $display("upset: fault pair at cycle %0d", h.cycle);

        // A shadow upset is repaired from the reserve in the first repair
        // cycle. A reserve upset is repaired from the backup by the repair
        // walk, which rewrites the shadow word too before the repair ends. The
        // slot was chosen so that the scrubber cannot reach it first.
        do @(negedge h.clk); while (h.dut.u_regs.u_file.repair !== 1'b1);
        if (!shadow_upset) begin
          do @(negedge h.clk); while (h.dut.u_regs.ctl.repair_done !== 1'b1);
        end
        @(negedge h.clk);
        if (h.dut.u_regs.u_file.shadow_code[slot] !== set_word(SET_BACKUP, slot))
          tb_error($sformatf(
                   "shadow slot %0d is %h after the %s, backup %h",
                   slot,
                   h.dut.u_regs.u_file.shadow_code[slot],
                   shadow_upset ? "first repair cycle" : "repair",
                   set_word(
                       SET_BACKUP, slot
                   )
                   ));
        else $display("upset: shadow slot %0d repaired at cycle %0d", slot, h.cycle);
      end
    join
    h.send(2);
    h.send(3);
    h.wait_records(4, 400000);
    h.check_fault(FLT_ECC_CONFIG_BIT);
    if (h.dut.u_regs.u_file.shadow_code[slot] !== set_word(
            SET_BACKUP, slot
        ) || h.dut.u_regs.u_file.reserve[slot] !== set_word(
            SET_BACKUP, slot
        ))
      tb_error($sformatf(
               "slot %0d not repaired: shadow %h reserve %h backup %h",
               slot,
               h.dut.u_regs.u_file.shadow_code[slot],
               h.dut.u_regs.u_file.reserve[slot],
               set_word(
                   SET_BACKUP, slot
               )
               ));
    h.wait_pair(1'b0, 2000);
  endtask

  // Frame counter upsets, by injection and by a direct flip
  task automatic test_counter_upset();
    logic [31:0] count;
    logic [31:0] inj;
    h.set_bus_load();
    h.bring_up(0);
    h.send(0);
    h.wait_records(1, 400000);

    // Copy A by INJ_CTRL, kind 2, bit 1
    fork
      h.send(1);
      begin
        wait (h.sensor.current_line == 6);
        h.apb.write(REG_INJ_CTRL, 32'd1 | (32'd2 << 1) | (32'd0 << 8) | (32'd1 << 16));
        $display("upset: counter injection written at cycle %0d", h.cycle);
        h.apb.read(REG_INJ_CTRL, inj);
        if (inj[0]) tb_error($sformatf("INJ_CTRL %h still armed", inj));
      end
    join
    h.send(2);
    h.send(3);
    h.wait_records(4, 400000);
    h.check_fault(FLT_COUNTER_BIT);
    h.wait_pair(1'b0, 2000);
    h.clear_faults();

    // Copy B of the safety manager, flipped directly
    fork
      h.send(4);
      begin
        wait (h.sensor.current_line == 6);
        @(negedge h.clk);
        h.dut.u_safety.frame_b_q = h.dut.u_safety.frame_b_q ^ 32'h4;
        $display("upset: frame counter copy B flipped at cycle %0d", h.cycle);
      end
    join
    h.send(5);
    h.send(6);
    h.wait_records(7, 400000);
    h.check_fault(FLT_COUNTER_BIT);
    h.wait_pair(1'b0, 2000);
    h.apb.read(REG_FRAME_COUNT, count);
    if (count != 32'd7) tb_error($sformatf("FRAME_COUNT %0d after 7 frames", count));
    if (h.dut.u_safety.frame_a_q !== count || h.dut.u_safety.frame_b_q !== count)
      tb_error($sformatf(
               "counter copies %0d %0d, FRAME_COUNT %0d",
               h.dut.u_safety.frame_a_q,
               h.dut.u_safety.frame_b_q,
               count
               ));

    // The fault must not come back
    h.clear_faults();
    repeat (2000) @(posedge h.clk);
    h.check_no_faults("2,000 cycles after the second recovery");
  endtask

  // Double-bit error in a locked working word
  task automatic test_locked_double();
    int unsigned slot;
    longint unsigned flipped;
    logic [31:0] status;
    int unsigned rises;
    h.set_bus_load();
    h.bring_up(0);
    h.apb.read(REG_STATUS, status);
    if (!status[STATUS_LOCKED]) tb_error($sformatf("STATUS %h: LOCKED not set", status));
    h.send(0);
    h.wait_records(1, 400000);
    slot = klt_regs_pkg::slot_of(REG_PAIR_MASK);
    fork
      h.send(1);
      begin
        wait (h.sensor.current_line == 3);
        @(negedge h.clk);
        flip_register(SET_WORKING, slot, REG_CODE_W'(3));
        flipped = h.cycle;

        // No register access is made until the pair rises, so the quiet bound holds
        h.wait_pair(1'b1, REG_SCRUB_FOUND + PAIR_LIMIT);
        $display("upset: fault pair at cycle %0d, %0d cycles after the flip (bound %0d)", h.cycle,
                 h.cycle - flipped, REG_SCRUB_FOUND + PAIR_LIMIT);
      end
    join
    h.wait_records(2, 400000);
    if (set_word(SET_WORKING, slot) !== h.dut.u_regs.u_file.reserve[slot])
      tb_error($sformatf(
               "locked working word %h not repaired from the reserve %h",
               set_word(
                   SET_WORKING, slot
               ),
               h.dut.u_regs.u_file.reserve[slot]
               ));
    h.apb.read_check(REG_PAIR_MASK, 32'd0, 32'hFFFF_FFFF);
    h.check_fault(FLT_ECC_STAGING_BIT);
    h.clear_faults();
    rises = h.safety.rises;
    h.send(2);
    h.wait_records(3, 400000);
    h.wait_pair(1'b0, 2000);
    h.send(3);
    h.wait_records(4, 400000);
    h.check_no_faults("after the clean frames");
    if (h.safety.rises != rises) tb_error("the fault pair rose again after the repair");
    if (h.safety.falls == 0) tb_error("the fault pair never dropped");
  endtask

  // Double-bit error in a backup word between a passed commit and the grant
  task automatic test_backup_double();
    int unsigned slot;
    h.set_bus_load();
    h.bring_up(0);
    h.send(0);
    h.wait_records(1, 400000);
    h.load_registers(1);
    h.commit();
    slot = klt_regs_pkg::slot_of(REG_BAYER);
    @(negedge h.clk);
    flip_register(SET_BACKUP, slot, REG_CODE_W'(3));
    repeat (REG_SCRUB_FOUND + 21) @(posedge h.clk);
    h.check_fault(FLT_ECC_BACKUP_BIT);
    if (set_word(SET_BACKUP, slot) !== h.dut.u_regs.u_file.reserve[slot])
      tb_error($sformatf(
               "backup word %h not rewritten from the reserve %h",
               set_word(
                   SET_BACKUP, slot
               ),
               h.dut.u_regs.u_file.reserve[slot]
               ));
    if (h.fault_p !== 1'b1) tb_error("fault pair not at fault after ECC_BACKUP");
    h.clear_faults();
    h.send(1);
    h.wait_records(2, 400000);
    h.wait_pair(1'b0, 2000);
    h.send(2);
    h.wait_records(3, 400000);
    h.check_no_faults("after the new set");
  endtask

  // Single-bit error in a green line-buffer word
  task automatic test_linebuf_single();
    int slot;
    logic [10:0] addr;
    logic [31:0] count_before;
    logic [31:0] count_after;
    int unsigned reads;
    bit tracking;
    h.set_bus_load();
    h.bring_up(0);
    h.send(0);
    h.wait_records(1, 400000);
    h.apb.read(REG_CORR_COUNT, count_before);
    reads = 0;
    fork
      h.send(1);
      begin
        upset_linebuf_read(8, LB_CODE_W'(1) << 5, slot, addr);

        // Count the reads of the upset word until it is overwritten
        tracking = 1;
        while (tracking) begin
          if (slot_access(slot, addr, 1'b0)) reads++;
          if (slot_access(slot, addr, 1'b1)) tracking = 0;
          if (h.sensor.current_line < 0) tracking = 0;
          @(negedge h.clk);
        end
        $display("upset: word read %0d times before it was overwritten", reads);
      end
    join
    h.wait_records(2, 400000);
    h.apb.read(REG_CORR_COUNT, count_after);
    $display("corrected: CORR_COUNT %0d before, %0d after", count_before, count_after);
    if (count_after - count_before != reads)
      tb_error($sformatf("CORR_COUNT rose by %0d for %0d reads", count_after - count_before, reads
               ));
    if (h.scoreboard.last_flags != 32'd0)
      tb_error($sformatf("record fault word %h", h.scoreboard.last_flags));
    h.send(2);
    h.wait_records(3, 400000);
    h.check_no_faults("after a corrected error");
    if (h.safety.rises != 0) tb_error("the fault pair rose for a corrected error");
  endtask

  // Fault pair against the grant of a frame after a malformed one
  task automatic poll_granted(input logic [31:0] count, output logic pair_before,
                              output longint unsigned last_read);
    logic [31:0] value;
    longint unsigned started;
    started = h.cycle;
    pair_before = h.fault_p;
    last_read = h.cycle;
    forever begin
      h.apb.read(REG_FRAME_COUNT, value);
      if (value >= count) return;
      pair_before = h.fault_p;
      last_read   = h.cycle;
      if (h.cycle - started > RECORD_WAIT) $fatal(1, "frame %0d was never granted", count);
    end
  endtask

  // Note the last fall of the pair and the last write response taken.
  // Sample between edges, clear of the edge that moves them.
  longint unsigned pair_fall = 0;
  longint unsigned response_taken = 0;
  logic pair_sampled = 1'b1;

  always @(negedge h.clk) begin
    if (h.rst_n === 1'b1 && pair_sampled === 1'b1 && h.fault_p === 1'b0) pair_fall = h.cycle;
    pair_sampled = h.fault_p;
    if (h.m_axi_bvalid === 1'b1 && h.m_axi_bready === 1'b1) response_taken = h.cycle;
  end

  // Malformed frame n, found at its last beat or at the SOF of frame n + 1,
  // then frame n + 1 clean and frame n + 2 sent once its record is in
  task automatic test_pair_grant_at_detect();
    string kinds[4] = '{
        "",
        "last beat of lane 0 with tlast",
        "tlast missing on the last beat",
        "one line short"
    };
    int unsigned first;
    int unsigned set;
    int unsigned current;
    int unsigned kind;
    longint unsigned case_start;
    longint unsigned recorded;
    longint unsigned last_read;
    logic pair_before;
    h.set_bus_load();
    h.load_params("params.txt");
    h.sensor.line_blank = h.param("line_blank");
    h.bring_up(0);
    current = 0;
    h.send(0);
    h.wait_records(1, RECORD_WAIT);

    for (int number = 0; number < h.param("cases"); number++) begin
      first = h.param($sformatf("first_%0d", number));
      set   = h.param($sformatf("set_%0d", number));
      kind  = h.param($sformatf("kind_%0d", number));
      if (set != current) begin
        h.load_registers(set);
        h.commit();
        current = set;
      end
      h.check_no_faults($sformatf("before case %0d", number));
      h.sensor.frame_blank_cycles = h.param($sformatf("least_%0d", number));
      case_start = h.cycle;
      $display("case %0d: frame %0d %s, next SOF after %0d idle cycles, at cycle %0d", number,
               first + 1, kinds[kind], h.param($sformatf("blanking_%0d", number)), h.cycle);

      // Send frame n from its stream and frame n + 1 after the case's blanking
      h.sensor.send_stream($sformatf("%s/stream_%0d.hex", h.vector_directory, first));
      h.sensor.idle(h.param($sformatf("blanking_%0d", number)));
      h.send(first + 1);
      h.wait_records(first + 2, RECORD_WAIT);
      recorded = response_taken;
      if (h.rises_after(case_start) != 1)
        tb_error($sformatf(
                 "case %0d: the fault pair rose %0d times", number, h.rises_after(case_start)));

      // The record of frame n + 1 returns the pair to no fault, before frame
      // n + 2 is granted
      fork
        h.send(first + 2);
        poll_granted(first + 3, pair_before, last_read);
      join
      if (pair_before !== 1'b0)
        tb_error($sformatf(
                 "case %0d: fault pair still at fault at cycle %0d, before the grant of frame %0d and %0d cycles after the record of frame %0d was answered",
                 number,
                 last_read,
                 first + 3,
                 last_read - recorded,
                 first + 2
                 ));
      else if (pair_fall < recorded)
        tb_error($sformatf(
                 "case %0d: fault pair at no fault from cycle %0d, before the record of frame %0d was answered",
                 number,
                 pair_fall,
                 first + 2
                 ));
      else if (pair_fall > recorded + PAIR_RETURN)
        tb_error($sformatf(
                 "case %0d: fault pair at no fault %0d cycles after the record of frame %0d was answered, limit %0d",
                 number,
                 pair_fall - recorded,
                 first + 2,
                 PAIR_RETURN
                 ));
      else
        $display(
            "case %0d: fault pair at no fault %0d cycles after the record of frame %0d was answered",
            number,
            pair_fall - recorded,
            first + 2
        );
      h.wait_records(first + 3, RECORD_WAIT);
      h.wait_pair(1'b0, 2000);
      h.check_faults_exactly(32'd1 << FLT_MALFORMED_BIT, $sformatf("after case %0d", number));
      h.clear_faults();
    end
    h.check_no_faults("after the last case");
  endtask

  // Lines within the progress limit, then a stall past it if the vectors
  // give one
  task automatic test_progress_gap();
    int unsigned set;
    int unsigned current;
    int unsigned frames;
    int unsigned blank;
    h.set_bus_load();
    h.load_params("params.txt");
    frames = h.param("clean");
    h.bring_up(0);
    current = 0;
    for (int frame = 0; frame < int'(frames); frame++) begin
      set = h.param($sformatf("set_%0d", frame));
      if (set != current) begin
        h.load_registers(set);
        h.commit();
        current = set;
      end
      blank = h.param($sformatf("line_blank_%0d", set));
      h.sensor.line_blank = blank;
      h.load_input(frame);
      $display("progress: %0dx%0d frame, limit %0d, line period %0d, so %0d cycles of margin",
               h.sensor.width, h.sensor.height, h.param($sformatf("limit_%0d", set)),
               h.sensor.width / 2 + blank, h.param($sformatf("limit_%0d", set)
               ) - int'(h.sensor.width / 2 + blank));
      h.send(frame);
      h.wait_records(frame + 1, RECORD_WAIT);
      h.check_no_faults($sformatf("after frame %0d", frame + 1));
    end
    if (h.safety.rises != 0) tb_error($sformatf("the fault pair rose %0d times", h.safety.rises));
    if (h.param("stall") == 0) return;

    // A mid-line stall past the limit must still end in a recovery
    h.sensor.stall_line   = h.param("stall_line");
    h.sensor.stall_cycles = h.param("stall");
    $display("progress: stall of %0d cycles in line %0d, limit %0d", h.param("stall"), h.param(
             "stall_line"), h.param($sformatf("limit_%0d", current)));
    h.send(frames);
    h.wait_records(frames + 1, RECORD_WAIT);
    h.check_status_bit(REC_RECOVERY, 1'b1);
    h.check_faults_exactly(32'd1 << FLT_PROGRESS_BIT, "after the stall");
    h.wait_status(STATUS_RECOVERING, 1'b0, 2000);
    h.clear_faults();
    h.send(frames + 1);
    h.wait_records(frames + 2, RECORD_WAIT);
    h.wait_pair_clear(2000);
    h.check_no_faults("after the frame behind the stall");
  endtask

  initial begin
    h.begin_test();
    case (h.test_name)
      "staging_ecc": test_staging_ecc();
      "linebuf_double": test_linebuf_double();
      "shadow_double": test_shadow_double();
      "counter_upset": test_counter_upset();
      "locked_double": test_locked_double();
      "backup_double": test_backup_double();
      "linebuf_single": test_linebuf_single();
      "pair_grant_at_detect": test_pair_grant_at_detect();
      "progress_line_gap", "progress_gap_sweep": test_progress_gap();
      default: $fatal(1, "unknown test %s", h.test_name);
    endcase
    h.end_test();
  end

endmodule
