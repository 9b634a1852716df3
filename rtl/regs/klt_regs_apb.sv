// Register block APB slave and direct registers

module klt_regs_apb
  import klt_pkg::*;
  import klt_regs_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst,
    // APB4 slave
    input  logic                      psel,
    input  logic                      penable,
    input  logic                      pwrite,
    input  logic     [APB_ADDR_W-1:0] paddr,
    input  logic     [          31:0] pwdata,
    input  logic     [           3:0] pstrb,
    input  logic     [           2:0] pprot,
    output logic     [          31:0] prdata,
    output logic                      pready,
    output logic                      pslverr,
    // Commit state
    input  logic                      busy,
    input  logic                      committed,
    input  logic                      commit_failed,
    input  logic                      locked,
    input  logic                      init_busy,
    input  logic                      table_busy,
    output logic                      commit_request,
    // Configuration words
    output logic                      file_we,
    output logic     [    SLOT_W-1:0] file_slot,
    output logic     [     REG_W-1:0] file_wdata,
    output logic     [REG_CODE_W-1:0] file_flip,
    input  logic     [     REG_W-1:0] file_rdata,
    // Table words
    output logic                      shd_req,
    output logic     [SHD_BANK_W-1:0] shd_bank,
    output logic     [SHD_WORD_W-1:0] shd_addr,
    output logic     [SHD_CODE_W-1:0] shd_flip,
    input  logic     [SHD_DATA_W-1:0] shd_rdata,
    output logic                      gam_req,
    output logic     [GAM_BANK_W-1:0] gam_bank,
    output logic     [GAM_WORD_W-1:0] gam_addr,
    output logic     [GAM_CODE_W-1:0] gam_flip,
    input  logic     [GAM_DATA_W-1:0] gam_rdata,
    // Host requests to the safety manager
    output logic                      start,
    output logic                      stop,
    output logic                      test_request,
    output logic                      wdg_service,
    output logic     [           4:0] irq_clear,
    output logic     [   FAULT_W-1:0] fault_clear,
    output logic     [           4:0] irq_enable,
    // Status kept by the safety manager
    input  logic                      running,
    input  logic                      recovering,
    input  logic                      frame_active,
    input  logic     [          31:0] frame_count,
    input  logic     [          31:0] corr_count,
    input  logic     [           4:0] irq_status,
    input  logic     [   FAULT_W-1:0] fault_status,
    input  logic                      test_pending,
    input  logic                      test_running,
    input  logic     [          31:0] test_dropped,
    // Fault injection
    output logic                      safety_inj_arm,
    output logic     [           1:0] safety_inj_kind,
    output logic     [           7:0] safety_inj_target,
    output logic     [           7:0] safety_inj_bit,
    input  logic                      safety_inj_done,
    output inj_req_t                  inj,
    input  logic                      inj_done
);

  typedef enum logic [2:0] {
    KIND_NONE,
    KIND_DIRECT,
    KIND_CONFIG,
    KIND_SHADING,
    KIND_GAMMA
  } access_e;

  localparam logic [1:0] INJ_SINGLE = 2'd0;
  localparam logic [1:0] INJ_DOUBLE = 2'd1;

  // Direct registers
  logic [4:0] irq_enable_q;
  logic inj_arm_q;
  logic inj_written_q;
  logic [1:0] inj_kind_q;
  logic [7:0] inj_target_q;
  logic [7:0] inj_bit_q;

  // Address decode
  logic access;
  logic [APB_ADDR_W-1:0] offset;
  access_e kind;
  logic [CFG_WORDS-1:0] slot_hit;
  logic [SLOT_W-1:0] slot;
  logic [1:0] shd_channel_sel;
  logic [11:0] shd_index;
  logic [9:0] shd_word;
  logic [8:0] gam_word;
  logic [REG_W-1:0] slot_mask_hit;
  logic lockable_hit;
  logic ro_write;

  // Registered decode
  logic [APB_ADDR_W-1:0] offset_q;
  access_e kind_q;
  logic [SLOT_W-1:0] slot_q;
  logic [REG_W-1:0] slot_mask_q;
  logic lockable_q;
  logic ro_write_q;
  logic [SHD_BANK_W-1:0] shd_bank_q;
  logic [SHD_WORD_W-1:0] shd_addr_q;
  logic [GAM_BANK_W-1:0] gam_bank_q;
  logic [GAM_WORD_W-1:0] gam_addr_q;

  // Access phase
  logic table_access;
  logic [1:0] table_phase_q;
  logic [31:0] table_rdata_q;
  logic error;
  logic strobe_error, direct_error, config_error, table_error;
  logic ctrl_early;
  logic table_start;
  logic wait_state;
  logic accept;
  logic [31:0] direct_rdata;
  logic read_done;
  logic direct_write;
  logic ctrl_write;
  logic unused_inputs;

  // Injection
  logic regs_inj;
  logic regs_inj_done;
  logic unit_inj;
  logic [REG_CODE_W-1:0] inj_mask;

  // Decode the address
  assign access = psel && penable;
  assign offset = {paddr[APB_ADDR_W-1:2], 2'b00};

  // Encode the slot, its mask and its lock flag from the hits, which are
  // one-hot because the slot offsets differ, so OR trees replace a priority
  // chain and a second compare on the slot number
  always_comb begin
    slot = '0;
    slot_mask_hit = '0;
    lockable_hit = 1'b0;
    for (int unsigned index = 0; index < CFG_WORDS; index++) begin
      slot_hit[index] = offset == slot_offset(index);
      slot |= slot_hit[index] ? SLOT_W'(index) : '0;
      slot_mask_hit |= slot_hit[index] ? slot_mask(index) : '0;
      lockable_hit |= slot_hit[index] && slot_lockable(index);
    end
  end

  // Split shading offsets into channel and word without a divide
  assign shd_index = 12'((offset - SHD_BASE) >> 2);
  always_comb begin
    if (shd_index >= 12'(3 * SHD_CHANNEL_WORDS)) begin
      shd_channel_sel = 2'd3;
      shd_word = 10'(shd_index - 12'(3 * SHD_CHANNEL_WORDS));
    end else if (shd_index >= 12'(2 * SHD_CHANNEL_WORDS)) begin
      shd_channel_sel = 2'd2;
      shd_word = 10'(shd_index - 12'(2 * SHD_CHANNEL_WORDS));
    end else if (shd_index >= 12'(SHD_CHANNEL_WORDS)) begin
      shd_channel_sel = 2'd1;
      shd_word = 10'(shd_index - 12'(SHD_CHANNEL_WORDS));
    end else begin
      shd_channel_sel = 2'd0;
      shd_word = 10'(shd_index);
    end
  end

  assign gam_word = 9'((offset - GAM_BASE) >> 2);

  always_comb begin
    kind = KIND_NONE;
    case (offset)
      ADDR_ID, ADDR_CTRL, ADDR_STATUS, ADDR_FRAME_COUNT, ADDR_CORR_COUNT, ADDR_IRQ_STATUS,
          ADDR_IRQ_ENABLE, ADDR_FAULT_STATUS, ADDR_TEST_DROPPED, ADDR_WDG_SERVICE, ADDR_INJ_CTRL:
      kind = KIND_DIRECT;
      default: begin
        if (|slot_hit) begin
          kind = KIND_CONFIG;
        end else if (offset >= SHD_BASE && offset < SHD_BASE + 16'(4 * 4 * SHD_CHANNEL_WORDS) &&
                     shd_word < 10'(SHD_USED_WORDS)) begin
          kind = KIND_SHADING;
        end else if (offset >= GAM_BASE && offset < GAM_BASE + 16'(4 * GAM_WORDS)) begin
          kind = KIND_GAMMA;
        end
      end
    endcase
  end

  assign ro_write = offset == ADDR_ID || offset == ADDR_STATUS || offset == ADDR_FRAME_COUNT ||
      offset == ADDR_CORR_COUNT || offset == ADDR_TEST_DROPPED;

  // Register the decode for the access phase. APB holds paddr from the setup
  // phase to the end of the access, so the decode of the previous cycle is
  // always that of the current access, also for one held through reset.
  always_ff @(posedge clk) begin
    offset_q <= offset;
    kind_q <= kind;
    slot_q <= slot;
    slot_mask_q <= slot_mask_hit;
    lockable_q <= lockable_hit;
    ro_write_q <= ro_write;
    shd_bank_q <= {shd_channel_sel, shd_word >= 10'(SHD_BANK_WORDS)};
    shd_addr_q <= SHD_WORD_W'((shd_word >= 10'(SHD_BANK_WORDS)) ?
                              shd_word - 10'(SHD_BANK_WORDS) : shd_word);
    gam_bank_q <= gam_word[GAM_BANK_W-1:0];
    gam_addr_q <= GAM_WORD_W'(gam_word >> GAM_BANK_W);
  end

  // Check the access
  assign table_access = kind_q == KIND_SHADING || kind_q == KIND_GAMMA;

  // Check writes by kind, so the checks on pwdata stay off the write enables
  // of the register sets and the tables
  assign strobe_error = pwrite && pstrb != 4'hF;
  assign ctrl_early = !committed && !pwdata[CTRL_STOP] && (pwdata[CTRL_START] || pwdata[CTRL_TEST]);
  assign direct_error = pwrite && (ro_write_q || (offset_q == ADDR_CTRL && ctrl_early));
  assign config_error = pwrite && (busy || (locked && lockable_q));
  assign table_error = pwrite && busy;

  always_comb begin
    case (kind_q)
      KIND_DIRECT: error = strobe_error || direct_error;
      KIND_CONFIG: error = strobe_error || config_error;
      KIND_SHADING, KIND_GAMMA: error = strobe_error || table_error;
      default: error = 1'b1;
    endcase
  end

  // Hold table accesses and early control writes
  always_comb begin
    wait_state = 1'b0;
    if (table_access && !error) begin
      if (table_phase_q == 2'd0) begin
        wait_state = 1'b1;
      end else if (table_phase_q == 2'd1 && !pwrite) begin
        wait_state = 1'b1;
      end
    end
    if (kind_q == KIND_DIRECT && offset_q == ADDR_CTRL && pwrite && !error &&
        (pwdata[CTRL_START] || pwdata[CTRL_COMMIT]) && init_busy) begin
      wait_state = 1'b1;
    end
  end

  // Ignore pprot and the byte offset
  assign unused_inputs = ^{paddr[1:0], pprot};

  // Accept nothing in reset
  assign accept = access && !wait_state && !rst;
  assign pready = accept;
  assign pslverr = accept && error;

  // Step a table access
  assign table_start = access && !strobe_error && !table_error && table_phase_q == 2'd0 &&
      !table_busy;
  assign shd_req = table_start && kind_q == KIND_SHADING;
  assign gam_req = table_start && kind_q == KIND_GAMMA;
  assign shd_bank = shd_bank_q;
  assign shd_addr = shd_addr_q;
  assign gam_bank = gam_bank_q;
  assign gam_addr = gam_addr_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      table_phase_q <= 2'd0;
      table_rdata_q <= '0;
    end else begin
      if (accept) begin
        table_phase_q <= 2'd0;
      end else if (shd_req || gam_req) begin
        table_phase_q <= 2'd1;
      end else if (table_phase_q == 2'd1) begin
        table_phase_q <= 2'd2;
        table_rdata_q <= (kind_q == KIND_SHADING) ? 32'(shd_rdata) : 32'(gam_rdata);
      end
    end
  end

  // Read data
  always_comb begin
    direct_rdata = '0;
    case (offset_q)
      ADDR_ID: direct_rdata = ID_VALUE;
      ADDR_STATUS:
      direct_rdata = {
        22'd0,
        test_running,
        test_pending,
        commit_failed,
        frame_active,
        recovering,
        locked,
        init_busy,
        committed,
        busy,
        running
      };
      ADDR_FRAME_COUNT: direct_rdata = frame_count;
      ADDR_CORR_COUNT: direct_rdata = corr_count;
      ADDR_IRQ_STATUS: direct_rdata = {27'd0, irq_status};
      ADDR_IRQ_ENABLE: direct_rdata = {27'd0, irq_enable_q};
      ADDR_FAULT_STATUS: direct_rdata = {{(32 - FAULT_W) {1'b0}}, fault_status};
      ADDR_TEST_DROPPED: direct_rdata = test_dropped;
      ADDR_INJ_CTRL: direct_rdata = {8'd0, inj_bit_q, inj_target_q, 5'd0, inj_kind_q, inj_arm_q};
      default: direct_rdata = '0;
    endcase
  end

  // Gate the read data without the write checks, which never fail a read and
  // would put pwdata and pstrb on the path to prdata
  assign read_done = access && !rst && !pwrite && kind_q != KIND_NONE &&
      !(table_access && (table_phase_q == 2'd0 || table_phase_q == 2'd1));

  always_comb begin
    prdata = '0;
    if (read_done) begin
      case (kind_q)
        KIND_DIRECT: prdata = direct_rdata;
        KIND_CONFIG: prdata = file_rdata;
        KIND_SHADING, KIND_GAMMA: prdata = table_rdata_q;
        default: prdata = '0;
      endcase
    end
  end

  // Apply direct writes
  assign direct_write = accept && !error && pwrite && kind_q == KIND_DIRECT;

  always_ff @(posedge clk) begin
    if (rst) begin
      irq_enable_q <= '0;
      inj_arm_q <= 1'b0;
      inj_written_q <= 1'b0;
      inj_kind_q <= '0;
      inj_target_q <= '0;
      inj_bit_q <= '0;
    end else begin
      if (direct_write && offset_q == ADDR_IRQ_ENABLE) begin
        irq_enable_q <= pwdata[4:0];
      end

      // A write wins over the clear by an applied flip in the same cycle
      inj_written_q <= direct_write && offset_q == ADDR_INJ_CTRL;
      if (direct_write && offset_q == ADDR_INJ_CTRL) begin
        inj_arm_q <= pwdata[0];
        inj_kind_q <= pwdata[2:1];
        inj_target_q <= pwdata[15:8];
        inj_bit_q <= pwdata[23:16];
      end else if ((safety_inj_arm && safety_inj_done) || regs_inj_done ||
                   (unit_inj && inj_done)) begin
        inj_arm_q <= 1'b0;
      end
    end
  end

  // Flip codeword bits of the next staging write
  assign regs_inj = inj_arm_q && (inj_kind_q == INJ_SINGLE || inj_kind_q == INJ_DOUBLE);
  assign inj_mask = (REG_CODE_W'(1) << inj_bit_q[5:0]) |
      ((inj_kind_q == INJ_DOUBLE) ? (REG_CODE_W'(2) << inj_bit_q[5:0]) : '0);
  assign file_flip = (regs_inj && inj_target_q == INJ_WORKING) ? inj_mask : '0;
  assign shd_flip = (regs_inj && inj_target_q == INJ_SHD_STAGING) ? SHD_CODE_W'(inj_mask) : '0;
  assign gam_flip = (regs_inj && inj_target_q == INJ_GAM_STAGING) ? GAM_CODE_W'(inj_mask) : '0;
  assign regs_inj_done = regs_inj && ((file_we && inj_target_q == INJ_WORKING) ||
      (shd_req && pwrite && inj_target_q == INJ_SHD_STAGING) ||
      (gam_req && pwrite && inj_target_q == INJ_GAM_STAGING));

  // Send flips above the staging targets to the units
  // Drop the request for the cycle after an INJ_CTRL write, so that the units
  // clear the spent flag of the previous arming before the new one is seen.
  assign unit_inj = regs_inj && inj_target_q > INJ_GAM_STAGING && !inj_written_q;
  assign inj.arm = unit_inj;
  assign inj.double_flip = inj_kind_q == INJ_DOUBLE;
  assign inj.target = inj_target_q;
  assign inj.bit_index = inj_bit_q;

  // Pass counter upsets and forced timeouts to the safety manager
  assign safety_inj_arm = inj_arm_q && !regs_inj;
  assign safety_inj_kind = inj_kind_q;
  assign safety_inj_target = inj_target_q;
  assign safety_inj_bit = inj_bit_q;

  // Host requests
  assign irq_enable = irq_enable_q;
  assign irq_clear = (direct_write && offset_q == ADDR_IRQ_STATUS) ? pwdata[4:0] : '0;
  assign fault_clear = (direct_write && offset_q == ADDR_FAULT_STATUS) ? pwdata[FAULT_W-1:0] : '0;
  assign wdg_service = direct_write && offset_q == ADDR_WDG_SERVICE && pwdata == WDG_MAGIC;

  // Control writes; STOP wins over START and TEST
  assign ctrl_write = direct_write && offset_q == ADDR_CTRL;
  assign stop = ctrl_write && pwdata[CTRL_STOP];
  assign start = ctrl_write && pwdata[CTRL_START] && !pwdata[CTRL_STOP];
  assign test_request = ctrl_write && pwdata[CTRL_TEST] && !pwdata[CTRL_STOP];
  assign commit_request = ctrl_write && pwdata[CTRL_COMMIT];

  // A configuration access never waits, so its write needs no accept
  assign file_we = access && !rst && pwrite && kind_q == KIND_CONFIG && !strobe_error &&
      !config_error;
  assign file_slot = slot_q;
  assign file_wdata = pwdata & slot_mask_q;

endmodule
