// Register block unit testbench

// RAM contents, by the path of the RAM wrapper's macro
`define REG_MEM(ram, r, c) dut.u_file.ram.g_macros.g_row[r].g_column[c].u_macro.mem
`define SHD_MEM(b, c, r) dut.u_shading.g_bank[b].c.g_macros.g_row[r].g_column[0].u_macro.mem
`define GAM_MEM(bank, copy) dut.u_gamma.g_bank[bank].copy.g_macros.g_row[0].g_column[0].u_macro.mem

module tb_regs;
  import klt_pkg::*;
  import klt_regs_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned COMMIT_LIMIT = 600;
  localparam int unsigned RESTORE_LIMIT = 300;
  localparam int unsigned ALLOW_LIMIT = 300;
  localparam int unsigned REPAIR_LIMIT = 435;
  localparam int unsigned REPAIR_TRAFFIC_LIMIT = 645;
  localparam int unsigned SHD_WORDS = SHD_BANK_WORDS;
  localparam int unsigned SCRUB_LAP = 3 * CFG_WORDS + 8;
  localparam int unsigned INIT_LIMIT = CFG_WORDS + 4;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = 4'hF;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  cfg_t cfg;
  inj_req_t inj;
  logic inj_done = 1'b0;
  logic unit_write = 1'b0;
  logic unit_done;
  logic [39:0] unit_mask;

  klt_ctl_if ctl ();
  klt_fault_if fault ();
  klt_tbl_if #(
      .LANES (SHD_BANKS),
      .ADDR_W(9),
      .DATA_W(2 * SHD_GAIN_W)
  ) shd_tbl ();
  klt_tbl_if #(
      .LANES (GAM_BANKS),
      .ADDR_W(GAM_WORD_W),
      .DATA_W(2 * GAMMA_W)
  ) gam_tbl ();

  klt_regs dut (
      .clk     (clk),
      .rst     (rst),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .paddr   (paddr),
      .pwdata  (pwdata),
      .pstrb   (pstrb),
      .pprot   (pprot),
      .prdata  (prdata),
      .pready  (pready),
      .pslverr (pslverr),
      .cfg_out (cfg),
      .shd_tbl (shd_tbl),
      .gam_tbl (gam_tbl),
      .ctl     (ctl),
      .fault   (fault),
      .inj     (inj),
      .inj_done(inj_done || unit_done)
  );

  // One unit store with its spent flag, for the green line buffer
  klt_inj_mask #(
      .CODE_W(40),
      .TARGET(INJ_GREEN_ROW)
  ) u_unit (
      .clk  (clk),
      .rst  (rst),
      .inj  (inj),
      .write(unit_write),
      .mask (unit_mask),
      .done (unit_done)
  );

  always #1.5 clk = !clk;

  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned seed;

  // Safety manager side
  logic commit_allow = 1'b1;
  logic grant = 1'b0;
  logic repair = 1'b0;
  assign ctl.commit_allow = commit_allow;
  assign ctl.grant = grant;
  assign ctl.repair = repair;
  logic safety_done = 1'b0;
  assign ctl.inj_done = safety_done;
  assign ctl.running = 1'b0;
  assign ctl.recovering = 1'b0;
  assign ctl.frame_active = 1'b0;
  assign ctl.frame_count = 32'd7;
  assign ctl.corr_count = 32'd9;
  assign ctl.irq_status = 5'd0;
  assign ctl.fault_status = '0;

  // Test frame status from the safety manager
  logic test_pending = 1'b0;
  logic test_running = 1'b0;
  assign ctl.test_pending = test_pending;
  assign ctl.test_running = test_running;
  assign ctl.test_dropped = 32'd11;

  // Count cycles and stop a hung test
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  // Count fault reports and pulses; tests compare against snapshots
  int unsigned fault_count[FAULT_W];
  int unsigned fault_mark[FAULT_W];
  int unsigned corrected_count = 0;
  int unsigned commit_done_count = 0;
  int unsigned commit_failed_count = 0;
  int unsigned repair_done_count = 0;
  int unsigned test_request_count = 0;
  logic seen_start = 1'b0;
  initial for (int bit_index = 0; bit_index < FAULT_W; bit_index++) fault_count[bit_index] = 0;
  always @(posedge clk) begin
    if (!rst) begin
      for (int bit_index = 0; bit_index < FAULT_W; bit_index++) begin
        if (fault.fault[bit_index]) fault_count[bit_index] <= fault_count[bit_index] + 1;
      end
      corrected_count <= corrected_count + fault.corrected;
      if (ctl.commit_done) commit_done_count <= commit_done_count + 1;
      if (ctl.commit_failed) commit_failed_count <= commit_failed_count + 1;
      if (ctl.repair_done) repair_done_count <= repair_done_count + 1;
      if (ctl.start) seen_start <= 1'b1;
      if (ctl.test_request) test_request_count <= test_request_count + 1;
    end
  end

  task automatic mark_faults();
    for (int bit_index = 0; bit_index < FAULT_W; bit_index++)
      fault_mark[bit_index] = fault_count[bit_index];
  endtask

  function automatic logic [FAULT_W-1:0] new_faults();
    logic [FAULT_W-1:0] bits;
    for (int bit_index = 0; bit_index < FAULT_W; bit_index++) begin
      bits[bit_index] = fault_count[bit_index] != fault_mark[bit_index];
    end
    return bits;
  endfunction

  // Model the active tables in the units
  logic [SHD_BANKS-1:0][2*SHD_GAIN_W-1:0] shd_active[SHD_WORDS];
  logic [2*GAMMA_W-1:0] gam_active[512];
  logic [1:0] shd_read_valid, gam_read_valid;
  logic [1:0][8:0] shd_read_addr;
  logic [1:0][GAM_WORD_W-1:0] gam_read_addr;
  int unsigned shd_writes = 0, gam_writes = 0;
  logic poison_gamma = 1'b0;
  int unsigned poison_word = 0;

  // Units drop ready only where a test asks for it, because the bounds assume ready high
  logic ready_drops = 1'b1;
  always @(posedge clk) begin
    shd_tbl.ready  <= !ready_drops || ($urandom % 8) != 0;
    gam_tbl.ready  <= !ready_drops || ($urandom % 8) != 0;
    shd_read_valid <= {shd_read_valid[0], 1'b0};
    gam_read_valid <= {gam_read_valid[0], 1'b0};
    shd_read_addr  <= {shd_read_addr[0], shd_tbl.addr};
    gam_read_addr  <= {gam_read_addr[0], gam_tbl.addr};
    if (shd_tbl.valid && shd_tbl.ready) begin
      if (shd_tbl.we) begin
        shd_active[shd_tbl.addr] <= shd_tbl.wdata;
        shd_writes <= shd_writes + 1;
      end else begin
        shd_read_valid[0] <= 1'b1;
      end
    end
    if (gam_tbl.valid && gam_tbl.ready) begin
      if (gam_tbl.we) begin
        gam_active[2*gam_tbl.addr] <= gam_tbl.wdata[0];
        gam_active[2*gam_tbl.addr+1] <= gam_tbl.wdata[1];
        gam_writes <= gam_writes + 1;
      end else begin
        gam_read_valid[0] <= 1'b1;
      end
    end
  end

  always_comb begin
    shd_tbl.rvalid = shd_read_valid[1];
    shd_tbl.rdata  = shd_active[shd_read_addr[1]];
    shd_tbl.rerror = '0;
    gam_tbl.rvalid = gam_read_valid[1];
    for (int lane = 0; lane < GAM_BANKS; lane++) begin
      gam_tbl.rdata[lane]  = gam_active[2*gam_read_addr[1]+lane];
      gam_tbl.rerror[lane] = poison_gamma && 2 * gam_read_addr[1] + lane == poison_word;
    end
  end

  // Check a condition
  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      $error("check failed at cycle %0d: %s", cycle, message);
    end
  endtask

  // APB transfers; waits counts the access cycles beyond the first
  task automatic apb(input bit write, input logic [15:0] address, input logic [31:0] data,
                     input logic [3:0] strobe, output logic [31:0] rdata, output bit error,
                     output int unsigned waits);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    pstrb = strobe;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    #0.1;
    while (!pready) begin
      @(negedge clk);
      #0.1;
      waits++;
      if (waits > 5000) $fatal(1, "APB access to %h never completed", address);
    end
    rdata = prdata;
    error = pslverr;
    @(posedge clk);
    #0.1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_ok(input logic [15:0] address, input logic [31:0] data);
    logic [31:0] unused_data;
    bit error;
    int unsigned waits;
    apb(1'b1, address, data, 4'hF, unused_data, error, waits);
    check(!error, $sformatf("write %h unexpected PSLVERR", address));
  endtask

  task automatic write_err(input logic [15:0] address, input logic [31:0] data,
                           input logic [3:0] strobe = 4'hF);
    logic [31:0] unused_data;
    bit error;
    int unsigned waits;
    apb(1'b1, address, data, strobe, unused_data, error, waits);
    check(error, $sformatf("write %h expected PSLVERR", address));
    check(waits == 1, $sformatf("error on %h came after %0d wait states", address, waits));
  endtask

  task automatic read(input logic [15:0] address, output logic [31:0] data);
    bit error;
    int unsigned waits;
    apb(1'b0, address, 32'd0, 4'h0, data, error, waits);
    check(!error, $sformatf("read %h unexpected PSLVERR", address));
  endtask

  task automatic read_expect(input logic [15:0] address, input logic [31:0] expected);
    logic [31:0] data;
    read(address, data);
    check(data == expected, $sformatf("read %h gave %h, expected %h", address, data, expected));
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Commit and wait for its end; returns the cycles it took
  int unsigned restore_cycles = 0;

  task automatic commit(output int unsigned cycles, input bit expect_pass = 1'b1);
    int unsigned start_cycle, done_before, failed_before;
    done_before   = commit_done_count;
    failed_before = commit_failed_count;
    write_ok(ADDR_CTRL, 32'h4);
    start_cycle = cycle;
    while (commit_done_count == done_before && commit_failed_count == failed_before) begin
      @(posedge clk);
      if (cycle - start_cycle > 5000) $fatal(1, "commit never ended");
    end
    cycles = cycle - start_cycle;
    check(expect_pass ? commit_done_count > done_before : commit_failed_count > failed_before,
          expect_pass ? "commit did not complete" : "commit was not cancelled");

    // Wait for the restore pass that rewrites the table backups after a cancel
    if (!expect_pass) begin
      start_cycle = cycle;
      while (ctl.hold) begin
        @(posedge clk);
        if (cycle - start_cycle > 2000) $fatal(1, "restore after a cancel never ended");
      end
      restore_cycles = cycle - start_cycle;
      check(restore_cycles <= RESTORE_LIMIT, $sformatf(
            "restore after a cancel took %0d cycles", restore_cycles));
    end
    @(posedge clk);
  endtask

  task automatic pulse_grant();
    @(negedge clk);
    grant = 1'b1;
    @(negedge clk);
    grant = 1'b0;
  endtask

  // Hierarchical views of the stored sets
  `include "klt_tb_regs_ram.svh"

  function automatic logic [REG_CODE_W-1:0] work_code(int unsigned slot);
    return REG_CODE_W'(reg_ram_word(1'b0, slot));
  endfunction

  function automatic logic [REG_CODE_W-1:0] back_code(int unsigned slot);
    return REG_CODE_W'(reg_ram_word(1'b1, slot));
  endfunction

  function automatic bit sets_agree();
    for (int unsigned slot = 0; slot < CFG_WORDS; slot++) begin
      if (back_code(slot) != dut.u_file.reserve[slot]) return 1'b0;
      if (dut.u_file.shadow_code[slot] != dut.u_file.reserve[slot]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic flip_working(int unsigned slot, logic [REG_CODE_W-1:0] mask);
    reg_ram_flip(1'b0, slot, mask);
  endtask

  task automatic flip_backup(int unsigned slot, logic [REG_CODE_W-1:0] mask);
    reg_ram_flip(1'b1, slot, mask);
  endtask

  // Upset a reserve word; the checker sees the upset itself as a write, so it pauses
  task automatic flip_reserve(int unsigned slot, logic [REG_CODE_W-1:0] mask);
    $assertoff(0, dut.u_regs_chk);
    @(negedge clk);
    dut.u_file.reserve[slot] = dut.u_file.reserve[slot] ^ mask;
    @(posedge clk);
    @(negedge clk);
    $asserton(0, dut.u_regs_chk);
  endtask

  // Upset a shadow word; between a commit and its grant the shadow differs from the reserve,
  // so the deposit is compared with the word it replaced
  task automatic flip_shadow(int unsigned slot, logic [REG_CODE_W-1:0] mask);
    logic [REG_CODE_W-1:0] previous;
    @(negedge clk);
    previous = dut.u_file.shadow_code[slot];
    dut.u_file.shadow_code[slot] = previous ^ mask;
    @(posedge clk);
    #0.1;
    if (dut.u_file.shadow_code[slot] != (previous ^ mask)) begin
      $display("  note: shadow deposit at slot %0d did not hold", slot);
    end
  endtask

  // Flip bits of a gamma staging or backup word
  task automatic flip_gamma(bit backup, int unsigned word, logic [31:0] mask);
    int unsigned address;
    address = word / GAM_BANKS;
    case ({
      backup, word[0]
    })
      2'b00:   `GAM_MEM(0, u_staging) [address] ^= 39'(mask);
      2'b01:   `GAM_MEM(1, u_staging) [address] ^= 39'(mask);
      2'b10:   `GAM_MEM(0, u_backup) [address] ^= 39'(mask);
      default: `GAM_MEM(1, u_backup) [address] ^= 39'(mask);
    endcase
  endtask

  function automatic logic [31:0] gamma_backup(int unsigned word);
    int unsigned address;
    address = word / GAM_BANKS;
    if (word[0]) return 32'(`GAM_MEM(1, u_backup) [address]);
    return 32'(`GAM_MEM(0, u_backup) [address]);
  endfunction

  // Flip low bits of a shading word of bank 0 or 1. The banks are tiled as
  // rows of 64 words by columns of 21 bits, so only the first two rows and the
  // first column are reached here.
  task automatic flip_shading(bit backup, int unsigned bank, int unsigned address,
                              logic [38:0] mask);
    logic [20:0] low;
    int unsigned word;
    if (mask[38:21] != '0 || address >= 128)
      $fatal(1, "flip_shading reaches rows 0 and 1, bits 0 to 20");
    low  = mask[20:0];
    word = address % 64;
    case ({
      backup, bank[0], address >= 64
    })
      3'b000:  `SHD_MEM(0, u_staging, 0) [word] ^= low;
      3'b001:  `SHD_MEM(0, u_staging, 1) [word] ^= low;
      3'b010:  `SHD_MEM(1, u_staging, 0) [word] ^= low;
      3'b011:  `SHD_MEM(1, u_staging, 1) [word] ^= low;
      3'b100:  `SHD_MEM(0, u_backup, 0) [word] ^= low;
      3'b101:  `SHD_MEM(0, u_backup, 1) [word] ^= low;
      3'b110:  `SHD_MEM(1, u_backup, 0) [word] ^= low;
      default: `SHD_MEM(1, u_backup, 1) [word] ^= low;
    endcase
  endtask

  function automatic logic [2*GAMMA_W-1:0] gamma_reset(int unsigned word);
    return {12'(8 * word + 4), 12'(8 * word)};
  endfunction

  function automatic logic [15:0] shd_offset(int unsigned channel, int unsigned word);
    return 16'(SHD_BASE + 4 * (SHD_CHANNEL_WORDS * channel + word));
  endfunction

  // Gamma and shading active copies against expected words
  function automatic bit gamma_is(int unsigned word, logic [23:0] value);
    return gam_active[word] == value;
  endfunction

  function automatic logic [29:0] shd_active_word(int unsigned channel, int unsigned word);
    if (word >= SHD_WORDS) return shd_active[word-SHD_WORDS][2*channel+1];
    return shd_active[word][2*channel];
  endfunction

  // HDR registers from the register map, in address order from 0x800
  localparam int unsigned HDR_WORDS = 14;
  localparam logic [31:0] HDR_RESET[HDR_WORDS] = '{
      32'h0000_0001,
      32'h0FFF_0FFF,
      32'h0000_0100,
      32'h0000_0100,
      32'h0C00_0800,
      32'h0000_0040,
      32'h0C00_0800,
      32'h0000_0040,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0
  };
  localparam logic [31:0] HDR_MASK[HDR_WORDS] = '{
      32'h0000_0003,
      32'h0FFF_0FFF,
      32'h0001_FFFF,
      32'h0001_FFFF,
      32'h0FFF_0FFF,
      32'h0001_FFFF,
      32'h0FFF_0FFF,
      32'h0001_FFFF,
      32'h0FFF_0FFF,
      32'h0FFF_0FFF,
      32'h0FFF_0FFF,
      32'h0FFF_0FFF,
      32'h0FFF_0FFF,
      32'h0FFF_0FFF
  };

  function automatic logic [15:0] hdr_offset(int unsigned index);
    return 16'(16'h800 + 4 * index);
  endfunction

  // Check the HDR view of cfg_out against the register words
  task automatic check_hdr(input logic [31:0] words[HDR_WORDS], input string label);
    logic [1:0] exposures;
    exposures = (words[0][1:0] == 2'd0) ? 2'd1 : words[0][1:0];
    check(
        cfg.hdr.exposures == exposures && cfg.ingress.exposures == exposures &&
              cfg.dma.exposures == exposures && cfg.frontend.linear_input == (exposures > 2'd1),
        $sformatf(
        "%s: exposures %0d, %0d, %0d and linear input %0d from EXPOSURES %0d",
        label,
        cfg.hdr.exposures,
        cfg.ingress.exposures,
        cfg.dma.exposures,
        cfg.frontend.linear_input,
        words[0][1:0]
        ));
    check(cfg.hdr.saturation[0] == words[1][11:0] && cfg.hdr.saturation[1] == words[1][27:16],
          $sformatf("%s: saturation %h", label, cfg.hdr.saturation));
    check(cfg.hdr.ratio[0] == words[2][16:0] && cfg.hdr.ratio[1] == words[3][16:0], $sformatf(
          "%s: ratios %h", label, cfg.hdr.ratio));
    for (int unsigned step = 0; step < 2; step++) begin
      check(
          cfg.hdr.low[step] == words[4+2*step][11:0] &&
              cfg.hdr.high[step] == words[4+2*step][27:16] &&
              cfg.hdr.slope[step] == words[5+2*step][16:0],
          $sformatf("%s: blend step %0d", label, step));
    end
    for (int unsigned exposure = 0; exposure < 3; exposure++) begin
      check(
          cfg.hdr.black[exposure][0] == words[8+2*exposure][11:0] &&
              cfg.hdr.black[exposure][1] == words[8+2*exposure][27:16] &&
              cfg.hdr.black[exposure][2] == words[9+2*exposure][11:0] &&
              cfg.hdr.black[exposure][3] == words[9+2*exposure][27:16],
          $sformatf("%s: black levels of exposure %0d", label, exposure));
    end
  endtask

  // Read the reset value and the mask of every HDR register
  task automatic hdr_masks_test();
    logic [31:0] data;
    bit error;
    int unsigned waits;
    $display("test: HDR register masks and reset values");
    check_hdr(HDR_RESET, "reset");
    for (int unsigned index = 0; index < HDR_WORDS; index++) begin
      read_expect(hdr_offset(index), HDR_RESET[index]);
      write_ok(hdr_offset(index), 32'hFFFF_FFFF);
      read_expect(hdr_offset(index), HDR_MASK[index]);
      write_ok(hdr_offset(index), 32'h0);
      read_expect(hdr_offset(index), 32'h0);
      write_ok(hdr_offset(index), HDR_RESET[index]);
    end
    write_err(16'h0838, 32'h1);
    apb(1'b0, 16'h0838, 0, 4'h0, data, error, waits);
    check(error && data == 0, "read past the last HDR register");
  endtask

  // Commit every EXPOSURES value; 0 must act as one exposure
  task automatic exposure_count_test(inout logic [31:0] words[HDR_WORDS]);
    int unsigned cycles;
    cfg_t cfg_before;
    $display("test: exposure count through commit and grant");
    for (int unsigned count = 0; count < 4; count++) begin
      words[0] = count;
      write_ok(16'h0800, words[0]);
      read_expect(16'h0800, words[0]);
      cfg_before = cfg;
      commit(cycles);
      check(cfg == cfg_before, "exposure count changed before the grant");
      pulse_grant();
      check_hdr(words, $sformatf("EXPOSURES %0d", count));
      $display("  EXPOSURES %0d: exposures %0d, linear input %0d", count, cfg.hdr.exposures,
               cfg.frontend.linear_input);
    end
    check(sets_agree(), "shadow, backup and reserve differ after the exposure commits");
  endtask

  // The HDR registers alone: reset view, masks, commit, the exposure count and the lock
  task automatic hdr_test();
    logic [31:0] words[HDR_WORDS];
    int unsigned cycles;
    cfg_t cfg_before;
    ready_drops = 1'b0;
    hdr_masks_test();

    $display("test: HDR registers through commit and grant");
    for (int unsigned index = 0; index < HDR_WORDS; index++) begin
      words[index] = $urandom & HDR_MASK[index];
      write_ok(hdr_offset(index), $urandom | ~HDR_MASK[index]);
      write_ok(hdr_offset(index), words[index]);
      read_expect(hdr_offset(index), words[index]);
    end
    cfg_before = cfg;
    commit(cycles);
    check(cfg == cfg_before, "cfg_out changed before the grant");
    check_hdr(HDR_RESET, "reset view before the grant");
    pulse_grant();
    check_hdr(words, "HDR registers after the grant");
    check(sets_agree(), "shadow, backup and reserve differ after the grant");
    exposure_count_test(words);

    $display("test: lock of HDR_CTRL");
    write_ok(16'h0718, 32'h1);
    write_ok(16'h0800, 32'h2);
    words[0] = 32'h2;
    commit(cycles);
    write_err(16'h0800, 32'h1);
    pulse_grant();
    check_hdr(words, "HDR registers after the locking grant");
    write_err(16'h0800, 32'h1);
    read_expect(16'h0800, 32'h2);
    write_ok(16'h0804, 32'h0123_0456);
    read_expect(16'h0804, 32'h0123_0456);
    words[1] = 32'h0123_0456;

    // A double-bit error in the locked word is repaired from the reserve, so it
    // is reported once and the next commit keeps the committed count
    mark_faults();
    flip_working(slot_of(16'h800), 39'h60_0000_0000);
    wait_cycles(SCRUB_LAP);
    check(new_faults() == FAULT_W'(1) << FLT_ECC_STAGING, $sformatf(
          "faults %h from a locked HDR_CTRL upset", new_faults()));
    read_expect(16'h0800, 32'h2);
    mark_faults();
    wait_cycles(SCRUB_LAP);
    check(new_faults() == '0, "locked HDR_CTRL upset reported again after its repair");
    commit(cycles);
    pulse_grant();
    check_hdr(words, "HDR registers after the locked commit");
  endtask

  // Tone registers from the register map, in address order from 0x900
  localparam int unsigned TONE_WORDS = 51;
  localparam int unsigned TONE_RECIP_INDEX = 6;
  localparam int unsigned TONE_RANGE_INDEX = 10;
  localparam int unsigned TONE_RANGE_LAST = 14;
  localparam int unsigned TONE_CURVE_INDEX = 15;
  localparam int unsigned TONE_EXPECT_INDEX = 48;

  logic [31:0] tone_words[TONE_WORDS];

  function automatic logic [15:0] tone_offset(int unsigned index);
    return 16'(16'h900 + 4 * index);
  endfunction

  function automatic logic [31:0] tone_reset(int unsigned index);
    if (index >= TONE_EXPECT_INDEX) return 32'h0;
    if (index >= TONE_CURVE_INDEX) return 32'(10240 * (index - TONE_CURVE_INDEX));
    if (index == TONE_RANGE_LAST) return 32'h0000_00FF;
    if (index >= TONE_RANGE_INDEX) return 32'hFFFF_FFFF;
    if (index >= TONE_RECIP_INDEX) return 32'h0017_8000;
    case (index)
      0: return 32'h0010_0000;
      1: return 32'h0040_4040;
      2, 3: return 32'h2000_0401;
      4: return 32'h2000_2000;
      default: return 32'h4000_4000;
    endcase
  endfunction

  function automatic logic [31:0] tone_mask(int unsigned index);
    if (index >= TONE_EXPECT_INDEX) return 32'hFFFF_FFFF;
    if (index >= TONE_CURVE_INDEX) return 32'h0007_FFFF;
    if (index == TONE_RANGE_LAST) return 32'h0000_00FF;
    if (index >= TONE_RANGE_INDEX) return 32'hFFFF_FFFF;
    if (index >= TONE_RECIP_INDEX) return 32'h003F_FFFF;
    case (index)
      0: return 32'h001F_01FF;
      1: return 32'h00FF_FFFF;
      2: return 32'hFFFF_FF3F;
      3: return 32'hFFFF_FF1F;
      4: return 32'hFFFF_FFFF;
      default: return 32'h7FFF_7FFF;
    endcase
  endfunction

  // The committed tone view of the register words. Strength, alpha and the
  // zone counts are clamped to their ranges, and no zones count as one.
  function automatic cfg_t tone_view(input cfg_t base, input logic [31:0] words[TONE_WORDS]);
    cfg_t expected;
    int unsigned strength, alpha, cols, rows;
    expected = base;
    strength = words[0][8:0];
    alpha = words[0][20:16];
    cols = words[2][5:0];
    rows = words[3][4:0];
    expected.tone.strength = 9'((strength > 256) ? 256 : strength);
    expected.tone.alpha = 5'((alpha > 16) ? 16 : alpha);
    expected.tone.zone_cols = 6'((cols == 0) ? 1 : (cols > 32) ? 32 : cols);
    expected.tone.zone_rows = 5'((rows == 0) ? 1 : (rows > 18) ? 18 : rows);
    expected.tone.weight_r = words[1][7:0];
    expected.tone.weight_g = words[1][15:8];
    expected.tone.weight_b = words[1][23:16];
    expected.tone.zone_w = words[2][15:8];
    expected.tone.step_x = words[2][31:16];
    expected.tone.zone_h = words[3][15:8];
    expected.tone.step_y = words[3][31:16];
    expected.tone.step_x_last = words[4][15:0];
    expected.tone.step_y_last = words[4][31:16];
    expected.tone.boost = words[5][14:0];
    expected.tone.cut = words[5][30:16];
    for (int unsigned area = 0; area < 4; area++) begin
      expected.tone.recip_mantissa[area] = words[TONE_RECIP_INDEX+area][15:0];
      expected.tone.recip_shift[area] = words[TONE_RECIP_INDEX+area][21:16];
    end
    for (int unsigned entry = 0; entry < 17; entry++) begin
      expected.tone.range[entry] = words[TONE_RANGE_INDEX+entry/4][8*(entry%4)+:8];
    end
    for (int unsigned node = 0; node < 33; node++) begin
      expected.tone.curve[node] = words[TONE_CURVE_INDEX+node][18:0];
    end
    expected.ingress.test_pair = strength != 0;
    expected.dma.expect2_crc_y = words[TONE_EXPECT_INDEX];
    expected.dma.expect2_crc_uv = words[TONE_EXPECT_INDEX+1];
    expected.dma.expect2_crc_stats = words[TONE_EXPECT_INDEX+2];
    return expected;
  endfunction

  // Check the tone view of cfg_out against the register words
  task automatic check_tone(input logic [31:0] words[TONE_WORDS], input string label);
    cfg_t expected;
    expected = tone_view(cfg, words);
    check(cfg.tone == expected.tone, $sformatf(
          "%s: tone %h, expected %h", label, cfg.tone, expected.tone));
    check(
        cfg.ingress.test_pair == expected.ingress.test_pair, $sformatf(
        "%s: test pair %0d, expected %0d", label, cfg.ingress.test_pair, expected.ingress.test_pair
        ));
    check(cfg.dma == expected.dma, $sformatf("%s: DMA %h, expected %h", label, cfg.dma, expected.dma
          ));
  endtask

  task automatic tone_masks_test();
    logic [31:0] data;
    bit error;
    int unsigned waits;
    $display("test: tone register masks and reset values");
    for (int unsigned index = 0; index < TONE_WORDS; index++) tone_words[index] = tone_reset(index);
    check_tone(tone_words, "reset");
    check(
        cfg.tone.cmp_slope[0] == 16'h0040 && cfg.tone.cmp_x[1] == 20'hFFFFF &&
              cfg.tone.cmp_y[15] == 14'h3FFF,
        "compression curve reset");
    for (int unsigned index = 0; index < TONE_WORDS; index++) begin
      read_expect(tone_offset(index), tone_reset(index));
      write_ok(tone_offset(index), 32'hFFFF_FFFF);
      read_expect(tone_offset(index), tone_mask(index));
      write_ok(tone_offset(index), 32'h0);
      read_expect(tone_offset(index), 32'h0);
      write_ok(tone_offset(index), tone_reset(index));
    end
    write_err(tone_offset(TONE_WORDS), 32'h1);
    apb(1'b0, tone_offset(TONE_WORDS), 0, 4'h0, data, error, waits);
    check(error && data == 0, "read past the last tone register");
  endtask

  // Random tone words through commit and grant, then the clamped fields at
  // and around their limits
  localparam int unsigned TONE_LIMIT_CASES = 6;

  task automatic tone_test();
    int unsigned strength[TONE_LIMIT_CASES] = '{0, 1, 255, 256, 257, 511};
    int unsigned alpha[TONE_LIMIT_CASES] = '{0, 15, 16, 17, 31, 1};
    int unsigned cols[TONE_LIMIT_CASES] = '{0, 1, 31, 32, 33, 63};
    int unsigned rows[TONE_LIMIT_CASES] = '{0, 1, 17, 18, 19, 31};
    int unsigned cycles;
    cfg_t cfg_before;
    $display("test: tone registers through commit and grant");
    for (int unsigned index = 0; index < TONE_WORDS; index++) begin
      tone_words[index] = $urandom & tone_mask(index);
      write_ok(tone_offset(index), $urandom | ~tone_mask(index));
      write_ok(tone_offset(index), tone_words[index]);
      read_expect(tone_offset(index), tone_words[index]);
    end
    cfg_before = cfg;
    commit(cycles);
    check(cfg == cfg_before, "tone registers changed before the grant");
    pulse_grant();
    check_tone(tone_words, "tone registers after the grant");

    $display("test: tone strength, alpha and zone counts at their limits");
    for (int unsigned index = 0; index < TONE_LIMIT_CASES; index++) begin
      tone_words[0] = {11'd0, 5'(alpha[index]), 7'd0, 9'(strength[index])};
      tone_words[2][5:0] = 6'(cols[index]);
      tone_words[3][4:0] = 5'(rows[index]);
      write_ok(tone_offset(0), tone_words[0]);
      write_ok(tone_offset(2), tone_words[2]);
      write_ok(tone_offset(3), tone_words[3]);
      commit(cycles);
      pulse_grant();
      check_tone(tone_words, $sformatf("tone limits case %0d", index));
      $display("  STRENGTH %0d ALPHA %0d ZONES %0d x %0d: strength %0d alpha %0d zones %0d x %0d",
               strength[index], alpha[index], cols[index], rows[index], cfg.tone.strength,
               cfg.tone.alpha, cfg.tone.zone_cols, cfg.tone.zone_rows);
    end
    check(sets_agree(), "shadow, backup and reserve differ after the tone commits");
  endtask

  // Walk states of the register file
  localparam logic [2:0] FILE_IDLE = 3'd1;
  localparam logic [2:0] FILE_STAGE = 3'd2;
  localparam logic [2:0] FILE_APPLY = 3'd3;
  localparam logic [2:0] FILE_RESTORE = 3'd4;
  localparam logic [2:0] FILE_REPAIR = 3'd5;
  localparam logic [1:0] STEP_READ = 2'd0;
  localparam logic [1:0] STEP_DECODE = 2'd1;
  localparam logic [1:0] STEP_WRITE = 2'd2;

  // Codeword widths of the injection targets, from the interface specification
  localparam int unsigned INJ_WIDTHS[INJ_TARGETS] = '{
      39,
      38,
      32,
      37,
      48,
      36,
      64,
      96,
      30,
      38,
      32,
      72,
      72,
      72,
      72,
      49,
      49,
      16,
      11,
      34,
      20,
      72,
      32,
      32,
      32,
      32,
      64,
      64,
      64,
      64,
      48,
      62,
      72,
      72
  };

  // Wait between edges until the register file shows a mode, a step and a slot
  task automatic wait_file(input logic [2:0] mode, input logic [1:0] step, input int unsigned slot);
    int unsigned start_cycle;
    start_cycle = cycle;
    do begin
      @(negedge clk);
      if (cycle - start_cycle > 5000) begin
        $fatal(1, "register file never reached slot %0d: mode %0d, step %0d, slot %0d", slot,
               dut.u_file.mode_q, dut.u_file.step_q, dut.u_file.walk_q);
      end
    end while (!(dut.u_file.mode_q == mode && dut.u_file.step_q == step &&
                 dut.u_file.walk_q == SLOT_W'(slot)));
  endtask

  // Wait between edges until a commit pass is about to read a slot
  task automatic wait_pass_read(input int unsigned slot);
    int unsigned start_cycle;
    start_cycle = cycle;
    do begin
      @(negedge clk);
      if (cycle - start_cycle > 5000) $fatal(1, "commit pass never read slot %0d", slot);
    end while (!(dut.u_file.mode_q == FILE_STAGE && dut.u_file.read_slot_q == SLOT_W'(slot)));
  endtask

  // Record the file state in the starting cycle of the next APB access
  logic [1:0] access_step;
  int unsigned access_slot;
  int unsigned access_read_slot;
  logic access_squash;
  task automatic watch_access();
    do begin
      @(negedge clk);
      #1;
    end while (!dut.u_apb.go);
    access_step = dut.u_file.step_q;
    access_slot = dut.u_file.walk_q;
    access_read_slot = dut.u_file.read_slot_q;
    access_squash = dut.u_file.squash;
  endtask

  // Read a configuration register back to back, a read acting in every fourth
  // cycle, from the start to the end of a commit's stage pass
  // Commit during a frame: the stage pass runs at once, and the apply pass
  // waits for commit_allow. Reports the cycles from the COMMIT write to the
  // end of the stage pass and from commit_allow to commit_done.
  task automatic frame_end_commit(input int unsigned variant, output int unsigned stage_cycles,
                                  output int unsigned allow_cycles, output int unsigned reads);
    int unsigned start_cycle, done_mark;
    logic [REG_CODE_W-1:0] reserve_before[CFG_WORDS];
    logic [2*GAMMA_W-1:0] gamma_before;
    logic [29:0] shading_before;
    cfg_t cfg_before;
    logic [23:0] gamma_value;
    logic [29:0] shading_value;

    gamma_value   = 24'(32'h0ABC_0123 + variant);
    shading_value = 30'(32'h0123_0456 + variant);
    write_ok(16'h0104, 32'(variant % 4));
    if (variant == 1) write_ok(16'(GAM_BASE + 4 * 77), 32'(gamma_value));
    if (variant == 2) write_ok(shd_offset(2, 300), 32'(shading_value));
    gamma_before = gam_active[77];
    shading_before = shd_active_word(2, 300);
    cfg_before = cfg;
    foreach (reserve_before[slot]) reserve_before[slot] = dut.u_file.reserve[slot];
    done_mark = commit_done_count;
    reads = 0;

    // Stage while a frame is in flight
    @(negedge clk);
    commit_allow = 1'b0;
    write_ok(ADDR_CTRL, 32'h4);
    start_cycle = cycle;
    while (!dut.staged_q) begin
      @(posedge clk);
      if (cycle - start_cycle > 2000) $fatal(1, "stage pass never ended");
    end
    stage_cycles = cycle - start_cycle;
    wait_cycles(SCRUB_LAP);
    check(commit_done_count == done_mark && dut.busy_q && ctl.hold,
          "commit ended without commit_allow");
    check(cfg == cfg_before && gam_active[77] == gamma_before && shd_active_word(2, 300
          ) == shading_before, "set in force changed before the frame end");
    foreach (reserve_before[slot]) begin
      check(dut.u_file.reserve[slot] == reserve_before[slot],
            "reserve changed before the frame end");
    end

    // Apply at the frame end, with back-to-back reads from variant 3 on
    @(negedge clk);
    commit_allow = 1'b1;
    start_cycle  = cycle;
    fork
      while (commit_done_count == done_mark) begin
        @(posedge clk);
        if (cycle - start_cycle > 2000) $fatal(1, "apply pass never ended");
      end
      if (variant >= 3) begin
        reads_through_pass(FILE_APPLY, 16'h0608, 32'h1111_2220, variant - 3, reads);
      end
    join
    allow_cycles = cycle - start_cycle;
    pulse_grant();
    check(cfg.geom.bayer == bayer_e'(variant % 4) && sets_agree(), "set applied at the frame end");
    if (variant == 1) check(gamma_is(77, gamma_value), "gamma word applied at the frame end");
    if (variant == 2) begin
      check(shd_active_word(2, 300) == shading_value, "shading word applied at the frame end");
    end
  endtask

  task automatic frame_end_commit_test();
    int unsigned stage_cycles, allow_cycles, reads, worst;
    string names[7] = '{
        "one register",
        "a gamma word",
        "a shading word",
        "reads from cycle 0 of the apply pass",
        "reads from cycle 1 of the apply pass",
        "reads from cycle 2 of the apply pass",
        "reads from cycle 3 of the apply pass"
    };
    $display("test: commit pending at a frame end");
    worst = 0;
    for (int unsigned variant = 0; variant < 7; variant++) begin
      frame_end_commit(variant, stage_cycles, allow_cycles, reads);
      $display(
          "  %s: stage pass %0d cycles after COMMIT, %0d reads, apply %0d cycles after commit_allow",
          names[variant], stage_cycles, reads, allow_cycles);
      if (allow_cycles > worst) worst = allow_cycles;
    end
    check(worst <= ALLOW_LIMIT, $sformatf("commit held the frame end for %0d cycles", worst));
  endtask

  task automatic reads_through_pass(input logic [2:0] pass, input logic [15:0] address,
                                    input logic [31:0] expected, input int unsigned delay,
                                    output int unsigned count);
    int unsigned start_cycle;
    count = 0;
    start_cycle = cycle;
    while (dut.u_file.mode_q != pass) begin
      @(negedge clk);
      if (cycle - start_cycle > 2000) $fatal(1, "commit pass %0d never started", pass);
    end
    repeat (delay) @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = address;
    while (dut.u_file.mode_q == pass) begin
      @(negedge clk);
      penable = 1'b1;
      #0.1;
      while (!pready) begin
        @(negedge clk);
        #0.1;
      end
      check(!pslverr && prdata == expected, $sformatf(
            "back-to-back read of %h gave %h", address, prdata));
      count++;
      @(posedge clk);
      #0.1;
      penable = 1'b0;
      @(negedge clk);
    end
    psel = 1'b0;
  endtask

  // Scrub laps and detection bounds, from the interface specification
  localparam int unsigned REG_LAP_QUIET = 424;
  localparam int unsigned REG_LAP_BUSY = 636;
  localparam int unsigned REG_FOUND_QUIET = 425;
  localparam int unsigned REG_FOUND_BUSY = 637;
  localparam int unsigned SHD_LAP_QUIET = 273;
  localparam int unsigned SHD_LAP_BUSY = 819;
  localparam int unsigned SHD_FOUND_QUIET = 274;
  localparam int unsigned SHD_FOUND_BUSY = 818;
  localparam int unsigned GAM_LAP_QUIET = 256;
  localparam int unsigned GAM_LAP_BUSY = 768;
  localparam int unsigned GAM_FOUND_QUIET = 257;
  localparam int unsigned GAM_FOUND_BUSY = 767;
  localparam int unsigned SCRUB_REGS = 0;
  localparam int unsigned SCRUB_SHADING = 1;
  localparam int unsigned SCRUB_GAMMA = 2;

  // Time each scrubber between two visits of its first word
  int unsigned lap_last [3];
  int unsigned lap_max  [3];
  int unsigned lap_count[3];

  task automatic lap_clear();
    for (int unsigned scrubber = 0; scrubber < 3; scrubber++) begin
      lap_max[scrubber]   = 0;
      lap_count[scrubber] = 0;
    end
  endtask

  function automatic void lap_visit(int unsigned scrubber);
    if (lap_count[scrubber] != 0 && cycle - lap_last[scrubber] > lap_max[scrubber]) begin
      lap_max[scrubber] = cycle - lap_last[scrubber];
    end
    lap_last[scrubber]  = cycle;
    lap_count[scrubber] = lap_count[scrubber] + 1;
  endfunction

  initial lap_clear();
  always @(posedge clk) begin
    if (!rst) begin
      if (dut.u_file.complete && dut.u_file.mode_q == FILE_IDLE && dut.u_file.walk_q == '0) begin
        lap_visit(SCRUB_REGS);
      end
      if (dut.u_shading.scrub_fix && dut.u_shading.scrub_addr_q == '0) lap_visit(SCRUB_SHADING);
      if (dut.u_gamma.scrub_fix && dut.u_gamma.scrub_addr_q == '0) lap_visit(SCRUB_GAMMA);
    end
  end

  // Catch the first report of a flipped word after its write
  bit probe_armed = 1'b0;
  bit probe_double = 1'b0;
  bit probe_found = 1'b0;
  int unsigned probe_cycle;
  always @(posedge clk) begin
    if (!rst && probe_armed && !probe_found) begin
      if (probe_double ? fault.fault[FLT_ECC_STAGING] : fault.corrected != '0) begin
        probe_found = 1'b1;
        probe_cycle = cycle;
      end
    end
  end

  // Write without a gap to the next access, picking the address in the setup
  // cycle from the scrubber's position; returns the completing cycle
  task automatic scrub_write(input int unsigned scrubber, input bit probe, input int unsigned index,
                             input logic [31:0] value, output int unsigned done_cycle);
    logic [15:0] address;
    int unsigned waits;
    @(negedge clk);
    if (probe) begin
      case (scrubber)
        SCRUB_REGS: index = dut.u_file.walk_q;
        SCRUB_SHADING: index = dut.u_shading.scrub_addr_q;
        default: index = 2 * dut.u_gamma.scrub_addr_q;
      endcase
    end
    case (scrubber)
      SCRUB_REGS: address = slot_offset(index);
      SCRUB_SHADING: address = shd_offset(0, index);
      default: address = 16'(GAM_BASE + 4 * index);
    endcase
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = address;
    pwdata = value;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    #0.1;
    while (!pready) begin
      @(negedge clk);
      #0.1;
      waits++;
      if (waits > 5000) $fatal(1, "write to %h never completed", address);
    end
    check(!pslverr, $sformatf("traffic write to %h ended in PSLVERR", address));
    done_cycle = cycle;
    @(posedge clk);
    #0.1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // Words of the traffic, away from the probed word
  function automatic int unsigned traffic_index(input int unsigned scrubber,
                                                input int unsigned count, input int unsigned avoid);
    int unsigned index;
    case (scrubber)
      SCRUB_REGS: index = slot_of(16'h600) + count % 4;
      SCRUB_SHADING: index = 200 + count % 8;
      default: index = 300 + 2 * (count % 8);
    endcase
    if (index == avoid) index++;
    return index;
  endfunction

  // Values that keep every traffic word clean and committable
  function automatic logic [31:0] traffic_value(input int unsigned count);
    return 32'h0001_0000 * count + 32'h40;
  endfunction

  // Flip a word with an armed injection and time its report, with or without
  // back-to-back writes to the same store around it
  task automatic scrub_probe(input int unsigned scrubber, input bit double_flip, input bit busy,
                             output int unsigned latency);
    int unsigned done_cycle, start_cycle, probe_index, count;
    logic [7:0] target;
    case (scrubber)
      SCRUB_REGS: target = 8'(INJ_WORKING);
      SCRUB_SHADING: target = 8'(INJ_SHD_STAGING);
      default: target = 8'(INJ_GAM_STAGING);
    endcase
    count = 0;
    if (busy) begin
      repeat (40) begin
        scrub_write(scrubber, 1'b0, traffic_index(scrubber, count, 1000), traffic_value(count),
                    done_cycle);
        count++;
      end
    end
    write_ok(ADDR_INJ_CTRL, {8'(3 + 5 * scrubber), target, 5'd0, 2'(double_flip), 1'b1});
    probe_found  = 1'b0;
    probe_double = double_flip;
    probe_armed  = 1'b1;
    scrub_write(scrubber, 1'b1, 0, traffic_value(count), done_cycle);
    case (scrubber)
      SCRUB_REGS: probe_index = slot_of(paddr);
      SCRUB_SHADING: probe_index = (paddr - SHD_BASE) / 4;
      default: probe_index = (paddr - GAM_BASE) / 4;
    endcase
    start_cycle = cycle;
    while (!probe_found) begin
      if (busy) begin
        scrub_write(scrubber, 1'b0, traffic_index(scrubber, count, probe_index), traffic_value(count
                    ), start_cycle);
        count++;
      end else begin
        @(posedge clk);
      end
      if (cycle - done_cycle > 4000) $fatal(1, "flipped word never found");
    end
    latency = probe_cycle - done_cycle;
    probe_armed = 1'b0;
    scrub_write(scrubber, 1'b0, probe_index, traffic_value(count), done_cycle);
  endtask

  // Measure each scrubber's longest lap and latency, quiet and under traffic
  task automatic scrub_laps_test();
    int unsigned lap_quiet[3];
    int unsigned lap_busy[3];
    int unsigned found_quiet[3];
    int unsigned found_busy[3];
    int unsigned latency, done_cycle, count;
    string names[3] = '{"register", "shading", "gamma"};
    int unsigned lap_quiet_limit[3] = '{REG_LAP_QUIET, SHD_LAP_QUIET, GAM_LAP_QUIET};
    int unsigned lap_busy_limit[3] = '{REG_LAP_BUSY, SHD_LAP_BUSY, GAM_LAP_BUSY};
    int unsigned found_quiet_limit[3] = '{REG_FOUND_QUIET, SHD_FOUND_QUIET, GAM_FOUND_QUIET};
    int unsigned found_busy_limit[3] = '{REG_FOUND_BUSY, SHD_FOUND_BUSY, GAM_FOUND_BUSY};

    $display("test: scrub laps without host traffic");
    lap_clear();
    wait_cycles(4 * SHD_LAP_QUIET);
    for (int unsigned scrubber = 0; scrubber < 3; scrubber++) begin
      lap_quiet[scrubber] = lap_max[scrubber];
      check(lap_count[scrubber] >= 3, $sformatf(
            "%s scrubber made %0d visits", names[scrubber], lap_count[scrubber]));
    end

    for (int unsigned scrubber = 0; scrubber < 3; scrubber++) begin
      $display("test: %s scrub lap under back-to-back writes", names[scrubber]);
      lap_clear();
      count = 0;
      while (lap_count[scrubber] < 5) begin
        scrub_write(scrubber, 1'b0, traffic_index(scrubber, count, 1000), traffic_value(count),
                    done_cycle);
        count++;
      end
      lap_busy[scrubber] = lap_max[scrubber];
      $display("  %0d writes, longest lap %0d cycles", count, lap_busy[scrubber]);
    end

    for (int unsigned scrubber = 0; scrubber < 3; scrubber++) begin
      found_quiet[scrubber] = 0;
      found_busy[scrubber]  = 0;
      for (int unsigned round = 0; round < 6; round++) begin
        scrub_probe(scrubber, round[0], 1'b0, latency);
        if (latency > found_quiet[scrubber]) found_quiet[scrubber] = latency;
        scrub_probe(scrubber, round[0], 1'b1, latency);
        if (latency > found_busy[scrubber]) found_busy[scrubber] = latency;
      end
      $display("test: %s flips found after at most %0d cycles quiet, %0d under traffic",
               names[scrubber], found_quiet[scrubber], found_busy[scrubber]);
    end

    for (int unsigned scrubber = 0; scrubber < 3; scrubber++) begin
      $display(
          "  %s: lap %0d (limit %0d) quiet, %0d (limit %0d) busy; found %0d (limit %0d) quiet, %0d (limit %0d) busy",
          names[scrubber], lap_quiet[scrubber], lap_quiet_limit[scrubber], lap_busy[scrubber],
          lap_busy_limit[scrubber], found_quiet[scrubber], found_quiet_limit[scrubber],
          found_busy[scrubber], found_busy_limit[scrubber]);
      check(lap_quiet[scrubber] <= lap_quiet_limit[scrubber], $sformatf(
            "%s lap without traffic %0d", names[scrubber], lap_quiet[scrubber]));
      check(lap_busy[scrubber] <= lap_busy_limit[scrubber], $sformatf(
            "%s lap with traffic %0d", names[scrubber], lap_busy[scrubber]));
      check(found_quiet[scrubber] <= found_quiet_limit[scrubber], $sformatf(
            "%s flip without traffic found after %0d", names[scrubber], found_quiet[scrubber]));
      check(found_busy[scrubber] <= found_busy_limit[scrubber], $sformatf(
            "%s flip with traffic found after %0d", names[scrubber], found_busy[scrubber]));
    end
  endtask

  // A single-bit error in a table staging or backup word read by a commit is
  // counted once, by whichever step writes it back
  task automatic table_count_test();
    int unsigned cycles;
    int unsigned corrected_mark;
    ready_drops = 1'b0;
    for (int unsigned store = 0; store < 4; store++) begin
      $display("test: %s %s word with a single-bit error through a commit",
               store[0] ? "shading" : "gamma", store[1] ? "backup" : "staging");
      while (dut.u_gamma.scrub_addr_q != 9'd100 || dut.u_shading.scrub_addr_q == 9'd20) begin
        @(posedge clk);
      end
      mark_faults();
      corrected_mark = corrected_count;
      fork
        commit(cycles);
        begin
          // Upset a backup word after the stage pass wrote it and before the apply pass reads it
          if (store[1]) begin
            wait (dut.state_q == 4'd5);
            @(negedge clk);
          end
          case (store)
            0: flip_gamma(1'b0, 40, 32'h10);
            1: flip_shading(1'b0, 1, 20, 39'h10);
            2: flip_gamma(1'b1, 40, 32'h10);
            default: flip_shading(1'b1, 1, 20, 39'h10);
          endcase
        end
      join
      pulse_grant();
      wait_cycles(2 * SHD_LAP_QUIET + 8);
      $display("  %0d corrections counted", corrected_count - corrected_mark);
      check(corrected_count - corrected_mark == 1, $sformatf(
            "%0d corrections counted for one word", corrected_count - corrected_mark));
      check(new_faults() == '0, $sformatf("faults %h from a single-bit error", new_faults()));
    end
  endtask

  // Noise filter registers from 0xA00 and the second plane bases from 0x640, in address order
  localparam int unsigned TNR_WORDS = 19;
  localparam int unsigned TNR_TABLE_WORDS = 9;
  localparam int unsigned TNR_LUMA_INDEX = 1;
  localparam int unsigned TNR_CHROMA_INDEX = TNR_LUMA_INDEX + TNR_TABLE_WORDS;
  localparam int unsigned BASE2_WORDS = 4;
  localparam logic [31:0] DMA_CTRL_MASK = 32'h0000_0007;

  logic [31:0] tnr_words[TNR_WORDS];
  logic [31:0] base2_words[BASE2_WORDS];
  logic [31:0] dma_ctrl_word;

  function automatic logic [15:0] tnr_offset(int unsigned index);
    return 16'(16'hA00 + 4 * index);
  endfunction

  function automatic logic [15:0] base2_offset(int unsigned index);
    return 16'(16'h640 + 4 * index);
  endfunction

  // The last word of each table holds entry 16 alone
  function automatic bit tnr_last_word(int unsigned index);
    return index == TNR_CHROMA_INDEX - 1 || index == TNR_WORDS - 1;
  endfunction

  function automatic logic [31:0] tnr_reset(int unsigned index);
    if (index == 0) return 32'h0;
    return tnr_last_word(index) ? 32'h0000_0100 : 32'h0100_0100;
  endfunction

  function automatic logic [31:0] tnr_mask(int unsigned index);
    if (index == 0) return 32'h0000_0073;
    return tnr_last_word(index) ? 32'h0000_01FF : 32'h01FF_01FF;
  endfunction

  function automatic logic [31:0] base2_mask(int unsigned index);
    return index[0] ? 32'h0000_00FF : 32'hFFFF_FFF0;
  endfunction

  // The committed view of the noise filter words, the second bases and DMA_CTRL.ALTERNATE.
  // Table entries pass as written, also above 256.
  function automatic cfg_t tnr_view(input cfg_t base, input logic [31:0] words[TNR_WORDS],
                                    input logic [31:0] bases[BASE2_WORDS],
                                    input logic [31:0] dma_ctrl);
    cfg_t expected;
    expected = base;
    expected.tnr.enable = words[0][0];
    expected.tnr.chroma_enable = words[0][1];
    expected.tnr.shift = words[0][6:4];
    for (int unsigned entry = 0; entry < TNR_ENTRIES; entry++) begin
      expected.tnr.luma_table[entry]   = words[TNR_LUMA_INDEX+entry/2][16*(entry%2)+:9];
      expected.tnr.chroma_table[entry] = words[TNR_CHROMA_INDEX+entry/2][16*(entry%2)+:9];
    end
    expected.dma.y_base2   = {bases[1][7:0], bases[0][31:4], 4'h0};
    expected.dma.uv_base2  = {bases[3][7:0], bases[2][31:4], 4'h0};
    expected.dma.alternate = dma_ctrl[2];
    return expected;
  endfunction

  // Check the noise filter view of cfg_out against the register words
  task automatic check_tnr(input string label);
    cfg_t expected;
    expected = tnr_view(cfg, tnr_words, base2_words, dma_ctrl_word);
    check(cfg.tnr == expected.tnr, $sformatf(
          "%s: noise filter %h, expected %h", label, cfg.tnr, expected.tnr));
    check(
        cfg.dma.y_base2 == expected.dma.y_base2 && cfg.dma.uv_base2 == expected.dma.uv_base2 &&
          cfg.dma.alternate == expected.dma.alternate,
        $sformatf(
        "%s: second bases %h %h alternate %0d, expected %h %h %0d",
        label,
        cfg.dma.y_base2,
        cfg.dma.uv_base2,
        cfg.dma.alternate,
        expected.dma.y_base2,
        expected.dma.uv_base2,
        expected.dma.alternate
        ));
  endtask

  // Every new word of the map: the offsets of the noise filter, the second bases and DMA_CTRL
  function automatic logic [15:0] tnr_map_offset(int unsigned index);
    if (index < BASE2_WORDS) return base2_offset(index);
    if (index == BASE2_WORDS) return 16'h628;
    return tnr_offset(index - BASE2_WORDS - 1);
  endfunction

  localparam int unsigned TNR_MAP_WORDS = BASE2_WORDS + 1 + TNR_WORDS;

  task automatic tnr_masks_test();
    logic [31:0] data;
    bit error;
    int unsigned waits;
    $display("test: noise filter, second base and DMA_CTRL masks and reset values");
    for (int unsigned index = 0; index < TNR_WORDS; index++) tnr_words[index] = tnr_reset(index);
    for (int unsigned index = 0; index < BASE2_WORDS; index++) base2_words[index] = 32'h0;
    dma_ctrl_word = 32'h0;
    check_tnr("reset");
    check(
        cfg.tnr.luma_table == {TNR_ENTRIES{9'(TNR_K_ONE)}} &&
              cfg.tnr.chroma_table == {TNR_ENTRIES{9'(TNR_K_ONE)}} && !cfg.tnr.enable,
        "noise filter tables not 256 throughout at reset");
    for (int unsigned index = 0; index < TNR_WORDS; index++) begin
      read_expect(tnr_offset(index), tnr_reset(index));
      write_ok(tnr_offset(index), 32'hFFFF_FFFF);
      read_expect(tnr_offset(index), tnr_mask(index));
      write_ok(tnr_offset(index), 32'h0);
      read_expect(tnr_offset(index), 32'h0);
      write_ok(tnr_offset(index), tnr_reset(index));
    end
    for (int unsigned index = 0; index < BASE2_WORDS; index++) begin
      read_expect(base2_offset(index), 32'h0);
      write_ok(base2_offset(index), 32'hFFFF_FFFF);
      read_expect(base2_offset(index), base2_mask(index));
      write_ok(base2_offset(index), 32'h0);
      read_expect(base2_offset(index), 32'h0);
    end
    read_expect(16'h0628, 32'h0);
    write_ok(16'h0628, 32'hFFFF_FFFF);
    read_expect(16'h0628, DMA_CTRL_MASK);
    write_ok(16'h0628, 32'h0);

    // Neighbours of the new words are not mapped
    write_err(base2_offset(BASE2_WORDS), 32'h1);
    write_err(16'h063C, 32'h1);
    write_err(tnr_offset(TNR_WORDS), 32'h1);
    write_err(16'h09FC, 32'h1);
    apb(1'b0, tnr_offset(TNR_WORDS), 0, 4'h0, data, error, waits);
    check(error && data == 0, "read past the last noise filter register");
  endtask

  // Random words through commit and grant, and the table entries at 256 and above
  task automatic tnr_test();
    int unsigned cycles;
    cfg_t cfg_before;
    $display("test: noise filter and second base registers through commit and grant");
    for (int unsigned round = 0; round < 3; round++) begin
      for (int unsigned index = 0; index < TNR_WORDS; index++) begin
        tnr_words[index] = $urandom & tnr_mask(index);
      end
      for (int unsigned index = 0; index < BASE2_WORDS; index++) begin
        base2_words[index] = $urandom & base2_mask(index);
      end
      dma_ctrl_word = $urandom & DMA_CTRL_MASK;

      // Put ENABLE, CHROMA and ALTERNATE in every state over the rounds and entries on both
      // sides of 256
      tnr_words[0][1:0] = 2'(round + 1);
      dma_ctrl_word[2] = round[0];
      tnr_words[TNR_LUMA_INDEX][24:16] = 9'(TNR_K_ONE + round);
      tnr_words[TNR_CHROMA_INDEX-1][8:0] = 9'(511 - round);
      tnr_words[TNR_WORDS-1][8:0] = 9'(TNR_K_ONE - round);

      for (int unsigned index = 0; index < TNR_WORDS; index++) begin
        write_ok(tnr_offset(index), $urandom | ~tnr_mask(index));
        write_ok(tnr_offset(index), tnr_words[index]);
        read_expect(tnr_offset(index), tnr_words[index]);
      end
      for (int unsigned index = 0; index < BASE2_WORDS; index++) begin
        write_ok(base2_offset(index), base2_words[index] | ~base2_mask(index));
        read_expect(base2_offset(index), base2_words[index]);
      end
      write_ok(16'h0628, dma_ctrl_word);
      cfg_before = cfg;
      commit(cycles);
      check(cfg == cfg_before, "noise filter registers changed before the grant");
      pulse_grant();
      check_tnr($sformatf("round %0d after the grant", round));
      $display(
          "  round %0d: ENABLE %0d CHROMA %0d SHIFT %0d ALTERNATE %0d, luma entries 1 and 16 %0d %0d, chroma entry 16 %0d",
          round, cfg.tnr.enable, cfg.tnr.chroma_enable, cfg.tnr.shift, cfg.dma.alternate,
          cfg.tnr.luma_table[1], cfg.tnr.luma_table[16], cfg.tnr.chroma_table[16]);
    end
    check(sets_agree(), "shadow, backup and reserve differ after the noise filter commits");
  endtask

  // Writes to every new word while a commit is pending end in PSLVERR and change nothing
  task automatic tnr_busy_test();
    logic [31:0] data;
    logic [31:0] status;
    $display("test: noise filter and second base writes while a commit is pending");
    commit_allow = 1'b0;
    write_ok(ADDR_CTRL, 32'h4);
    read(ADDR_STATUS, status);
    check(status[1], "BUSY not set by COMMIT");
    for (int unsigned index = 0; index < TNR_MAP_WORDS; index++) begin
      read(tnr_map_offset(index), data);
      write_err(tnr_map_offset(index), ~data);
      read_expect(tnr_map_offset(index), data);
    end
    commit_allow = 1'b1;
    while (dut.busy_q) @(posedge clk);
    pulse_grant();
    check_tnr("after the commit that refused the writes");
  endtask

  // The new words stay writable once the lock is committed
  task automatic tnr_lock_test();
    int unsigned cycles;
    logic [31:0] data;
    $display("test: noise filter and second base registers after the lock");
    write_ok(16'h0718, 32'h1);
    commit(cycles);
    pulse_grant();
    read(ADDR_STATUS, data);
    check(data[4], "LOCKED not set");
    write_err(16'h0100, 32'h0010_0040);
    for (int unsigned index = 0; index < TNR_MAP_WORDS; index++) begin
      read(tnr_map_offset(index), data);
      write_ok(tnr_map_offset(index), data ^ 32'h0000_0010);
      write_ok(tnr_map_offset(index), data);
      read_expect(tnr_map_offset(index), data);
    end
  endtask

  // Flips of the noise filter stores: the last BIT in the codeword goes to the units,
  // one past it ends in PSLVERR and changes nothing
  task automatic tnr_inj_test();
    $display("test: INJ_CTRL range of the noise filter targets");
    for (int unsigned target = INJ_TNR_ROWS; target <= INJ_TNR_UV_FIFO; target++) begin
      for (int unsigned kind = 0; kind < 2; kind++) begin
        logic [31:0] request;
        int unsigned last;
        last = INJ_WIDTHS[target] - 1 - kind;
        request = {8'(last), 8'(target), 5'd0, 2'(kind), 1'b1};
        write_ok(ADDR_INJ_CTRL, request);
        @(negedge clk);
        @(negedge clk);
        check(
            inj.arm && inj.target == 8'(target) && inj.bit_index == 8'(last) &&
              inj.double_flip == kind[0] && !ctl.inj_arm,
            $sformatf("target %0d kind %0d BIT %0d not sent to the units", target, kind, last));
        read_expect(ADDR_INJ_CTRL, request);
        write_ok(ADDR_INJ_CTRL, 32'h0);
        write_err(ADDR_INJ_CTRL, {8'(last + 1), 8'(target), 5'd0, 2'(kind), 1'b1});
        check(!inj.arm && !ctl.inj_arm, "refused flip reached a unit");
        read_expect(ADDR_INJ_CTRL, 32'h0);
        $display("  target %0d kind %0d: BIT %0d accepted and sent to the units, %0d refused",
                 target, kind, last, last + 1);
      end
    end
  endtask

  // The noise filter registers alone
  task automatic tnr_suite();
    tnr_masks_test();
    tnr_test();
    tnr_busy_test();
    tnr_inj_test();
    tnr_lock_test();
  endtask

  // Full configuration sets, listed in address order from the register map
  localparam int unsigned SET_COUNT = 4;
  logic [15:0] map_offset[CFG_WORDS];
  logic [31:0] set_value [SET_COUNT] [CFG_WORDS];

  task automatic build_map();
    logic [15:0] offsets[$];
    offsets = '{16'h100, 16'h104, 16'h108};
    for (int unsigned knee = 0; knee < 16; knee++) begin
      offsets.push_back(16'(16'h110 + 8 * knee));
      offsets.push_back(16'(16'h114 + 8 * knee));
    end
    for (int unsigned index = 0; index < 4; index++) offsets.push_back(16'(16'h190 + 4 * index));
    offsets.push_back(16'h1A0);
    offsets.push_back(16'h200);
    offsets.push_back(16'h204);
    offsets.push_back(16'h208);
    for (int unsigned index = 0; index < 4; index++) offsets.push_back(16'(16'h210 + 4 * index));
    for (int unsigned knee = 0; knee < 16; knee++) begin
      offsets.push_back(16'(16'h220 + 8 * knee));
      offsets.push_back(16'(16'h224 + 8 * knee));
    end
    for (int unsigned index = 0; index < 4; index++) offsets.push_back(16'(16'h300 + 4 * index));
    for (int unsigned index = 0; index < 4; index++) offsets.push_back(16'(16'h340 + 4 * index));
    for (int unsigned index = 0; index < 13; index++) offsets.push_back(16'(16'h400 + 4 * index));
    offsets.push_back(16'h500);
    offsets.push_back(16'h504);
    for (int unsigned index = 0; index < 15; index++) offsets.push_back(16'(16'h600 + 4 * index));
    for (int unsigned index = 0; index < BASE2_WORDS; index++)
      offsets.push_back(base2_offset(index));
    for (int unsigned index = 0; index < 7; index++) offsets.push_back(16'(16'h700 + 4 * index));
    for (int unsigned index = 0; index < 14; index++) offsets.push_back(16'(16'h800 + 4 * index));
    for (int unsigned index = 0; index < TONE_WORDS; index++) offsets.push_back(tone_offset(index));
    for (int unsigned index = 0; index < TNR_WORDS; index++) offsets.push_back(tnr_offset(index));
    if (offsets.size() != CFG_WORDS) begin
      $fatal(1, "register map lists %0d words, expected %0d", offsets.size(), CFG_WORDS);
    end
    foreach (offsets[index]) map_offset[index] = offsets[index];
  endtask

  function automatic logic [31:0] set_word(input int unsigned set, input logic [15:0] offset);
    for (int unsigned index = 0; index < CFG_WORDS; index++) begin
      if (map_offset[index] == offset) return set_value[set][index];
    end
    errors++;
    $error("offset %h is not in the register map", offset);
    return '0;
  endfunction

  // The committed view of a set, built field by field from the register map
  function automatic cfg_t spec_cfg(input int unsigned set);
    cfg_t expected;
    logic [31:0] word;
    logic [31:0] high;
    logic [31:0] tone_set[TONE_WORDS];
    logic [31:0] tnr_set[TNR_WORDS];
    logic [31:0] base2_set[BASE2_WORDS];
    expected = '0;

    // Geometry and test frame
    word = set_word(set, 16'h100);
    expected.geom.width = word[11:0];
    expected.geom.height = word[27:16];
    word = set_word(set, 16'h104);
    expected.geom.bayer = bayer_e'(word[1:0]);
    word = set_word(set, 16'h108);
    expected.ingress.test_pattern = test_pattern_e'(word[1:0]);

    // HDR merge; an EXPOSURES field of 0 means one exposure
    word = set_word(set, 16'h800);
    expected.hdr.exposures = (word[1:0] == 2'd0) ? 2'd1 : word[1:0];
    expected.ingress.exposures = expected.hdr.exposures;
    expected.dma.exposures = expected.hdr.exposures;
    expected.frontend.linear_input = expected.hdr.exposures > 2'd1;
    word = set_word(set, 16'h804);
    expected.hdr.saturation[0] = word[11:0];
    expected.hdr.saturation[1] = word[27:16];
    word = set_word(set, 16'h808);
    expected.hdr.ratio[0] = word[16:0];
    word = set_word(set, 16'h80C);
    expected.hdr.ratio[1] = word[16:0];
    for (int unsigned step = 0; step < 2; step++) begin
      word = set_word(set, 16'(16'h810 + 8 * step));
      expected.hdr.low[step] = word[11:0];
      expected.hdr.high[step] = word[27:16];
      word = set_word(set, 16'(16'h814 + 8 * step));
      expected.hdr.slope[step] = word[16:0];
    end
    for (int unsigned exposure = 0; exposure < 3; exposure++) begin
      word = set_word(set, 16'(16'h820 + 8 * exposure));
      expected.hdr.black[exposure][0] = word[11:0];
      expected.hdr.black[exposure][1] = word[27:16];
      word = set_word(set, 16'(16'h824 + 8 * exposure));
      expected.hdr.black[exposure][2] = word[11:0];
      expected.hdr.black[exposure][3] = word[27:16];
    end

    // Curves
    for (int unsigned knee = 0; knee < PWL_KNEES; knee++) begin
      word = set_word(set, 16'(16'h110 + 8 * knee));
      expected.frontend.dec_x[knee] = word[11:0];
      expected.frontend.dec_slope[knee] = word[31:16];
      word = set_word(set, 16'(16'h114 + 8 * knee));
      expected.frontend.dec_y[knee] = word[19:0];
      word = set_word(set, 16'(16'h220 + 8 * knee));
      expected.tone.cmp_x[knee] = word[19:0];
      word = set_word(set, 16'(16'h224 + 8 * knee));
      expected.tone.cmp_y[knee] = word[13:0];
      expected.tone.cmp_slope[knee] = word[31:16];
    end

    // Front end and shading
    for (int unsigned index = 0; index < 4; index++) begin
      word = set_word(set, 16'(16'h190 + 4 * index));
      expected.frontend.black[index] = word[19:0];
      word = set_word(set, 16'(16'h210 + 4 * index));
      expected.shading.wb_gain[index] = word[15:0];
    end
    word = set_word(set, 16'h1A0);
    expected.frontend.dpc_threshold = word[19:0];
    expected.frontend.dpc_enable = word[31];
    word = set_word(set, 16'h200);
    expected.shading.enable = word[0];
    word = set_word(set, 16'h204);
    expected.shading.cell_w = word[7:0];
    expected.shading.step_x = word[31:16];
    word = set_word(set, 16'h208);
    expected.shading.cell_h = word[7:0];
    expected.shading.step_y = word[31:16];

    // Demosaic
    word = set_word(set, 16'h300);
    expected.green.ratio = word[11:0];
    word = set_word(set, 16'h304);
    expected.green.t1 = word[19:0];
    word = set_word(set, 16'h308);
    expected.green.t2 = word[19:0];
    word = set_word(set, 16'h30C);
    expected.green.de = word[19:0];
    word = set_word(set, 16'h340);
    expected.cdiff.ratio = word[11:0];
    word = set_word(set, 16'h344);
    expected.cdiff.t1 = word[19:0];
    word = set_word(set, 16'h348);
    expected.cdiff.t2 = word[19:0];
    word = set_word(set, 16'h34C);
    expected.cdiff.de = word[19:0];

    // Colour and statistics
    for (int unsigned index = 0; index < 9; index++) begin
      word = set_word(set, 16'(16'h400 + 4 * index));
      expected.color.ccm[index] = word[15:0];
    end
    for (int unsigned channel = 0; channel < 3; channel++) begin
      word = set_word(set, 16'(16'h424 + 4 * channel));
      expected.color.offset[channel] = word[14:0];
    end
    word = set_word(set, 16'h430);
    expected.color.gamma_enable = word[0];
    expected.color.full_range = word[1];
    word = set_word(set, 16'h500);
    expected.stats.zone_w = word[7:0];
    expected.stats.zone_h = word[15:8];
    word = set_word(set, 16'h504);
    expected.stats.clip_level = word[13:0];

    // DMA; the low address and stride bits are not stored
    word = set_word(set, 16'h600);
    high = set_word(set, 16'h604);
    expected.dma.y_base = {high[7:0], word[31:4], 4'h0};
    word = set_word(set, 16'h608);
    high = set_word(set, 16'h60C);
    expected.dma.uv_base = {high[7:0], word[31:4], 4'h0};
    word = set_word(set, 16'h618);
    high = set_word(set, 16'h61C);
    expected.dma.stats_base = {high[7:0], word[31:4], 4'h0};
    word = set_word(set, 16'h620);
    high = set_word(set, 16'h624);
    expected.dma.meta_base = {high[7:0], word[31:5], 5'h0};
    word = set_word(set, 16'h610);
    expected.dma.y_stride = {word[15:4], 4'h0};
    word = set_word(set, 16'h614);
    expected.dma.uv_stride = {word[15:4], 4'h0};
    word = set_word(set, 16'h628);
    expected.dma.format = format_e'(word[0]);
    expected.dma.stats_enable = word[1];
    word = set_word(set, 16'h62C);
    expected.dma.resp_limit = word[15:0];
    expected.dma.expect_crc_y = set_word(set, 16'h630);
    expected.dma.expect_crc_uv = set_word(set, 16'h634);
    expected.dma.expect_crc_stats = set_word(set, 16'h638);

    // Safety
    word = set_word(set, 16'h700);
    expected.safety.wdg_enable = word[0];
    word = set_word(set, 16'h704);
    expected.safety.wdg_open = word[23:0];
    word = set_word(set, 16'h708);
    expected.safety.wdg_close = word[23:0];
    word = set_word(set, 16'h70C);
    expected.safety.progress_limit = word[23:0];
    word = set_word(set, 16'h710);
    expected.safety.pair_mask = word[FAULT_W-1:0];
    word = set_word(set, 16'h714);
    expected.safety.irq_mask = word[FAULT_W-1:0];
    word = set_word(set, 16'h718);
    expected.safety.lock = word[0];

    // Noise filter, the second plane bases and alternation
    for (int unsigned index = 0; index < TNR_WORDS; index++) begin
      tnr_set[index] = set_word(set, tnr_offset(index));
    end
    for (int unsigned index = 0; index < BASE2_WORDS; index++) begin
      base2_set[index] = set_word(set, base2_offset(index));
    end
    expected = tnr_view(expected, tnr_set, base2_set, set_word(set, 16'h628));

    // Tone mapping, the test pair and the second expected CRCs
    for (int unsigned index = 0; index < TONE_WORDS; index++) begin
      tone_set[index] = set_word(set, tone_offset(index));
    end
    return tone_view(expected, tone_set);
  endfunction

  // Compare cfg_out with an expected view, section by section
  task automatic compare_cfg(input cfg_t seen, input cfg_t expected, input string label);
    check(seen.geom == expected.geom, $sformatf(
          "%s: geometry %h, expected %h", label, seen.geom, expected.geom));
    check(seen.ingress == expected.ingress, $sformatf(
          "%s: ingress %h, expected %h", label, seen.ingress, expected.ingress));
    check(seen.hdr == expected.hdr, $sformatf(
          "%s: HDR merge %h, expected %h", label, seen.hdr, expected.hdr));
    check(seen.frontend == expected.frontend, $sformatf(
          "%s: front end %h, expected %h", label, seen.frontend, expected.frontend));
    check(seen.shading == expected.shading, $sformatf(
          "%s: shading %h, expected %h", label, seen.shading, expected.shading));
    check(seen.tone == expected.tone, $sformatf(
          "%s: tone %h, expected %h", label, seen.tone, expected.tone));
    check(seen.green == expected.green, $sformatf(
          "%s: green %h, expected %h", label, seen.green, expected.green));
    check(seen.cdiff == expected.cdiff, $sformatf(
          "%s: colour difference %h, expected %h", label, seen.cdiff, expected.cdiff));
    check(seen.color == expected.color, $sformatf(
          "%s: colour %h, expected %h", label, seen.color, expected.color));
    check(seen.tnr == expected.tnr, $sformatf(
          "%s: noise filter %h, expected %h", label, seen.tnr, expected.tnr));
    check(seen.stats == expected.stats, $sformatf(
          "%s: statistics %h, expected %h", label, seen.stats, expected.stats));
    check(seen.dma == expected.dma, $sformatf(
          "%s: DMA %h, expected %h", label, seen.dma, expected.dma));
    check(seen.safety == expected.safety, $sformatf(
          "%s: safety %h, expected %h", label, seen.safety, expected.safety));
  endtask

  task automatic write_set(input int unsigned set);
    for (int unsigned index = 0; index < CFG_WORDS; index++) begin
      write_ok(map_offset[index], set_value[set][index]);
    end
  endtask

  // The scrubber, started at slot 0 with the upset, cannot reach WDG_OPEN sooner
  localparam int unsigned SCRUB_REPAIR_EARLIEST = 100;

  // Upset the WDG_OPEN shadow word between the commit of a new set and its
  // grant, optionally request a recovery repair at once, and watch cfg_out in
  // every cycle until two laps have passed and the repair has ended
  task automatic shadow_upset_case(input bit double_flip, input bit recovery,
                                   input int unsigned old_set, input int unsigned new_set);
    int unsigned slot;
    int unsigned start_cycle, flip_cycle, repair_cycle;
    int unsigned held_cycles, report_cycles, report_starts, wrong_cycles;
    int unsigned corrected_mark, repair_mark, step;
    logic [REG_CODE_W-1:0] mask, code_before, code_upset;
    logic report_last;
    cfg_t old_cfg, new_cfg, mixed_cfg, seen, expected;
    bit repaired;

    slot = slot_of(16'h704);
    mask = double_flip ? 39'h2_0008 : 39'h20;
    old_cfg = spec_cfg(old_set);
    new_cfg = spec_cfg(new_set);
    mixed_cfg = old_cfg;
    mixed_cfg.safety.wdg_open = new_cfg.safety.wdg_open;

    // Upset the word when the walk starts a lap, so the scrubber meets it once
    start_cycle = cycle;
    do begin
      @(negedge clk);
      if (cycle - start_cycle > 5000) $fatal(1, "register scrubber never reached slot 0");
    end while (!(dut.u_file.mode_q == FILE_IDLE && dut.u_file.walk_q == '0));
    check(dut.u_file.shadow_code[slot] != dut.u_file.reserve[slot],
          "WDG_OPEN shadow word already holds the new set before the upset");
    mark_faults();
    corrected_mark = corrected_count;
    repair_mark = repair_done_count;
    code_before = dut.u_file.shadow_code[slot];
    code_upset = code_before ^ mask;
    flip_shadow(slot, mask);
    flip_cycle = cycle;

    // Watch every cycle. A double-bit error shows its damaged bits on WDG_OPEN until the repair.
    repaired = 1'b0;
    repair_cycle = 0;
    held_cycles = 0;
    report_cycles = 0;
    report_starts = 0;
    report_last = 1'b0;
    wrong_cycles = 0;
    step = 0;
    while (step < 2 * REG_LAP_QUIET || (recovery && repair_done_count == repair_mark)) begin
      @(negedge clk);
      if (step > 4000) $fatal(1, "recovery repair never ended");
      if (recovery) repair = step == 0;
      step++;
      if (dut.u_file.shadow_code[slot] == code_upset) held_cycles++;
      if (fault.fault[FLT_ECC_CONFIG]) report_cycles++;
      if (fault.fault[FLT_ECC_CONFIG] && !report_last) report_starts++;
      report_last = fault.fault[FLT_ECC_CONFIG];
      if (!repaired && dut.u_file.shadow_code[slot] != code_upset) begin
        repaired = 1'b1;
        repair_cycle = cycle;
        $display("  WDG_OPEN shadow word rewritten %0d cycles after the upset",
                 repair_cycle - flip_cycle);
      end
      seen = cfg;
      expected = (double_flip && repaired) ? mixed_cfg : old_cfg;
      if (double_flip && !repaired) seen.safety.wdg_open = old_cfg.safety.wdg_open;
      if (seen != expected || ctl.safety_cfg != cfg.safety) begin
        wrong_cycles++;
        if (wrong_cycles == 1) begin
          compare_cfg(seen, expected, $sformatf("cycle %0d after the upset", cycle - flip_cycle));
          check(ctl.safety_cfg == cfg.safety, "safety_cfg differs from cfg_out");
        end
      end
    end
    check(wrong_cycles == 0, $sformatf("%0d cycles with a wrong cfg_out", wrong_cycles));
    check(repaired && repair_cycle - flip_cycle <= REG_FOUND_QUIET, $sformatf(
          "WDG_OPEN shadow word not rewritten within a lap (%0d cycles)", repair_cycle - flip_cycle
          ));

    // The scrubber reaches WDG_OPEN late in its lap, so an early rewrite is the recovery repair's
    if (recovery) begin
      check(repair_done_count == repair_mark + 1, "recovery repair did not end once");
      check(repair_cycle - flip_cycle < SCRUB_REPAIR_EARLIEST, $sformatf(
            "WDG_OPEN shadow word rewritten %0d cycles after the repair request",
            repair_cycle - flip_cycle
            ));
    end
    $display("  ECC_CONFIG high for %0d cycles in %0d runs, word held the upset for %0d",
             report_cycles, report_starts, held_cycles);
    $display("  %0d corrections counted", corrected_count - corrected_mark);

    if (double_flip) begin
      check(dut.u_file.shadow_code[slot] == dut.u_file.reserve[slot],
            "WDG_OPEN shadow word not rewritten from the reserve");
      check(
          ctl.safety_cfg.wdg_open == new_cfg.safety.wdg_open &&
                ctl.safety_cfg.wdg_close == old_cfg.safety.wdg_close,
          "safety_cfg does not pair the new WDG_OPEN with the old WDG_CLOSE");
      check(report_starts == 1 && report_cycles == held_cycles, $sformatf(
            "ECC_CONFIG high for %0d cycles in %0d runs while the word held the upset %0d cycles",
            report_cycles,
            report_starts,
            held_cycles
            ));
      check(new_faults() == FAULT_W'(1) << FLT_ECC_CONFIG, $sformatf(
            "faults %h from a double-bit shadow upset", new_faults()));
      check(corrected_count == corrected_mark, "repair from the reserve counted as a correction");
    end else begin
      check(dut.u_file.shadow_code[slot] == code_before, "single-bit error not corrected in place");
      check(corrected_count - corrected_mark == 1, $sformatf(
            "%0d corrections counted for one word", corrected_count - corrected_mark));
      check(new_faults() == '0, $sformatf("faults %h from a single-bit shadow upset", new_faults()
            ));
    end
  endtask

  // A shadow word upset between the end of a commit and the next grant
  task automatic shadow_window_test();
    int unsigned cycles;
    int unsigned lock_index;
    logic [31:0] data;
    ready_drops = 1'b0;
    build_map();

    // Draw set A; B and D invert every field bit of A, C equals A, and only D sets LOCK
    lock_index = CFG_WORDS;
    for (int unsigned index = 0; index < CFG_WORDS; index++) begin
      if (map_offset[index] == 16'h718) lock_index = index;
    end
    for (int unsigned index = 0; index < CFG_WORDS; index++) begin
      set_value[0][index] = $urandom;
      set_value[1][index] = ~set_value[0][index];
      set_value[2][index] = set_value[0][index];
      set_value[3][index] = set_value[1][index];
    end
    set_value[0][lock_index] = 32'h0;
    set_value[1][lock_index] = 32'h0;
    set_value[2][lock_index] = 32'h0;
    set_value[3][lock_index] = 32'h1;

    $display("test: commit and grant set A");
    write_set(0);
    commit(cycles);
    pulse_grant();
    compare_cfg(cfg, spec_cfg(0), "set A after its grant");

    $display("test: double-bit error in the WDG_OPEN shadow word before the grant of set B");
    write_set(1);
    commit(cycles);
    compare_cfg(cfg, spec_cfg(0), "set A after the commit of set B");
    shadow_upset_case(1'b1, 1'b0, 0, 1);
    pulse_grant();
    compare_cfg(cfg, spec_cfg(1), "set B after its grant");
    check(sets_agree(), "shadow, backup and reserve differ after the grant of set B");

    $display("test: recovery repair of the WDG_OPEN shadow word before the grant of set C");
    write_set(2);
    commit(cycles);
    compare_cfg(cfg, spec_cfg(1), "set B after the commit of set C");
    shadow_upset_case(1'b1, 1'b1, 1, 2);
    pulse_grant();
    compare_cfg(cfg, spec_cfg(2), "set C after its grant");
    check(sets_agree(), "shadow, backup and reserve differ after the grant of set C");

    $display("test: single-bit error in the WDG_OPEN shadow word before the grant of set D");
    write_set(3);
    commit(cycles);
    compare_cfg(cfg, spec_cfg(2), "set C after the commit of set D");
    shadow_upset_case(1'b0, 1'b0, 2, 3);
    pulse_grant();
    compare_cfg(cfg, spec_cfg(3), "set D after its grant");
    check(sets_agree(), "shadow, backup and reserve differ after the grant of set D");
    read(ADDR_STATUS, data);
    check(data[4], "LOCKED not set by set D");
  endtask

  // Raise the grant in the write-back step of a scrub that found an upset
  // CCM shadow word between a commit and its grant
  task automatic grant_scrub_case(input bit double_flip, input int unsigned old_set,
                                  input int unsigned new_set);
    int unsigned slot;
    int unsigned start_cycle, corrected_mark, cycles;
    logic [REG_CODE_W-1:0] mask;

    slot = slot_of(16'h400);
    mask = double_flip ? 39'h4_0100 : 39'h100;
    write_set(new_set);
    commit(cycles);
    compare_cfg(cfg, spec_cfg(old_set), "old set after the commit");

    // Upset the word at the start of a lap, ahead of the scrubber
    start_cycle = cycle;
    do begin
      @(negedge clk);
      if (cycle - start_cycle > 5000) $fatal(1, "register scrubber never reached slot 0");
    end while (!(dut.u_file.mode_q == FILE_IDLE && dut.u_file.walk_q == '0));
    check(dut.u_file.shadow_code[slot] != dut.u_file.reserve[slot],
          "CCM shadow word already holds the new set before the grant");
    mark_faults();
    corrected_mark = corrected_count;
    flip_shadow(slot, mask);

    // Grant in the write-back step of that slot
    wait_file(FILE_IDLE, STEP_WRITE, slot);
    grant = 1'b1;
    #0.1;
    check(dut.file_grant && dut.u_file.complete && dut.u_file.shad_write,
          "grant did not meet the scrub write of the shadow word");
    @(negedge clk);
    grant = 1'b0;

    check(dut.u_file.shadow_code[slot] == dut.u_file.reserve[slot],
          "scrub write stored over the grant load");
    compare_cfg(cfg, spec_cfg(new_set), "new set after a grant that met a scrub write");
    check(sets_agree(), "shadow, backup and reserve differ after the grant");
    wait_cycles(4);
    check(!fault.fault[FLT_ECC_CONFIG], "ECC_CONFIG still reported after the grant load");
    $display("  %0d corrections counted", corrected_count - corrected_mark);
    if (double_flip) begin
      check(new_faults() == FAULT_W'(1) << FLT_ECC_CONFIG, $sformatf(
            "faults %h from a double-bit shadow upset", new_faults()));
      check(corrected_count == corrected_mark, "double-bit shadow upset counted as a correction");
    end else begin
      check(new_faults() == '0, $sformatf("faults %h from a single-bit shadow upset", new_faults()
            ));
      check(corrected_count - corrected_mark <= 1, $sformatf(
            "%0d corrections counted for one word", corrected_count - corrected_mark));
    end
  endtask

  // Request a recovery repair inside a pass of a commit, with a double-bit
  // error in the WDG_OPEN shadow word that only the repair rewrites
  task automatic repair_commit_case(input logic [2:0] pass, input int unsigned old_set,
                                    input int unsigned new_set);
    int unsigned slot;
    int unsigned start_cycle, done_cycle, repair_start, repair_end, staged_cycle;
    int unsigned done_mark, failed_mark, repair_mark;
    cfg_t mixed_cfg;

    // A repair met by the stage pass runs before the apply pass and finds the
    // old set in the reserve; one met by the apply pass runs after it
    slot = slot_of(16'h704);
    mixed_cfg = spec_cfg(old_set);
    if (pass == FILE_APPLY) mixed_cfg.safety.wdg_open = spec_cfg(new_set).safety.wdg_open;
    write_set(new_set);
    done_mark   = commit_done_count;
    failed_mark = commit_failed_count;
    repair_mark = repair_done_count;
    mark_faults();
    write_ok(ADDR_CTRL, 32'h4);

    // Upset the shadow word and request the repair inside the pass
    start_cycle = cycle;
    do begin
      @(negedge clk);
      if (cycle - start_cycle > 2000) $fatal(1, "commit never reached pass %0d", pass);
    end while (dut.u_file.mode_q != pass);
    flip_shadow(slot, 39'h2_0008);
    @(negedge clk);
    repair = 1'b1;
    check(dut.u_file.mode_q == pass && commit_done_count == done_mark,
          "repair not requested inside the commit pass");
    @(negedge clk);
    repair = 1'b0;

    // Watch the commit end and the repair run
    done_cycle = 0;
    repair_start = 0;
    repair_end = 0;
    staged_cycle = 0;
    while (repair_end == 0) begin
      @(negedge clk);
      if (cycle - start_cycle > 4000) $fatal(1, "repair requested during a commit never ended");
      if (ctl.commit_done) done_cycle = cycle;
      if (dut.staged_q && staged_cycle == 0) staged_cycle = cycle;
      if (dut.u_file.mode_q == FILE_REPAIR && repair_start == 0) repair_start = cycle;
      if (ctl.repair_done) repair_end = cycle;
    end
    wait_cycles(4);
    if (pass == FILE_APPLY) begin
      check(repair_start > done_cycle, "repair started before the commit ended");
    end else begin
      check(done_cycle == 0 && staged_cycle != 0 && repair_start > staged_cycle,
            "repair did not run between the stage and the apply pass");
    end
    check(repair_done_count == repair_mark + 1, "repair did not end once");
    check(repair_end - repair_start <= REPAIR_LIMIT, $sformatf(
          "repair took %0d cycles", repair_end - repair_start));

    // The repair ran on the new committed set, and the grant brings the rest
    check(dut.u_file.shadow_code[slot] == dut.u_file.reserve[slot],
          "WDG_OPEN shadow word not rewritten from the reserve");
    compare_cfg(cfg, mixed_cfg, "repair after the commit");
    check(!fault.fault[FLT_ECC_CONFIG], "ECC_CONFIG still reported after the repair");
    check(new_faults() == FAULT_W'(1) << FLT_ECC_CONFIG, $sformatf(
          "faults %h from a double-bit shadow upset", new_faults()));
    while (commit_done_count == done_mark) begin
      @(negedge clk);
      if (cycle - start_cycle > 4000) $fatal(1, "commit met by a repair never ended");
      if (ctl.commit_done) done_cycle = cycle;
    end
    @(negedge clk);
    $display("  commit ended at %0d, repair ran from %0d to %0d", done_cycle - start_cycle,
             repair_start - start_cycle, repair_end - start_cycle);
    check(commit_done_count == done_mark + 1 && commit_failed_count == failed_mark,
          "commit did not complete once");
    pulse_grant();
    compare_cfg(cfg, spec_cfg(new_set), "new set after its grant");
    check(sets_agree(), "shadow, backup and reserve differ after the grant");
  endtask

  // Write COMMIT while a recovery repair runs
  task automatic commit_repair_case(input int unsigned old_set, input int unsigned new_set);
    int unsigned start_cycle, done_cycle, stage_start, repair_end;
    int unsigned done_mark, failed_mark, repair_mark;
    logic [31:0] data;

    write_set(new_set);
    done_mark   = commit_done_count;
    failed_mark = commit_failed_count;
    repair_mark = repair_done_count;
    @(negedge clk);
    repair = 1'b1;
    @(negedge clk);
    repair = 1'b0;
    start_cycle = cycle;
    do begin
      @(negedge clk);
      if (cycle - start_cycle > 100) $fatal(1, "recovery repair never started");
    end while (dut.u_file.mode_q != FILE_REPAIR);

    // Commit inside the repair, with the sequencer allowing it
    check(commit_allow, "sequencer holds the commit");
    write_ok(ADDR_CTRL, 32'h4);
    read(ADDR_STATUS, data);
    check(data[1], "BUSY not set by a COMMIT written during a repair");
    check(repair_done_count == repair_mark, "repair ended before the COMMIT write");
    compare_cfg(cfg, spec_cfg(old_set), "old set while the commit waits");

    // Watch the repair end and the commit run
    done_cycle  = 0;
    stage_start = 0;
    repair_end  = 0;
    while (done_cycle == 0) begin
      @(negedge clk);
      if (cycle - start_cycle > 4000) $fatal(1, "commit pending during a repair never ended");
      if (ctl.repair_done) repair_end = cycle;
      if (dut.u_file.mode_q == FILE_STAGE && stage_start == 0) stage_start = cycle;
      if (ctl.commit_done || ctl.commit_failed) done_cycle = cycle;
    end
    wait_cycles(4);
    $display("  repair ended at %0d, commit ran from %0d to %0d", repair_end - start_cycle,
             stage_start - start_cycle, done_cycle - start_cycle);
    check(repair_end != 0 && repair_done_count == repair_mark + 1, "repair did not end once");
    check(stage_start > repair_end, "commit started before the repair ended");
    check(commit_done_count == done_mark + 1 && commit_failed_count == failed_mark,
          "commit did not complete once");
    check(done_cycle - stage_start <= COMMIT_LIMIT, $sformatf(
          "commit took %0d cycles", done_cycle - stage_start));
    compare_cfg(cfg, spec_cfg(old_set), "old set before the grant");
    pulse_grant();
    compare_cfg(cfg, spec_cfg(new_set), "new set after its grant");
    check(sets_agree(), "shadow, backup and reserve differ after the grant");
  endtask

  // Complete an INJ_CTRL write in the cycle of the safety manager's acknowledge
  task automatic inj_safety_case();
    logic [31:0] first, second;

    first  = {8'd0, 8'd5, 8'd0, 5'd0, 2'd2, 1'b1};
    second = {8'd0, 8'd9, 8'd2, 5'd0, 2'd2, 1'b1};
    write_ok(ADDR_INJ_CTRL, first);
    @(negedge clk);
    check(ctl.inj_arm && ctl.inj_target == 8'd0 && ctl.inj_bit == 8'd5, "counter upset not armed");
    fork
      write_ok(ADDR_INJ_CTRL, second);
      begin
        // Acknowledge in the completing cycle of the APB write
        @(negedge clk);
        @(negedge clk);
        @(negedge clk);
        safety_done = 1'b1;
        #0.1;
        check(pready && pwrite && penable && ctl.inj_arm && ctl.inj_bit == 8'd5,
              "first request not acknowledged in the completing cycle");
        @(negedge clk);
        safety_done = 1'b0;
      end
    join

    // The write is stored and its request stays armed until its own acknowledge
    @(negedge clk);
    check(ctl.inj_arm && ctl.inj_kind == 2'd2 && ctl.inj_target == 8'd2 && ctl.inj_bit == 8'd9,
          "written request not armed after it met the acknowledge");
    read_expect(ADDR_INJ_CTRL, second);
    check(ctl.inj_arm, "written request lost before its acknowledge");
    @(negedge clk);
    safety_done = 1'b1;
    @(negedge clk);
    safety_done = 1'b0;
    check(!ctl.inj_arm, "ARM still set after the second acknowledge");
    read_expect(ADDR_INJ_CTRL, {second[31:1], 1'b0});
  endtask

  // Requests that meet in one cycle: a grant and a shadow scrub write, a
  // repair and a commit in either order, an INJ_CTRL write and an acknowledge
  task automatic requests_meet_test();
    int unsigned cycles;
    int unsigned lock_index;
    ready_drops = 1'b0;
    build_map();

    // Draw set A and its inverse B, both unlocked
    lock_index = CFG_WORDS;
    for (int unsigned index = 0; index < CFG_WORDS; index++) begin
      if (map_offset[index] == 16'h718) lock_index = index;
      set_value[0][index] = $urandom;
      set_value[1][index] = ~set_value[0][index];
    end
    set_value[0][lock_index] = 32'h0;
    set_value[1][lock_index] = 32'h0;

    $display("test: commit and grant set A");
    write_set(0);
    commit(cycles);
    pulse_grant();
    compare_cfg(cfg, spec_cfg(0), "set A after its grant");

    $display("test: grant meets the scrub write of a single-bit shadow upset");
    grant_scrub_case(1'b0, 0, 1);
    $display("test: grant meets the scrub write of a double-bit shadow upset");
    grant_scrub_case(1'b1, 1, 0);
    $display("test: recovery repair requested during the stage pass");
    repair_commit_case(FILE_STAGE, 0, 1);
    $display("test: recovery repair requested during the apply pass");
    repair_commit_case(FILE_APPLY, 1, 0);
    $display("test: commit pending during a recovery repair");
    commit_repair_case(0, 1);
    $display("test: INJ_CTRL write in the cycle of the safety manager's acknowledge");
    inj_safety_case();
  endtask

  // Every BIT past the codeword of the queue and histogram targets, and past
  // the width of each counter copy, refused with INJ_CTRL unchanged
  task automatic inj_range_test();
    logic [31:0] idle_value;
    logic [31:0] request;
    bit error;
    int unsigned waits;
    int unsigned refused;
    logic [31:0] data;
    int unsigned counter_widths[10] = '{32, 32, 12, 12, 12, 12, 12, 12, 12, 12};
    idle_value = {8'd5, 8'd7, 5'd0, 2'd1, 1'b0};

    $display("test: INJ_CTRL range of targets 15 to %0d", INJ_TARGETS - 1);
    for (int unsigned target = 15; target < INJ_TARGETS; target++) begin
      for (int unsigned kind = 0; kind < 2; kind++) begin
        int unsigned last;
        last = INJ_WIDTHS[target] - 1 - kind;
        request = {8'(last), 8'(target), 5'd0, 2'(kind), 1'b1};
        write_ok(ADDR_INJ_CTRL, request);
        read_expect(ADDR_INJ_CTRL, request);
        write_ok(ADDR_INJ_CTRL, idle_value);
        refused = 0;
        for (int unsigned bit_index = last + 1; bit_index < 256; bit_index++) begin
          write_err(ADDR_INJ_CTRL, {8'(bit_index), 8'(target), 5'd0, 2'(kind), 1'b1});
          check(!inj.arm && !ctl.inj_arm, "refused flip reached a unit");
          read_expect(ADDR_INJ_CTRL, idle_value);
          refused++;
        end
        $display("  target %0d kind %0d: BIT %0d accepted, %0d values above refused", target, kind,
                 last, refused);
      end
    end

    $display("test: INJ_CTRL range of counter upsets");
    for (int unsigned target = 0; target < 10; target++) begin
      int unsigned last;
      last = counter_widths[target] - 1;
      request = {8'(last), 8'(target), 5'd0, 2'd2, 1'b1};
      write_ok(ADDR_INJ_CTRL, request);
      @(negedge clk);
      check(
          ctl.inj_arm && ctl.inj_kind == 2'd2 && ctl.inj_target == 8'(target) &&
              ctl.inj_bit == 8'(last),
          "accepted counter upset not passed to the safety manager");
      check(!inj.arm, "counter upset reached a unit");
      read_expect(ADDR_INJ_CTRL, request);
      write_ok(ADDR_INJ_CTRL, idle_value);
      refused = 0;
      for (int unsigned bit_index = last + 1; bit_index < 256; bit_index++) begin
        apb(1'b1, ADDR_INJ_CTRL, {8'(bit_index), 8'(target), 5'd0, 2'd2, 1'b1}, 4'hF, data, error,
            waits);
        check(error && waits == 1, $sformatf(
              "counter upset of target %0d at BIT %0d accepted", target, bit_index));
        check(!ctl.inj_arm, "refused counter upset reached the safety manager");
        read_expect(ADDR_INJ_CTRL, idle_value);
        refused++;
      end
      $display("  counter target %0d: BIT %0d accepted, %0d values above refused", target, last,
               refused);
    end

    // Counter upsets of other targets and forced timeouts keep any BIT
    $display("test: INJ_CTRL ranges that are not checked");
    write_ok(ADDR_INJ_CTRL, {8'd255, 8'd10, 5'd0, 2'd2, 1'b1});
    write_ok(ADDR_INJ_CTRL, {8'd255, 8'd200, 5'd0, 2'd2, 1'b1});
    for (int unsigned target = 0; target < 10; target++) begin
      write_ok(ADDR_INJ_CTRL, {8'd255, 8'(target), 5'd0, 2'd3, 1'b1});
    end
    write_ok(ADDR_INJ_CTRL, {8'd255, 8'(INJ_TARGETS), 5'd0, 2'd1, 1'b1});
    write_ok(ADDR_INJ_CTRL, {8'd255, 8'd25, 5'd0, 2'd2, 1'b0});
    write_ok(ADDR_INJ_CTRL, 32'h0);
  endtask

  // Outputs change only at the clock edge. The testbench changes inputs
  // between edges, so any change there is a path from an input to an output.
  logic [4095:0] output_bits;
  logic [4095:0] outputs_after_edge;
  assign output_bits = 4096'({
    prdata,
    pready,
    pslverr,
    cfg,
    inj,
    fault.fault,
    fault.corrected,
    ctl.start,
    ctl.stop,
    ctl.test_request,
    ctl.wdg_service,
    ctl.irq_clear,
    ctl.fault_clear,
    ctl.irq_enable,
    ctl.hold,
    ctl.init_busy,
    ctl.commit_done,
    ctl.commit_failed,
    ctl.repair_done,
    ctl.inj_arm,
    ctl.inj_kind,
    ctl.inj_target,
    ctl.inj_bit,
    shd_tbl.valid,
    shd_tbl.we,
    shd_tbl.addr,
    shd_tbl.wdata,
    shd_tbl.table_ready,
    gam_tbl.valid,
    gam_tbl.we,
    gam_tbl.addr,
    gam_tbl.wdata,
    gam_tbl.table_ready
  });
  int unsigned path_errors = 0;

  always begin
    @(posedge clk);
    #1 outputs_after_edge = output_bits;
    @(negedge clk);
    #1
    if (output_bits !== outputs_after_edge) begin
      path_errors++;
      if (path_errors < 5) $error("outputs changed between edges at cycle %0d", cycle);
    end
  end

  // Tests
  initial begin
    logic [31:0] data;
    bit error;
    int unsigned waits;
    int unsigned cycles;
    int unsigned start_cycle;
    cfg_t cfg_before;
    int unsigned corrected_mark;
    int unsigned mark;
    int unsigned random_steps;
    int unsigned reads_in_pass;
    int unsigned writes_in_repair;
    int unsigned done_cycle;
    logic [31:0] traffic_saved[4];
    int unsigned slot_size, slot_bayer, slot_ccm, slot_lock, slot_ybase;
    logic [31:0] hdr_words[HDR_WORDS];
    string suite;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_regs: seed %0d", seed);

    // Stop when the RAM wrapper tiles the register sets other than the views above assume
    if (dut.u_file.u_working.MACRO_DEPTH != REG_MACRO_WORDS ||
        dut.u_file.u_working.MACRO_WIDTH != REG_MACRO_W ||
        dut.u_file.u_working.ROWS != REG_MACRO_ROWS ||
        dut.u_file.u_working.COLUMNS != REG_MACRO_COLUMNS) begin
      $fatal(1, "register RAMs tiled as %0d x %0d macros of %0d x %0d", dut.u_file.u_working.ROWS,
             dut.u_file.u_working.COLUMNS, dut.u_file.u_working.MACRO_DEPTH,
             dut.u_file.u_working.MACRO_WIDTH);
    end
    slot_size = slot_of(16'h100);
    slot_bayer = slot_of(16'h104);
    slot_ccm = slot_of(16'h400);
    slot_lock = slot_of(16'h718);
    slot_ybase = slot_of(16'h600);

    // Reset, with an access pending through it
    shd_read_valid = '0;
    gam_read_valid = '0;
    psel = 1'b1;
    penable = 1'b1;
    paddr = ADDR_ID;
    // The outputs are registered, so pready is low from the first reset edge on
    repeat (4) begin
      @(negedge clk);
      check(!pready, "pready high in reset");
    end
    psel = 1'b0;
    penable = 1'b0;
    check(shd_tbl.table_ready == 1'b0, "table ready in reset");

    // Access in the first cycle after reset
    $display("test: access in the first cycle after reset");
    @(negedge clk);
    rst = 1'b0;
    psel = 1'b1;
    penable = 1'b1;
    pwrite = 1'b0;
    paddr = ADDR_ID;
    #0.1 check(!pready, "ID read completed in its first cycle");
    @(negedge clk);
    #0.1 check(!pready, "ID read completed in its second cycle");
    @(negedge clk);
    #0.1 check(pready && !pslverr && prdata == ID_VALUE, "ID read in the first cycle after reset");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    check(ctl.init_busy, "INIT_BUSY not set after reset");

    // Table writes during the hardware pass wait and persist
    $display("test: table writes during the hardware pass");
    start_cycle = cycle;
    apb(1'b1, 16'(GAM_BASE + 4 * 511), 32'h00AB_C123, 4'hF, data, error, waits);
    check(!error, "gamma write during init");
    check(waits > 100, $sformatf("gamma write during init waited only %0d cycles", waits));
    check(!ctl.init_busy, "write completed while INIT_BUSY");
    $display("  hardware pass held the write for %0d cycles", waits);
    write_ok(shd_offset(2, 300), 32'h1234_5678);
    read_expect(16'(GAM_BASE + 4 * 511), 32'h00AB_C123);
    read_expect(shd_offset(2, 300), 32'h1234_5678 & 32'h3FFF_FFFF);
    check(shd_tbl.table_ready && gam_tbl.table_ready, "tables not ready after the hardware pass");
    for (int unsigned word = 0; word < 512; word++) begin
      check(gamma_is(word, gamma_reset(word)), $sformatf("gamma active %0d after reset", word));
    end
    for (int unsigned word = 0; word < SHD_USED_WORDS; word++) begin
      for (int unsigned channel = 0; channel < 4; channel++) begin
        if (shd_active_word(channel, word) != {15'h1000, 15'h1000}) begin
          errors++;
          $error("shading active %0d/%0d after reset", channel, word);
        end
      end
    end

    // Run one suite alone when asked
    if ($value$plusargs("suite=%s", suite)) begin
      case (suite)
        "scrub_laps": scrub_laps_test();
        "inj_range": inj_range_test();
        "table_count": table_count_test();
        "shadow_window": shadow_window_test();
        "requests_meet": requests_meet_test();
        "hdr": hdr_test();
        "tnr": tnr_suite();
        default: $fatal(1, "unknown suite %s", suite);
      endcase
      check(path_errors == 0, $sformatf(
            "%0d cycles with outputs changing between edges", path_errors));
      if (errors != 0) $fatal(1, "tb_regs: %0d checks failed", errors);
      $display("PASS");
      $finish;
    end

    // Wait states
    $display("test: wait states");
    apb(1'b0, ADDR_STATUS, 0, 4'h0, data, error, waits);
    check(waits == 2, $sformatf("direct register read: %0d waits", waits));
    apb(1'b0, 16'h0104, 0, 4'h0, data, error, waits);
    check(waits == 2, $sformatf("configuration register read: %0d waits", waits));
    apb(1'b1, 16'h0104, 32'h0, 4'hF, data, error, waits);
    check(waits == 1, $sformatf("configuration register write: %0d waits", waits));
    apb(1'b1, ADDR_IRQ_ENABLE, 32'h0, 4'hF, data, error, waits);
    check(waits == 1, $sformatf("direct register write: %0d waits", waits));
    apb(1'b0, 16'(GAM_BASE + 4 * 6), 0, 4'h0, data, error, waits);
    check(waits == 2 && data == {8'd0, gamma_reset(6)}, $sformatf(
          "gamma read: %0d waits, %h", waits, data));
    apb(1'b1, 16'(GAM_BASE + 4 * 6), {8'd0, gamma_reset(6)}, 4'hF, data, error, waits);
    check(waits == 1, $sformatf("gamma write: %0d waits", waits));

    // Error responses
    $display("test: PSLVERR cases");
    write_err(16'h003C, 32'h1);
    write_err(16'h0104, 32'h1, 4'b0111);
    write_err(ADDR_ID, 32'h1);
    write_err(ADDR_STATUS, 32'h1);
    write_err(ADDR_FRAME_COUNT, 32'h1);
    write_err(ADDR_CORR_COUNT, 32'h1);
    write_err(shd_offset(0, 545), 32'h1);
    write_err(16'h9000, 32'h1);
    write_err(ADDR_CTRL, 32'h1);
    check(!seen_start, "START passed before a commit");
    write_err(ADDR_TEST_DROPPED, 32'h1);
    write_err(ADDR_CTRL, 32'h8);
    write_err(ADDR_CTRL, 32'h9);
    write_ok(ADDR_CTRL, 32'hA);
    check(test_request_count == 0, "TEST passed before a commit");
    apb(1'b0, 16'h0FFC, 0, 4'h0, data, error, waits);
    check(error && data == 0, "read of an unmapped address");
    read_expect(ADDR_CTRL, 32'h0);
    read_expect(ADDR_WDG_SERVICE, 32'h0);
    read_expect(ADDR_FRAME_COUNT, 32'd7);

    // Masked fields
    $display("test: masks and reset values");
    read_expect(16'h0100, 32'h0010_0040);
    read_expect(16'h0110, 32'h0100_0000);
    read_expect(16'h011C, 32'h0000_0FFF);
    read_expect(16'h0224, 32'h0040_0000);
    write_ok(16'h0104, 32'hFFFF_FFFF);
    read_expect(16'h0104, 32'h3);
    write_ok(16'h0104, 32'h0);
    write_ok(16'h0108, 32'hFFFF_FFFF);
    read_expect(16'h0108, 32'h3);
    write_ok(16'h0108, 32'h0);
    for (int unsigned index = 0; index < 3; index++) begin
      read_expect(16'(16'h0630 + 4 * index), 32'h0);
    end
    read_expect(ADDR_TEST_DROPPED, 32'd11);

    hdr_masks_test();
    tone_masks_test();
    tnr_masks_test();
    read(ADDR_STATUS, data);
    check(data[9:8] == 2'b00, $sformatf("test bits of STATUS %h", data));
    test_pending = 1'b1;
    read(ADDR_STATUS, data);
    check(data[9:8] == 2'b01, $sformatf("TEST_PENDING of STATUS %h", data));
    test_pending = 1'b0;
    test_running = 1'b1;
    read(ADDR_STATUS, data);
    check(data[9:8] == 2'b10, $sformatf("TEST_RUNNING of STATUS %h", data));
    test_running = 1'b0;

    // Commit and grant
    $display("test: commit and grant");
    ready_drops = 1'b0;
    write_ok(16'h0100, 32'h0020_0060);
    write_ok(16'h0104, 32'h1);
    write_ok(16'h0400, 32'h0000_0F00);
    write_ok(16'h0600, 32'h1234_5670);
    write_ok(16'h0604, 32'h0000_0012);
    write_ok(16'h0710, 32'h0000_0400);
    write_ok(16'h0108, 32'h2);
    write_ok(16'h0630, 32'hDEAD_BEEF);
    write_ok(16'h0634, 32'h0123_4567);
    write_ok(16'h0638, 32'h89AB_CDEF);
    read_expect(16'h0634, 32'h0123_4567);
    write_ok(16'(GAM_BASE + 4 * 100), 32'h0055_5AAA);
    write_ok(shd_offset(3, 10), 32'h0ABC_0DEF);
    for (int unsigned index = 0; index < HDR_WORDS; index++) begin
      hdr_words[index] = $urandom & HDR_MASK[index];
      if (index == 0) hdr_words[index] = 32'h3;
      write_ok(hdr_offset(index), hdr_words[index]);
    end
    cfg_before = cfg;
    commit(cycles);
    $display("  commit took %0d cycles", cycles);
    check(cycles <= COMMIT_LIMIT, $sformatf("commit took %0d cycles", cycles));
    check(cfg == cfg_before, "cfg_out changed before the grant");
    check(gamma_is(100, 24'h55_5AAA), "gamma word 100 not applied");
    check(gamma_is(511, 24'hAB_C123), "gamma word 511 not applied");
    check(shd_active_word(3, 10) == 30'h0ABC_0DEF, "shading word 3/10 not applied");
    check(shd_active_word(2, 300) == 30'h1234_5678, "shading word 2/300 not applied");
    read(ADDR_STATUS, data);
    check(data[2] && !data[1] && !data[7], $sformatf("STATUS after commit %h", data));
    pulse_grant();
    check(cfg.geom.width == 12'h060 && cfg.geom.height == 12'h020, "geometry after grant");
    check(cfg.geom.bayer == BAYER_GRBG, "bayer after grant");
    check(cfg.color.ccm[0] == 16'h0F00, "ccm after grant");
    check(cfg.dma.y_base == 40'h12_1234_5670, "y_base after grant");
    check(cfg.safety.pair_mask == 16'h0400, "pair mask after grant");
    check(cfg.ingress.test_pattern == TEST_LFSR, "test pattern after grant");
    check(
        cfg.dma.expect_crc_y == 32'hDEAD_BEEF && cfg.dma.expect_crc_uv == 32'h0123_4567 &&
          cfg.dma.expect_crc_stats == 32'h89AB_CDEF,
        "expected CRCs after grant");
    check(ctl.safety_cfg.pair_mask == 16'h0400, "safety cfg after grant");
    check(cfg.frontend.dec_slope[0] == 16'h0100 && cfg.tone.cmp_slope[3] == 16'h0040,
          "curve resets");
    check(cfg.green.ratio == GRN_RATIO_RESET && cfg.cdiff.t2 == 20'h2000, "demosaic resets");
    check_hdr(hdr_words, "HDR registers after grant");
    check(sets_agree(), "shadow, backup and reserve differ after the grant");

    exposure_count_test(hdr_words);
    tone_test();
    tnr_test();

    // Test frame requests once a commit has completed
    $display("test: test frame request");
    mark = test_request_count;
    write_ok(ADDR_CTRL, 32'h8);
    wait_cycles(2);
    check(test_request_count == mark + 1, "TEST after a commit did not reach the safety manager");
    write_ok(ADDR_CTRL, 32'hA);
    wait_cycles(2);
    check(test_request_count == mark + 1, "TEST with STOP reached the safety manager");

    // Staging writes while a commit is pending or running
    $display("test: writes during a commit");
    commit_allow = 1'b0;
    write_ok(ADDR_CTRL, 32'h4);
    write_err(16'h0104, 32'h2);
    write_err(16'(GAM_BASE + 4 * 7), 32'h2);
    read_expect(16'(GAM_BASE + 4 * 7), {8'd0, gamma_reset(7)});
    wait_cycles(5);
    commit_allow = 1'b1;
    wait_cycles(20);
    apb(1'b0, 16'(GAM_BASE + 4 * 7), 0, 4'h0, data, error, waits);
    check(waits > 2, $sformatf("table read during a commit waited %0d cycles", waits));
    while (dut.busy_q) @(posedge clk);
    pulse_grant();
    tnr_busy_test();

    // Commit cancelled by a working register
    $display("test: commit with a double-bit error in a working register");
    write_ok(16'h0100, 32'h0030_0080);
    write_ok(16'(GAM_BASE + 4 * 200), 32'h0011_1222);
    cfg_before = cfg;
    flip_working(slot_ccm + 1, 39'h3);
    mark_faults();
    commit(cycles, 1'b0);
    $display("  cancelled commit took %0d cycles, and the restore pass after it %0d", cycles,
             restore_cycles);
    check(cycles <= COMMIT_LIMIT, $sformatf("cancelled commit took %0d cycles", cycles));
    check(new_faults() [FLT_ECC_STAGING], "ECC_STAGING not raised");
    check(!new_faults() [FLT_ECC_CONFIG], "ECC_CONFIG raised");
    read(ADDR_STATUS, data);
    check(data[7] && data[2] && !data[1], $sformatf("STATUS after cancel %h", data));
    check(gamma_is(200, gamma_reset(200)), "gamma word 200 changed by a cancelled commit");
    check(gamma_backup(200) [23:0] == gamma_reset(200), "gamma backup not restored");
    pulse_grant();
    check(cfg == cfg_before, "cfg_out changed by a cancelled commit");
    check(sets_agree(), "sets differ after a cancelled commit");
    write_ok(16'h0404, 32'h0);
    commit(cycles);
    pulse_grant();
    check(cfg.geom.width == 12'h080 && gamma_is(200, 24'h11_1222), "commit after rewrite");
    read(ADDR_STATUS, data);
    check(!data[7], "COMMIT_FAILED not cleared");

    // Commit cancelled by a table staging word
    $display("test: commit with a double-bit error in table staging");
    write_ok(16'(GAM_BASE + 4 * 201), 32'h0033_3444);
    write_ok(shd_offset(0, 20), 32'h0222_0333);
    flip_shading(1'b0, 1, 40, 39'h6);
    cfg_before = cfg;
    mark_faults();
    commit(cycles, 1'b0);
    check(new_faults() [FLT_ECC_STAGING], "ECC_STAGING not raised for a table");
    check(gamma_is(201, gamma_reset(201)) && shd_active_word(0, 20) == {15'h1000, 15'h1000},
          "active tables changed by a cancelled commit");
    check(gamma_backup(201) [23:0] == gamma_reset(201), "gamma backup not restored");
    pulse_grant();
    check(cfg == cfg_before, "cfg_out changed by a cancelled table commit");
    write_ok(shd_offset(0, 273 + 40), 32'h0000_1000);
    commit(cycles);
    pulse_grant();
    check(gamma_is(201, 24'h33_3444) && shd_active_word(0, 20) == 30'h0222_0333 && shd_active_word(
          0, 313) == 30'h0000_1000, "tables after rewrite");

    // Backup upsets during the apply pass fall back to staging
    $display("test: backup upsets during the apply pass");
    write_ok(16'h0500, 32'h0000_0202);
    write_ok(16'(GAM_BASE + 4 * 50), 32'h0077_7888);
    mark_faults();
    fork
      commit(cycles);
      begin
        while (!dut.file_apply) @(posedge clk);
        @(posedge clk);
        flip_backup(slot_of(16'h500), 39'h21);
        flip_gamma(1'b1, 50, 32'h41);
      end
    join
    $display("  commit with backup upsets in its apply pass took %0d cycles", cycles);
    check(cycles <= COMMIT_LIMIT, $sformatf("commit with apply fallbacks took %0d cycles", cycles));
    check(new_faults() [FLT_ECC_BACKUP] && !new_faults() [FLT_ECC_STAGING],
          "apply fallback faults");
    check(gamma_is(50, 24'h77_7888), "gamma word 50 not applied from staging");
    pulse_grant();
    check(cfg.stats.zone_w == 8'h02 && cfg.stats.zone_h == 8'h02, "register applied from staging");
    wait_cycles(4 * SHD_WORDS);
    while (ctl.hold) @(posedge clk);
    check(gamma_backup(50) [23:0] == 24'h77_7888, "gamma backup not restored after the apply");
    check(sets_agree(), "register sets differ after the apply fallback");

    // Review case 1: backup upset and a cancelled commit between commit and grant
    $display("test: backup repair and cancelled commit before the grant");
    write_ok(16'h0100, 32'h0040_00A0);
    write_ok(16'h0430, 32'h1);
    commit(cycles);
    flip_backup(slot_size, 39'h5);
    mark_faults();
    wait_cycles(SCRUB_LAP);
    check(new_faults() [FLT_ECC_BACKUP], "backup upset not reported");
    check(back_code(slot_size) == dut.u_file.reserve[slot_size], "backup not repaired");
    write_ok(16'h0100, 32'h0050_00C0);
    flip_working(slot_bayer, 39'h18);
    commit(cycles, 1'b0);
    pulse_grant();
    check(cfg.geom.width == 12'h0A0 && cfg.geom.height == 12'h040 && cfg.color.gamma_enable,
          "grant after a cancelled commit did not take the first committed set");
    check(sets_agree(), "sets differ after case 1");
    write_ok(16'h0104, 32'h1);
    write_ok(16'h0100, 32'h0040_00A0);

    // Scrubbing of single and double-bit errors
    $display("test: scrubbing");
    mark_faults();
    corrected_mark = corrected_count;
    flip_working(10, 39'h1);
    flip_backup(11, 39'h100);
    flip_reserve(12, 39'h4000_0000);
    flip_shadow(13, 39'h40_0000_0000);
    flip_gamma(1'b0, 300, 32'h10);
    flip_gamma(1'b1, 301, 32'h800);
    flip_shading(1'b1, 0, 100, 39'h2);
    flip_working(slot_of(16'h834), 39'h10_0000_0000);
    flip_backup(slot_of(16'h828), 39'h8_0000);
    wait_cycles(2 * SHD_WORDS + SCRUB_LAP + 20);
    check(corrected_count - corrected_mark >= 9, $sformatf(
          "only %0d corrections seen", corrected_count - corrected_mark));
    check(new_faults() == '0, $sformatf("faults %h from single-bit errors", new_faults()));
    check(sets_agree(), "sets differ after single-bit scrub");
    flip_shadow(14, 39'h3);
    flip_reserve(15, 39'h3);
    wait_cycles(SCRUB_LAP);
    check(new_faults() [FLT_ECC_CONFIG] && new_faults() [FLT_ECC_BACKUP],
          "double errors not reported");
    check(sets_agree(), "double errors in shadow and reserve not repaired");

    // Table backup upset restored from the active copy
    $display("test: table backup restore");
    mark_faults();
    flip_gamma(1'b1, 333, 32'h3);
    wait_cycles(2 * SHD_WORDS + 10);
    check(new_faults() [FLT_ECC_BACKUP], "gamma backup double error not reported");
    start_cycle = cycle;
    while (ctl.hold) begin
      @(posedge clk);
      if (cycle - start_cycle > 2000) $fatal(1, "restore never ended");
    end
    check(gamma_backup(333) [23:0] == gam_active[333], "gamma backup not restored from active");
    wait_cycles(2 * SHD_WORDS + 10);

    // Recovery repair
    $display("test: recovery repair");
    flip_shadow(slot_size, 39'h11);
    gam_active[17] = 24'h0;
    shd_active[18][5] = 30'h0;
    @(negedge clk);
    repair = 1'b1;
    @(negedge clk);
    repair = 1'b0;
    start_cycle = cycle;
    while (repair_done_count == 0) begin
      @(posedge clk);
      if (cycle - start_cycle > 2000) $fatal(1, "repair never ended");
    end
    $display("  repair took %0d cycles", cycle - start_cycle);
    check(cycle - start_cycle <= REPAIR_LIMIT, "repair too long");
    check(cfg.geom.width == 12'h0A0, "shadow not repaired");
    check(gam_active[17] == gamma_reset(17) && shd_active[18][5] == {15'h1000, 15'h1000},
          "active tables not repaired");

    // The repair walk shares the working RAM with the host as the scrubber does
    $display("test: recovery repair under back-to-back configuration writes");
    for (int unsigned index = 0; index < 4; index++) begin
      read(16'(16'h0600 + 4 * index), traffic_saved[index]);
    end
    mark = repair_done_count;
    @(negedge clk);
    repair = 1'b1;
    @(negedge clk);
    repair = 1'b0;
    start_cycle = cycle;
    writes_in_repair = 0;
    while (repair_done_count == mark) begin
      scrub_write(SCRUB_REGS, 1'b0, traffic_index(SCRUB_REGS, writes_in_repair, 1000),
                  traffic_value(writes_in_repair), done_cycle);
      writes_in_repair++;
      if (cycle - start_cycle > 2000) $fatal(1, "repair under host writes never ended");
    end
    $display("  repair with %0d host writes took %0d cycles", writes_in_repair,
             cycle - start_cycle);
    check(cycle - start_cycle <= REPAIR_TRAFFIC_LIMIT, $sformatf(
          "repair under host writes took %0d cycles", cycle - start_cycle));
    for (int unsigned index = 0; index < 4; index++) begin
      write_ok(16'(16'h0600 + 4 * index), traffic_saved[index]);
    end

    // Review case 3: lock and a double-bit error in a locked working register
    $display("test: lock");
    write_ok(16'h0718, 32'h1);
    write_ok(16'h0710, 32'h0000_0001);
    commit(cycles);
    pulse_grant();
    read(ADDR_STATUS, data);
    check(data[4], "LOCKED not set");
    write_err(16'h0100, 32'h0010_0040);
    write_err(16'h0718, 32'h0);
    write_err(16'h0710, 32'h0);
    for (int unsigned index = 0; index < 3; index++) begin
      write_err(16'(16'h0630 + 4 * index), 32'h5);
    end
    read_expect(16'h0638, 32'h89AB_CDEF);
    for (int unsigned index = TONE_EXPECT_INDEX; index < TONE_WORDS; index++) begin
      read(tone_offset(index), data);
      write_err(tone_offset(index), ~data);
      read_expect(tone_offset(index), data);
    end
    write_ok(16'h0900, 32'h0000_0001);
    read_expect(16'h0900, 32'h0000_0001);
    write_err(16'h0800, 32'h1);
    read_expect(16'h0800, 32'h3);
    write_ok(16'h0804, 32'h0123_0456);
    read_expect(16'h0804, 32'h0123_0456);
    for (int unsigned index = 0; index < TNR_MAP_WORDS; index++) begin
      read(tnr_map_offset(index), data);
      write_ok(tnr_map_offset(index), data ^ 32'h0000_0010);
      write_ok(tnr_map_offset(index), data);
    end
    write_ok(16'h0104, 32'h2);
    mark_faults();
    flip_working(slot_size, 39'h30);
    flip_working(slot_of(16'h800), 39'h60_0000_0000);
    wait_cycles(SCRUB_LAP);
    check(new_faults() [FLT_ECC_STAGING], "locked working upset not reported");
    read_expect(16'h0100, 32'h0040_00A0);
    read_expect(16'h0800, 32'h3);
    mark_faults();
    wait_cycles(2 * SCRUB_LAP);
    check(new_faults() == '0, "locked working upset reported again after its repair");
    flip_working(slot_lock, 39'h9);
    commit(cycles);
    $display("  commit with a locked working upset took %0d cycles", cycles);
    check(cycles <= COMMIT_LIMIT, $sformatf("commit with a locked upset took %0d cycles", cycles));
    pulse_grant();
    check(cfg.geom.bayer == BAYER_GBRG && cfg.safety.lock, "commit with a locked upset");
    read_expect(16'h0718, 32'h1);

    // Injection of a double flip into the next working write
    $display("test: injected double flip");
    write_ok(ADDR_INJ_CTRL, {8'd0, 8'd3, 8'd0, 5'd0, 2'd1, 1'b1});
    write_ok(16'h0108, 32'h1);
    read(ADDR_INJ_CTRL, data);
    check(!data[0], "ARM not cleared");
    commit(cycles, 1'b0);
    write_ok(16'h0108, 32'h1);
    commit(cycles);

    // Injection requests fanned out to the units
    $display("test: injection into the pixel units");
    write_ok(ADDR_INJ_CTRL, {8'd0, 8'd7, 8'(INJ_GREEN_ROW), 5'd0, 2'd0, 1'b1});
    @(negedge clk);
    check(!inj.arm, "inj.arm high in the cycle after the INJ_CTRL write");
    @(negedge clk);
    check(inj.arm && !inj.double_flip && inj.target == 8'(INJ_GREEN_ROW) && inj.bit_index == 8'd7,
          "single flip request to the units");
    check(!ctl.inj_arm, "unit flip passed to the safety manager");
    write_ok(16'h0108, 32'h1);
    read(ADDR_INJ_CTRL, data);
    check(data[0] && inj.arm, "unit flip taken by a working write");
    read_expect(16'h0108, 32'h1);
    @(negedge clk);
    check(inj.arm, "ARM cleared before inj_done");
    inj_done = 1'b1;
    @(negedge clk);
    inj_done = 1'b0;
    check(!inj.arm, "ARM still set in the cycle after inj_done");
    read_expect(ADDR_INJ_CTRL, {8'd0, 8'd7, 8'(INJ_GREEN_ROW), 5'd0, 2'd0, 1'b0});
    write_ok(ADDR_INJ_CTRL, {8'd0, 8'd18, 8'(INJ_DMA_STATS), 5'd0, 2'd1, 1'b1});
    @(negedge clk);
    check(!inj.arm, "inj.arm high in the cycle after the INJ_CTRL write");
    @(negedge clk);
    check(inj.arm && inj.double_flip && inj.target == 8'(INJ_DMA_STATS) && inj.bit_index == 8'd18,
          "double flip request to the units");
    @(negedge clk);
    inj_done = 1'b1;
    @(negedge clk);
    inj_done = 1'b0;
    read_expect(ADDR_INJ_CTRL, {8'd0, 8'd18, 8'(INJ_DMA_STATS), 5'd0, 2'd1, 1'b0});
    write_ok(ADDR_INJ_CTRL, {8'd0, 8'd3, 8'd15, 5'd0, 2'd0, 1'b1});
    wait_cycles(20);
    read(ADDR_INJ_CTRL, data);
    check(data[0] && inj.arm, "ARM of an unlisted target cleared");
    write_ok(ADDR_INJ_CTRL, {8'd0, 8'd3, 8'(INJ_ELASTIC), 5'd0, 2'd2, 1'b1});
    @(negedge clk);
    check(!inj.arm && ctl.inj_arm, "counter upset sent to the units");
    @(negedge clk);
    inj_done = 1'b1;
    @(negedge clk);
    inj_done = 1'b0;
    read(ADDR_INJ_CTRL, data);
    check(data[0], "unit inj_done cleared a counter upset");
    write_ok(ADDR_INJ_CTRL, {8'd0, 8'd3, 8'(INJ_GAM_STAGING), 5'd0, 2'd0, 1'b1});
    @(negedge clk);
    check(!inj.arm && !ctl.inj_arm, "gamma staging flip sent out of the register block");
    write_ok(ADDR_INJ_CTRL, 32'h0);
    @(negedge clk);
    check(!inj.arm, "ARM not cleared by a rewrite");

    // An INJ_CTRL write in the cycle of an applied flip is stored, and the
    // unit applies the new request at its next write
    $display("test: INJ_CTRL write in the cycle of inj_done");
    begin
      int unsigned flips;
      write_ok(ADDR_INJ_CTRL, {8'd0, 8'd4, 8'(INJ_GREEN_ROW), 5'd0, 2'd0, 1'b1});
      wait_cycles(3);
      fork
        write_ok(ADDR_INJ_CTRL, {8'd0, 8'd9, 8'(INJ_GREEN_ROW), 5'd0, 2'd1, 1'b1});
        begin
          // Write into the unit in the completing cycle of the APB write
          @(negedge clk);
          @(negedge clk);
          @(negedge clk);
          check(inj.arm && penable, "no armed request in the completing cycle");
          unit_write = 1'b1;
          #0.1;
          check(unit_done && unit_mask == 40'h10, "first flip not applied in the completing cycle");
          @(negedge clk);
          unit_write = 1'b0;
        end
      join
      @(negedge clk);
      read(ADDR_INJ_CTRL, data);
      check(data == {8'd0, 8'd9, 8'(INJ_GREEN_ROW), 5'd0, 2'd1, 1'b1},
            "INJ_CTRL write lost against inj_done");

      // Write into the unit until the flip is taken
      flips = 0;
      for (int attempt = 0; attempt < 4; attempt++) begin
        @(negedge clk);
        unit_write = 1'b1;
        #0.1;
        if (unit_done) begin
          flips++;
          check(unit_mask == 40'h600, "second flip has the wrong bits");
        end
        @(negedge clk);
        unit_write = 1'b0;
      end
      check(flips == 1, $sformatf("%0d flips of the second request, expected 1", flips));
      read(ADDR_INJ_CTRL, data);
      check(!data[0], "ARM still set after the second flip");

      // The arm falls for a cycle after every INJ_CTRL write
      write_ok(ADDR_INJ_CTRL, {8'd0, 8'd2, 8'(INJ_GREEN_ROW), 5'd0, 2'd0, 1'b1});
      wait_cycles(2);
      check(inj.arm, "request not armed");
      write_ok(ADDR_INJ_CTRL, {8'd0, 8'd3, 8'(INJ_GREEN_ROW), 5'd0, 2'd0, 1'b1});
      @(negedge clk);
      check(!inj.arm, "arm kept across a rewrite of INJ_CTRL");
      @(negedge clk);
      check(inj.arm && inj.bit_index == 8'd3, "rewritten request not armed");
      write_ok(ADDR_INJ_CTRL, 32'h0);
    end

    // Host writes that meet the scrubber on one working word: in the cycle of
    // its read, while the read word is decoded, and in its write-back cycle
    $display("test: host write against a scrub step on the same word");
    for (int unsigned offset = 0; offset < 3; offset++) begin
      logic [31:0] value;
      logic [1:0] expect_step;
      int unsigned expect_slot;
      value = 32'h1357_0000 + 32'(offset << 4);
      mark_faults();
      corrected_mark = corrected_count;
      flip_working(slot_ybase, 39'h1 << (offset + 2));
      // The scrubber reads a slot in the write-back step of the slot before
      case (offset)
        0: begin
          wait_file(FILE_IDLE, STEP_WRITE, slot_ybase - 2);
          expect_step = STEP_WRITE;
          expect_slot = slot_ybase - 1;
        end
        1: begin
          wait_file(FILE_IDLE, STEP_DECODE, slot_ybase - 1);
          expect_step = STEP_DECODE;
          expect_slot = slot_ybase;
        end
        default: begin
          wait_file(FILE_IDLE, STEP_WRITE, slot_ybase - 1);
          expect_step = STEP_WRITE;
          expect_slot = slot_ybase;
        end
      endcase
      fork
        write_ok(16'h0600, value);
        watch_access();
      join
      check(access_slot == expect_slot && access_step == expect_step, $sformatf(
            "write met the scrubber at slot %0d, step %0d", access_slot, access_step));
      read_expect(16'h0600, value);
      wait_cycles(SCRUB_LAP);
      read_expect(16'h0600, value);
      check(corrected_count == corrected_mark, $sformatf(
            "%0d corrections counted for an overwritten word", corrected_count - corrected_mark));
      check(new_faults() == '0, $sformatf(
            "faults %h after a write against the scrubber", new_faults()));
    end
    write_ok(16'h0600, 32'h1234_5670);

    // Host accesses in the cycle in which the stage pass reads a word
    $display("test: host accesses against the stage pass");
    reads_in_pass = 0;
    write_ok(16'h0104, 32'h3);
    write_ok(16'h0600, 32'h2468_ACE0);
    write_ok(16'h0608, 32'h1111_2220);
    mark_faults();
    fork
      commit(cycles);
      begin
        wait_pass_read(slot_ybase - 2);
        fork
          write_err(16'h0600, 32'hFFFF_FFF0);
          watch_access();
        join
        check(access_read_slot == slot_ybase, $sformatf(
              "write met the stage pass reading slot %0d", access_read_slot));
        wait_pass_read(slot_ybase + 3);
        fork
          read_expect(16'h0608, 32'h1111_2220);
          watch_access();
        join
        check(access_read_slot == slot_ybase + 5, $sformatf(
              "read met the stage pass reading slot %0d", access_read_slot));

        // Read in every fifth cycle, so that every read meets a read of the pass
        while (dut.u_file.mode_q == FILE_STAGE) begin
          read(16'h0608, data);
          reads_in_pass++;
        end
        read_expect(16'h0600, 32'h2468_ACE0);
      end
    join
    $display("  commit with %0d host reads in its stage pass took %0d cycles", reads_in_pass + 3,
             cycles);
    check(cycles <= COMMIT_LIMIT, $sformatf("commit with host reads took %0d cycles", cycles));
    pulse_grant();
    check(
        cfg.dma.y_base[31:0] == 32'h2468_ACE0 && cfg.dma.uv_base[31:0] == 32'h1111_2220 &&
          cfg.geom.bayer == BAYER_BGGR,
        "set committed against host accesses");
    check(new_faults() == '0, "faults from host accesses during the stage pass");
    check(sets_agree(), "sets differ after host accesses during the stage pass");

    // Reads back to back take the working RAM in every fourth cycle of the stage
    // pass, in each of the four phases against the pass
    $display("test: back-to-back host reads through the stage pass");
    for (int unsigned delay = 0; delay < 4; delay++) begin
      write_ok(16'h0104, 32'(delay));
      fork
        commit(cycles);
        reads_through_pass(FILE_STAGE, 16'h0608, 32'h1111_2220, delay, reads_in_pass);
      join
      $display("  reads from cycle %0d of the stage pass: %0d reads, commit took %0d cycles",
               delay, reads_in_pass, cycles);
      check(cycles <= COMMIT_LIMIT, $sformatf(
            "commit with back-to-back host reads took %0d cycles", cycles));
      pulse_grant();
      check(cfg.geom.bayer == bayer_e'(delay) && sets_agree(),
            "set committed against back-to-back reads");
    end

    frame_end_commit_test();

    // A corrected working word written back by the stage pass in the cycle of
    // a host read: the pass waits for the port and reads the next slot again
    $display("test: stage pass write-back against a host read");
    write_ok(16'h0628, 32'h3);
    wait_file(FILE_IDLE, STEP_WRITE, slot_of(16'h628));
    flip_working(slot_of(16'h628), 39'h100);
    mark_faults();
    corrected_mark = corrected_count;
    fork
      commit(cycles);
      begin
        wait_pass_read(slot_of(16'h628));
        fork
          read_expect(16'h0608, 32'h1111_2220);
          watch_access();
        join
        check(access_slot == slot_of(16'h628) && access_squash, $sformatf(
              "read met the stage pass writing slot %0d", access_slot));
      end
    join
    check(corrected_count - corrected_mark == 1, $sformatf(
          "%0d corrections counted for one word", corrected_count - corrected_mark));
    pulse_grant();
    check(cfg.dma.format == FMT_P010 && cfg.dma.stats_enable, "DMA_CTRL after the write-back");
    check(sets_agree(), "sets differ after the stage pass write-back");
    wait_cycles(SCRUB_LAP);
    check(corrected_count - corrected_mark == 1 && new_faults() == '0,
          "working word not clean after the stage pass write-back");

    // Double-bit errors in working and backup words during each pass
    $display("test: double-bit errors during the stage pass");
    write_ok(16'h0500, 32'h0000_0303);
    mark_faults();
    fork
      commit(cycles);
      begin
        wait (dut.u_file.mode_q == FILE_STAGE);
        @(negedge clk);
        flip_backup(120, 39'h3);
      end
    join
    check(new_faults() == '0, $sformatf(
          "faults %h from a backup word the stage pass rewrites", new_faults()));
    pulse_grant();
    check(sets_agree(), "backup word not rewritten by the stage pass");

    $display("test: double-bit errors during the apply pass");
    write_ok(16'h0500, 32'h0000_0404);
    mark_faults();
    fork
      commit(cycles);
      begin
        wait (dut.u_file.mode_q == FILE_APPLY);
        @(negedge clk);
        flip_working(slot_of(16'h504), 39'h3);
      end
    join
    check(new_faults() == '0, "faults from a working word that the apply pass does not use");
    pulse_grant();
    check(cfg.stats.zone_w == 8'h04 && cfg.stats.clip_level == 14'h3FFF,
          "set committed with a working upset during the apply pass");
    wait_cycles(SCRUB_LAP);
    check(new_faults() [FLT_ECC_STAGING], "working upset after the apply pass not reported");
    write_ok(16'h0504, 32'h0000_3FFF);

    $display("test: double-bit errors during the restore walk");
    write_ok(16'h0500, 32'h0000_0505);
    flip_working(slot_of(16'h500), 39'h6);
    cfg_before = cfg;
    mark_faults();
    fork
      commit(cycles, 1'b0);
      begin
        wait (dut.u_file.mode_q == FILE_RESTORE);
        @(negedge clk);
        flip_backup(120, 39'h3);
        flip_working(slot_of(16'h620), 39'h3);
      end
    join
    check(new_faults() [FLT_ECC_STAGING] && !new_faults() [FLT_ECC_BACKUP],
          "faults of the cancelled commit");
    check(sets_agree(), "backup word not rewritten by the restore walk");
    pulse_grant();
    check(cfg == cfg_before, "cfg_out changed by a commit cancelled with upsets");
    mark_faults();
    wait_cycles(SCRUB_LAP);
    check(new_faults() [FLT_ECC_STAGING], "working upset during the restore walk not reported");
    write_ok(16'h0500, 32'h0000_0404);
    write_ok(16'h0620, 32'h0);

    $display("test: double-bit error in a working word found by the scrubber");
    mark_faults();
    flip_working(20, 39'h41);
    wait_cycles(SCRUB_LAP);
    check(new_faults() [FLT_ECC_STAGING] && !new_faults() [FLT_ECC_BACKUP],
          "working upset not reported by the scrubber");
    mark_faults();
    wait_cycles(SCRUB_LAP);
    check(new_faults() [FLT_ECC_STAGING], "working upset not reported again");
    write_ok(slot_offset(20), 32'h0000_0FFF);
    wait_cycles(4);
    mark_faults();
    wait_cycles(SCRUB_LAP);
    check(new_faults() == '0, "working upset reported after its rewrite");

    // BIT of an armed flip at the last accepted value and one past it
    $display("test: INJ_CTRL bit range");
    for (int unsigned target = 0; target < INJ_TARGETS; target++) begin
      for (int unsigned kind = 0; kind < 2; kind++) begin
        logic [31:0] request;
        int unsigned last;
        last = INJ_WIDTHS[target] - 1 - kind;
        request = {8'(last), 8'(target), 5'd0, 2'(kind), 1'b1};
        write_ok(ADDR_INJ_CTRL, request);
        read_expect(ADDR_INJ_CTRL, request);
        write_ok(ADDR_INJ_CTRL, 32'h0);
        write_err(ADDR_INJ_CTRL, {8'(last + 1), 8'(target), 5'd0, 2'(kind), 1'b1});
        read_expect(ADDR_INJ_CTRL, 32'h0);
      end
    end
    write_ok(ADDR_INJ_CTRL, {8'd255, 8'(INJ_TARGETS), 5'd0, 2'd1, 1'b1});
    write_ok(ADDR_INJ_CTRL, {8'd31, 8'd0, 5'd0, 2'd2, 1'b1});
    write_ok(ADDR_INJ_CTRL, 32'h0);
    write_err(ADDR_INJ_CTRL, {8'd32, 8'd0, 5'd0, 2'd2, 1'b1});
    for (int unsigned target = 4; target < 10; target++) begin
      write_ok(ADDR_INJ_CTRL, {8'd11, 8'(target), 5'd0, 2'd2, 1'b1});
      write_ok(ADDR_INJ_CTRL, 32'h0);
      write_err(ADDR_INJ_CTRL, {8'd12, 8'(target), 5'd0, 2'd2, 1'b1});
    end
    write_ok(ADDR_INJ_CTRL, {8'd255, 8'd0, 5'd0, 2'd3, 1'b1});
    write_ok(ADDR_INJ_CTRL, 32'h0);

    // The flips at the last bit land on exactly those bits of the working word
    for (int unsigned kind = 0; kind < 2; kind++) begin
      logic [REG_CODE_W-1:0] mask;
      mask = (kind == 0) ? (39'h1 << 38) : (39'h3 << 37);
      mark_faults();
      write_ok(ADDR_INJ_CTRL, {8'(38 - kind), 8'(INJ_WORKING), 5'd0, 2'(kind), 1'b1});
      wait_file(FILE_IDLE, STEP_WRITE, slot_of(16'h108));
      write_ok(16'h0108, 32'h1);
      flip_working(slot_of(16'h108), mask);
      read(ADDR_INJ_CTRL, data);
      check(!data[0], "ARM of a last-bit flip not cleared");
      read_expect(16'h0108, 32'h1);
      wait_cycles(SCRUB_LAP);
      check(new_faults() == '0, $sformatf("flip of kind %0d at the last bit went elsewhere", kind));
    end

    // Random traffic against a model of staging, committed and shadow sets
    if ($value$plusargs("random=%d", random_steps)) begin
      logic [REG_W-1:0] model_work[CFG_WORDS];
      logic [REG_W-1:0] model_commit[CFG_WORDS];
      logic [REG_W-1:0] model_shadow[CFG_WORDS];
      logic [23:0] model_gamma[512];
      logic [23:0] model_gamma_commit[512];
      $display("test: %0d random steps", random_steps);
      while (ctl.hold) @(posedge clk);
      pulse_grant();
      for (int unsigned slot = 0; slot < CFG_WORDS; slot++) begin
        read(slot_offset(slot), model_work[slot]);
        model_commit[slot] = model_work[slot];
        model_shadow[slot] = dut.shadow[slot];
      end
      for (int unsigned word = 0; word < 512; word++) begin
        model_gamma_commit[word] = gam_active[word];
      end
      for (int unsigned word = 0; word < 512; word++) begin
        read(16'(GAM_BASE + 4 * word), data);
        model_gamma[word] = data[23:0];
      end
      for (int unsigned step = 0; step < random_steps; step++) begin
        int unsigned choice, slot, word;
        choice = $urandom % 16;
        slot   = $urandom % CFG_WORDS;
        word   = $urandom % 512;
        data   = $urandom;
        if (choice < 6) begin
          if (slot_lockable(slot) && dut.locked_q) begin
            write_err(slot_offset(slot), data);
          end else begin
            write_ok(slot_offset(slot), data);
            model_work[slot] = data & slot_mask(slot);
          end
        end else if (choice < 9) begin
          read_expect(slot_offset(slot), model_work[slot]);
        end else if (choice < 11) begin
          write_ok(16'(GAM_BASE + 4 * word), data);
          model_gamma[word] = data[23:0];
        end else if (choice < 12) begin
          read_expect(16'(GAM_BASE + 4 * word), {8'd0, model_gamma[word]});
        end else if (choice < 14) begin
          commit(cycles);
          for (int unsigned index = 0; index < CFG_WORDS; index++) begin
            model_commit[index] = model_work[index];
          end
          for (int unsigned index = 0; index < 512; index++) begin
            check(gam_active[index] == model_gamma[index], $sformatf("gamma %0d after commit", index
                  ));
          end
        end else begin
          pulse_grant();
          for (int unsigned index = 0; index < CFG_WORDS; index++) begin
            model_shadow[index] = model_commit[index];
          end
        end
        for (int unsigned index = 0; index < CFG_WORDS; index++) begin
          if (dut.shadow[index] != model_shadow[index]) begin
            errors++;
            $error("shadow slot %0d is %h, expected %h", index, dut.shadow[index],
                   model_shadow[index]);
          end
        end
        if (step % 100 == 99) $display("  %0d random steps done", step + 1);
      end
    end

    // Reset in the middle of a commit
    $display("test: reset during a commit");
    write_ok(ADDR_CTRL, 32'h4);
    wait_cycles(50);
    @(negedge clk);
    rst = 1'b1;
    wait_cycles(3);
    @(negedge clk);
    rst = 1'b0;
    read_expect(16'h0100, 32'h0010_0040);
    read(ADDR_STATUS, data);
    check(data[3] && !data[2] && !data[4], $sformatf("STATUS after reset %h", data));
    while (ctl.init_busy) @(posedge clk);
    check(gamma_is(200, gamma_reset(200)), "gamma not reset");

    // A configuration write in the first cycle of the hardware pass waits for
    // the register RAMs and persists; a direct read is served at once
    $display("test: access in the first cycle of the hardware pass");
    @(negedge clk);
    rst = 1'b1;
    psel = 1'b1;
    pwrite = 1'b1;
    paddr = 16'h0104;
    pwdata = 32'h2;
    pstrb = 4'hF;
    wait_cycles(3);
    @(negedge clk);
    rst = 1'b0;
    penable = 1'b1;
    waits = 0;
    #0.1;
    while (!pready) begin
      @(negedge clk);
      #0.1;
      waits++;
    end
    check(!pslverr, "write in the first cycle of the hardware pass failed");
    check(waits >= CFG_WORDS && waits <= INIT_LIMIT, $sformatf(
          "write in the first cycle of the hardware pass waited %0d cycles", waits));
    $display("  the register RAMs held the write for %0d cycles", waits);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    apb(1'b0, ADDR_ID, 0, 4'h0, data, error, waits);
    check(waits == 2 && data == ID_VALUE && ctl.init_busy, "direct read during the hardware pass");
    read_expect(16'h0104, 32'h2);
    read_expect(16'h0108, 32'h0);
    while (ctl.init_busy) @(posedge clk);
    read_expect(16'h0104, 32'h2);
    check(path_errors == 0, $sformatf("%0d cycles with outputs changing between edges", path_errors
          ));

    if (errors != 0) $fatal(1, "tb_regs: %0d checks failed", errors);
    $display("PASS");
    $finish;
  end

endmodule
