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
    input  logic                      file_ready,
    output logic                      file_we,
    output logic                      file_re,
    output logic     [    SLOT_W-1:0] file_slot,
    output logic     [     REG_W-1:0] file_wdata,
    output logic     [REG_CODE_W-1:0] file_flip,
    input  logic     [     REG_W-1:0] file_rdata,
    // Table words
    output logic                      table_we,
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
  localparam logic [1:0] INJ_COUNTER = 2'd2;

  // Direct registers
  logic [4:0] irq_enable_q;
  logic inj_arm_q;
  logic inj_written_q;
  logic [1:0] inj_kind_q;
  // Keep the double flip in a flop of its own, because it drives every unit
  logic inj_double_q;
  logic [7:0] inj_target_q;
  logic [7:0] inj_bit_q;

  // Address decode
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
  logic access;
  logic table_access;
  logic error;
  logic strobe_error, direct_error, config_error, table_error, inj_error;
  logic ctrl_early;
  logic wait_state;
  logic idle_access;
  logic config_ok;
  logic table_ok;
  logic go;
  logic write_ok;
  logic read_q;
  logic read_error_q;
  logic pready_q;
  logic pslverr_q;
  logic [31:0] prdata_q;
  logic [31:0] direct_rdata;
  logic [31:0] read_data;
  logic direct_write;
  logic direct_write_q;
  logic ctrl_write;
  logic unused_inputs;

  // Requests to the safety manager
  logic start_q, stop_q, test_request_q, commit_request_q, wdg_service_q;
  logic [4:0] irq_clear_q;
  logic [FAULT_W-1:0] fault_clear_q;

  // Injection
  logic regs_inj;
  logic regs_inj_done;
  logic unit_inj;
  logic [REG_CODE_W-1:0] inj_mask;
  logic [8:0] inj_last_bit;
  logic [8:0] inj_width;
  logic [8:0] inj_counter_bits;
  logic flip_range_error, counter_range_error;

  // Decode the address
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
  assign access = psel && penable;
  assign table_access = kind_q == KIND_SHADING || kind_q == KIND_GAMMA;

  // Refuse an armed flip whose last bit lies outside the codeword of a listed target
  always_comb begin
    inj_width = 9'(inj_code_width(pwdata[15:8]));
    inj_last_bit = {1'b0, pwdata[23:16]} + 9'(pwdata[1]);
  end

  assign flip_range_error = !pwdata[2] && pwdata[15:8] < 8'(INJ_TARGETS) &&
      inj_last_bit >= inj_width;

  // Refuse an armed counter upset past the width of its counter copy
  assign inj_counter_bits = 9'(inj_counter_width(pwdata[15:8]));
  assign counter_range_error = pwdata[2:1] == INJ_COUNTER &&
      {1'b0, pwdata[23:16]} >= inj_counter_bits;

  assign inj_error = offset_q == ADDR_INJ_CTRL && pwdata[0] &&
      (flip_range_error || counter_range_error);

  // Check writes by kind
  assign strobe_error = pwrite && pstrb != 4'hF;
  assign ctrl_early = !committed && !pwdata[CTRL_STOP] && (pwdata[CTRL_START] || pwdata[CTRL_TEST]);
  assign direct_error = pwrite && (ro_write_q || (offset_q == ADDR_CTRL && ctrl_early) || inj_error);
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

  // Hold accesses while the register RAMs or the table RAMs are owned by a pass
  always_comb begin
    wait_state = 1'b0;
    if (!error) begin
      if (kind_q == KIND_CONFIG && !file_ready) wait_state = 1'b1;
      if (table_access && table_busy) wait_state = 1'b1;
      if (kind_q == KIND_DIRECT && offset_q == ADDR_CTRL && pwrite &&
          (pwdata[CTRL_START] || pwdata[CTRL_COMMIT]) && init_busy) begin
        wait_state = 1'b1;
      end
    end
  end

  // Ignore pprot and the byte offset
  assign unused_inputs = ^{paddr[1:0], pprot};

  // Start the access in its first cycle without a wait, and none in reset
  assign idle_access = access && !rst && !pready_q && !read_q;
  assign go = idle_access && !wait_state;
  assign write_ok = go && pwrite && !error;

  // Reach the RAMs in the starting cycle. Build each request from the checks
  // of its own kind, which give go and !error for that kind, so that pwdata
  // (read only by the INJ_CTRL check) stays out of the RAM claims and so out
  // of the scrub write of every shadow word.
  assign config_ok = !strobe_error && !config_error && file_ready;
  assign table_ok = !strobe_error && !table_error && !table_busy;
  assign file_we = idle_access && config_ok && pwrite && kind_q == KIND_CONFIG;
  assign file_re = idle_access && config_ok && !pwrite && kind_q == KIND_CONFIG;
  assign file_slot = slot_q;
  assign file_wdata = pwdata & slot_mask_q;
  assign table_we = pwrite;
  assign shd_req = idle_access && table_ok && kind_q == KIND_SHADING;
  assign gam_req = idle_access && table_ok && kind_q == KIND_GAMMA;
  assign shd_bank = shd_bank_q;
  assign shd_addr = shd_addr_q;
  assign gam_bank = gam_bank_q;
  assign gam_addr = gam_addr_q;

  // Read data of the direct registers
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

  always_comb begin
    case (kind_q)
      KIND_DIRECT: read_data = direct_rdata;
      KIND_CONFIG: read_data = file_rdata;
      KIND_SHADING: read_data = 32'(shd_rdata);
      KIND_GAMMA: read_data = 32'(gam_rdata);
      default: read_data = '0;
    endcase
  end

  // Complete a write in the cycle after its start and a read one cycle later,
  // all from flops
  always_ff @(posedge clk) begin
    if (rst) begin
      read_q <= 1'b0;
      read_error_q <= 1'b0;
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q <= '0;
    end else begin
      read_q <= go && !pwrite;
      read_error_q <= error;
      pready_q <= (go && pwrite) || read_q;
      pslverr_q <= (go && pwrite && error) || (read_q && read_error_q);
      prdata_q <= (read_q && !read_error_q) ? read_data : '0;
    end
  end

  assign pready = pready_q;
  assign pslverr = pslverr_q;
  assign prdata = prdata_q;

  // Register the requests of a direct write, which act in its completing cycle
  assign direct_write = write_ok && kind_q == KIND_DIRECT;
  assign ctrl_write = direct_write && offset_q == ADDR_CTRL;

  always_ff @(posedge clk) begin
    if (rst) begin
      start_q <= 1'b0;
      stop_q <= 1'b0;
      test_request_q <= 1'b0;
      commit_request_q <= 1'b0;
      wdg_service_q <= 1'b0;
      irq_clear_q <= '0;
      fault_clear_q <= '0;
      direct_write_q <= 1'b0;
    end else begin
      stop_q <= ctrl_write && pwdata[CTRL_STOP];
      start_q <= ctrl_write && pwdata[CTRL_START] && !pwdata[CTRL_STOP];
      test_request_q <= ctrl_write && pwdata[CTRL_TEST] && !pwdata[CTRL_STOP];
      commit_request_q <= ctrl_write && pwdata[CTRL_COMMIT];
      wdg_service_q <= direct_write && offset_q == ADDR_WDG_SERVICE && pwdata == WDG_MAGIC;
      irq_clear_q <= (direct_write && offset_q == ADDR_IRQ_STATUS) ? pwdata[4:0] : '0;
      fault_clear_q <= (direct_write && offset_q == ADDR_FAULT_STATUS) ? pwdata[FAULT_W-1:0] : '0;
      direct_write_q <= direct_write;
    end
  end

  assign start = start_q;
  assign stop = stop_q;
  assign test_request = test_request_q;
  assign commit_request = commit_request_q;
  assign wdg_service = wdg_service_q;
  assign irq_clear = irq_clear_q;
  assign fault_clear = fault_clear_q;
  assign irq_enable = irq_enable_q;

  // Store IRQ_ENABLE and INJ_CTRL in the completing cycle, from the held pwdata
  always_ff @(posedge clk) begin
    if (rst) begin
      irq_enable_q <= '0;
      inj_arm_q <= 1'b0;
      inj_written_q <= 1'b0;
      inj_kind_q <= '0;
      inj_double_q <= 1'b0;
      inj_target_q <= '0;
      inj_bit_q <= '0;
    end else begin
      if (direct_write_q && offset_q == ADDR_IRQ_ENABLE) begin
        irq_enable_q <= pwdata[4:0];
      end

      // A write wins over the clear by an applied flip in the same cycle
      inj_written_q <= direct_write_q && offset_q == ADDR_INJ_CTRL;
      if (direct_write_q && offset_q == ADDR_INJ_CTRL) begin
        inj_arm_q <= pwdata[0];
        inj_kind_q <= pwdata[2:1];
        inj_double_q <= pwdata[2:1] == INJ_DOUBLE;
        inj_target_q <= pwdata[15:8];
        inj_bit_q <= pwdata[23:16];
      end else if ((safety_inj_arm && safety_inj_done) || regs_inj_done ||
                   (unit_inj && inj_done)) begin
        inj_arm_q <= 1'b0;
      end
    end
  end

  // Flip codeword bits of the next staging write. The mask is decoded bit by
  // bit, because the accepted BIT range keeps both flipped bits in the word.
  assign regs_inj = inj_arm_q && (inj_kind_q == INJ_SINGLE || inj_kind_q == INJ_DOUBLE);

  always_comb begin
    for (int unsigned index = 0; index < REG_CODE_W; index++) begin
      inj_mask[index] = inj_bit_q == 8'(index) ||
          (inj_double_q && index > 0 && inj_bit_q == 8'(index - 1));
    end
  end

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
  assign inj.double_flip = inj_double_q;
  assign inj.target = inj_target_q;
  assign inj.bit_index = inj_bit_q;

  // Pass counter upsets and forced timeouts to the safety manager
  assign safety_inj_arm = inj_arm_q && !regs_inj;
  assign safety_inj_kind = inj_kind_q;
  assign safety_inj_target = inj_target_q;
  assign safety_inj_bit = inj_bit_q;

endmodule
