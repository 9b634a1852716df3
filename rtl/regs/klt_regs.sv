// Register block

module klt_regs
  import klt_pkg::*;
  import klt_regs_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst,
    // APB4 slave
    input  logic                              psel,
    input  logic                              penable,
    input  logic                              pwrite,
    input  logic             [APB_ADDR_W-1:0] paddr,
    input  logic             [          31:0] pwdata,
    input  logic             [           3:0] pstrb,
    input  logic             [           2:0] pprot,
    output logic             [          31:0] prdata,
    output logic                              pready,
    output logic                              pslverr,
    // Committed configuration
    output cfg_t                              cfg_out,
           klt_tbl_if.master                  shd_tbl,
           klt_tbl_if.master                  gam_tbl,
           klt_ctl_if.regs                    ctl,
           klt_fault_if.src                   fault,
    output inj_req_t                          inj,
    input  logic                              inj_done
);

  localparam int unsigned SHD_WORD_W = $clog2(SHD_BANK_WORDS);
  localparam int unsigned GAM_WORD_W = $clog2(GAM_BANK_WORDS);
  localparam int unsigned SHD_BANK_W = $clog2(SHD_BANKS);
  localparam int unsigned GAM_BANK_W = $clog2(GAM_BANKS);
  localparam int unsigned SHD_DATA_W = 2 * SHD_GAIN_W;
  localparam int unsigned GAM_DATA_W = 2 * GAMMA_W;
  localparam int unsigned SHD_CODE_W = SHD_DATA_W + RAM_CHECK_W;
  localparam int unsigned GAM_CODE_W = GAM_DATA_W + RAM_CHECK_W;

  typedef enum logic [3:0] {
    CMT_BOOT,
    CMT_INIT_FILL,
    CMT_INIT_APPLY,
    CMT_IDLE,
    CMT_STAGE,
    CMT_APPLY,
    CMT_CANCEL,
    CMT_REPAIR,
    CMT_RESTORE
  } commit_e;

  typedef enum logic [2:0] {
    KIND_NONE,
    KIND_DIRECT,
    KIND_CONFIG,
    KIND_SHADING,
    KIND_GAMMA
  } access_e;

  localparam int unsigned INJ_SINGLE = 0;
  localparam int unsigned INJ_DOUBLE = 1;

  // Commit state
  commit_e state_q;
  logic busy_q;
  logic committed_q;
  logic commit_failed_q;
  logic locked_q;
  logic new_set_q;
  logic repair_pending_q;
  logic restore_pending_q;
  logic file_done_q, shd_done_q, gam_done_q;

  // Direct registers
  logic [4:0] irq_enable_q;
  logic inj_arm_q;
  logic [1:0] inj_kind_q;
  logic [7:0] inj_target_q;
  logic [7:0] inj_bit_q;

  // APB decode
  logic access;
  logic [APB_ADDR_W-1:0] offset;
  access_e kind;
  logic [CFG_WORDS-1:0] slot_hit;
  logic [SLOT_W-1:0] slot;
  logic [1:0] shd_channel_sel;
  logic [11:0] shd_index;
  logic [9:0] shd_word;
  logic [8:0] gam_word;
  logic [APB_ADDR_W-1:0] offset_q;
  access_e kind_q;
  logic [SLOT_W-1:0] slot_q;
  logic [REG_W-1:0] slot_mask_hit;
  logic lockable_hit;
  logic [REG_W-1:0] slot_mask_q;
  logic lockable_q;
  logic ro_write_q;
  logic [SHD_BANK_W-1:0] shd_bank_q;
  logic [SHD_WORD_W-1:0] shd_addr_q;
  logic [GAM_BANK_W-1:0] gam_bank_q;
  logic [GAM_WORD_W-1:0] gam_addr_q;
  logic table_access;
  logic table_busy;
  logic [1:0] table_phase_q;
  logic [31:0] table_rdata_q;
  logic error;
  logic strobe_error, direct_error, config_error, table_error;
  logic table_start;
  logic wait_state;
  logic accept;
  logic [31:0] direct_rdata;
  logic read_done;
  logic ro_write;
  logic direct_write;
  logic ctrl_write;
  logic regs_inj;
  logic regs_inj_done;
  logic [REG_CODE_W-1:0] inj_mask;
  logic unused_inputs;
  logic all_done;

  // Sub-block links
  logic file_we;
  logic [REG_CODE_W-1:0] file_flip;
  logic [REG_W-1:0] file_rdata;
  logic file_stage, file_apply, file_cancel, file_busy, file_done, file_failed;
  logic file_grant, file_repair, file_scrub;
  logic [CFG_WORDS-1:0][REG_W-1:0] shadow;
  logic reserve_lock;
  logic file_ecc_config, file_ecc_staging, file_ecc_backup;
  logic [2:0] file_corrected;

  logic cmd_fill, cmd_stage, cmd_apply, cmd_restore, apply_fallback, table_scrub;
  logic shd_busy, shd_done, shd_failed, gam_busy, gam_done, gam_failed;
  logic shd_req, gam_req;
  logic [SHD_DATA_W-1:0] shd_rdata;
  logic [GAM_DATA_W-1:0] gam_rdata;
  logic [SHD_CODE_W-1:0] shd_flip;
  logic [GAM_CODE_W-1:0] gam_flip;
  logic shd_ecc_staging, shd_ecc_backup, shd_ecc_config, shd_backup_bad;
  logic gam_ecc_staging, gam_ecc_backup, gam_ecc_config, gam_backup_bad;
  logic [4:0] shd_corrected, gam_corrected;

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
          ADDR_IRQ_ENABLE, ADDR_FAULT_STATUS, ADDR_WDG_SERVICE, ADDR_INJ_CTRL:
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
      offset == ADDR_CORR_COUNT;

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
  assign table_busy = state_q != CMT_IDLE || shd_busy || gam_busy;

  // Check writes by kind, so the checks on pwdata stay off the write enables
  // of the register sets and the tables
  assign strobe_error = pwrite && pstrb != 4'hF;
  assign direct_error = pwrite && (ro_write_q ||
      (offset_q == ADDR_CTRL && pwdata[0] && !pwdata[1] && !committed_q));
  assign config_error = pwrite && (busy_q || (locked_q && lockable_q));
  assign table_error = pwrite && busy_q;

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
        (pwdata[0] || pwdata[2]) && ctl.init_busy) begin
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
        24'd0,
        commit_failed_q,
        ctl.frame_active,
        ctl.recovering,
        locked_q,
        ctl.init_busy,
        committed_q,
        busy_q,
        ctl.running
      };
      ADDR_FRAME_COUNT: direct_rdata = ctl.frame_count;
      ADDR_CORR_COUNT: direct_rdata = ctl.corr_count;
      ADDR_IRQ_STATUS: direct_rdata = {27'd0, ctl.irq_status};
      ADDR_IRQ_ENABLE: direct_rdata = {27'd0, irq_enable_q};
      ADDR_FAULT_STATUS: direct_rdata = {{(32 - FAULT_W) {1'b0}}, ctl.fault_status};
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
      inj_kind_q <= '0;
      inj_target_q <= '0;
      inj_bit_q <= '0;
    end else begin
      if (direct_write && offset_q == ADDR_IRQ_ENABLE) begin
        irq_enable_q <= pwdata[4:0];
      end
      if (direct_write && offset_q == ADDR_INJ_CTRL) begin
        inj_arm_q <= pwdata[0];
        inj_kind_q <= pwdata[2:1];
        inj_target_q <= pwdata[15:8];
        inj_bit_q <= pwdata[23:16];
      end else if (inj_arm_q && (ctl.inj_done || regs_inj_done)) begin
        inj_arm_q <= 1'b0;
      end
    end
  end

  // Flip codeword bits of the next staging write
  assign regs_inj = inj_arm_q && (inj_kind_q == 2'(INJ_SINGLE) || inj_kind_q == 2'(INJ_DOUBLE));
  assign inj_mask = (REG_CODE_W'(1) << inj_bit_q[5:0]) |
      ((inj_kind_q == 2'(INJ_DOUBLE)) ? (REG_CODE_W'(2) << inj_bit_q[5:0]) : '0);
  assign file_flip = (regs_inj && inj_target_q == 8'd0) ? inj_mask : '0;
  assign shd_flip = (regs_inj && inj_target_q == 8'd1) ? SHD_CODE_W'(inj_mask) : '0;
  assign gam_flip = (regs_inj && inj_target_q == 8'd2) ? GAM_CODE_W'(inj_mask) : '0;
  assign regs_inj_done = regs_inj && ((file_we && inj_target_q == 8'd0) ||
      (shd_req && pwrite && inj_target_q == 8'd1) || (gam_req && pwrite && inj_target_q == 8'd2));

  assign ctl.inj_arm = inj_arm_q && !regs_inj;
  assign ctl.inj_kind = inj_kind_q;
  assign ctl.inj_target = inj_target_q;
  assign ctl.inj_bit = inj_bit_q;
  assign ctl.irq_enable = irq_enable_q;
  assign ctl.irq_clear = (direct_write && offset_q == ADDR_IRQ_STATUS) ? pwdata[4:0] : '0;
  assign ctl.fault_clear = (direct_write && offset_q == ADDR_FAULT_STATUS) ?
      pwdata[FAULT_W-1:0] : '0;
  assign ctl.wdg_service = direct_write && offset_q == ADDR_WDG_SERVICE && pwdata == WDG_MAGIC;

  // Control writes; STOP wins over START
  assign ctrl_write = direct_write && offset_q == ADDR_CTRL;
  assign ctl.stop = ctrl_write && pwdata[1];
  assign ctl.start = ctrl_write && pwdata[0] && !pwdata[1];

  // A configuration access never waits, so its write needs no accept
  assign file_we = access && !rst && pwrite && kind_q == KIND_CONFIG && !strobe_error &&
      !config_error;

  // Run the commit, the hardware pass, the repair and the restore
  assign all_done = (file_done_q || !file_busy) && shd_done_q && gam_done_q;

  always_comb begin
    cmd_fill = 1'b0;
    cmd_stage = 1'b0;
    cmd_apply = 1'b0;
    cmd_restore = 1'b0;
    file_stage = 1'b0;
    file_apply = 1'b0;
    file_cancel = 1'b0;
    file_repair = 1'b0;
    case (state_q)
      CMT_BOOT: cmd_fill = 1'b1;
      CMT_INIT_FILL: cmd_apply = shd_done_q && gam_done_q;
      CMT_IDLE: begin
        if (repair_pending_q) begin
          file_repair = 1'b1;
          cmd_apply   = 1'b1;
        end else if (busy_q && ctl.commit_allow) begin
          file_stage = 1'b1;
          cmd_stage  = 1'b1;
        end else if (restore_pending_q && ctl.commit_allow) begin
          cmd_restore = 1'b1;
        end
      end
      CMT_STAGE: begin
        if (all_done && file_done_q) begin
          if (file_failed || shd_failed || gam_failed) begin
            file_cancel = 1'b1;
            cmd_restore = 1'b1;
          end else begin
            file_apply = 1'b1;
            cmd_apply  = 1'b1;
          end
        end
      end
      default: ;
    endcase
  end

  assign apply_fallback = state_q == CMT_STAGE || state_q == CMT_APPLY;

  always_ff @(posedge clk) begin
    if (rst) begin
      state_q <= CMT_BOOT;
      busy_q <= 1'b0;
      committed_q <= 1'b0;
      commit_failed_q <= 1'b0;
      locked_q <= 1'b0;
      new_set_q <= 1'b0;
      repair_pending_q <= 1'b0;
      restore_pending_q <= 1'b0;
      file_done_q <= 1'b0;
      shd_done_q <= 1'b0;
      gam_done_q <= 1'b0;
    end else begin
      // Latch pass ends
      if (file_done) file_done_q <= 1'b1;
      if (shd_done) shd_done_q <= 1'b1;
      if (gam_done) gam_done_q <= 1'b1;
      if (cmd_fill || cmd_stage || cmd_apply || cmd_restore) begin
        file_done_q <= 1'b0;
        shd_done_q  <= 1'b0;
        gam_done_q  <= 1'b0;
      end

      // Take requests
      if (ctrl_write && pwdata[2]) busy_q <= 1'b1;
      if (ctl.repair) repair_pending_q <= 1'b1;
      if (shd_backup_bad || gam_backup_bad) restore_pending_q <= 1'b1;
      if (file_grant) new_set_q <= 1'b0;

      case (state_q)
        CMT_BOOT: state_q <= CMT_INIT_FILL;
        CMT_INIT_FILL: if (cmd_apply) state_q <= CMT_INIT_APPLY;
        CMT_INIT_APPLY: if (shd_done_q && gam_done_q) state_q <= CMT_IDLE;
        CMT_IDLE: begin
          if (file_repair) begin
            state_q <= CMT_REPAIR;
            repair_pending_q <= 1'b0;
          end else if (cmd_stage) begin
            state_q <= CMT_STAGE;
          end else if (cmd_restore) begin
            state_q <= CMT_RESTORE;
            restore_pending_q <= 1'b0;
          end
        end
        CMT_STAGE: begin
          if (file_cancel) state_q <= CMT_CANCEL;
          if (file_apply) state_q <= CMT_APPLY;
        end
        CMT_APPLY: begin
          if (all_done) begin
            state_q <= CMT_IDLE;
            busy_q <= 1'b0;
            committed_q <= 1'b1;
            commit_failed_q <= 1'b0;
            new_set_q <= 1'b1;
            locked_q <= locked_q || reserve_lock;
          end
        end
        CMT_CANCEL: begin
          if (shd_done_q && gam_done_q) begin
            state_q <= CMT_IDLE;
            busy_q <= 1'b0;
            commit_failed_q <= 1'b1;
          end
        end
        CMT_REPAIR, CMT_RESTORE: begin
          if (shd_done_q && gam_done_q) state_q <= CMT_IDLE;
        end
        default: state_q <= CMT_IDLE;
      endcase
    end
  end

  // A grant during a pass keeps the old set; the sequencer never gives one
  assign file_grant = ctl.grant && new_set_q && !file_busy;
  assign file_scrub = state_q != CMT_STAGE && state_q != CMT_APPLY && state_q != CMT_CANCEL;
  assign table_scrub = state_q == CMT_IDLE;

  // Report to the safety manager
  assign ctl.hold = busy_q || restore_pending_q || (state_q != CMT_IDLE && state_q != CMT_REPAIR);
  assign ctl.init_busy = state_q == CMT_BOOT || state_q == CMT_INIT_FILL || state_q == CMT_INIT_APPLY;
  assign ctl.commit_done = state_q == CMT_APPLY && all_done;
  assign ctl.commit_failed = state_q == CMT_CANCEL && shd_done_q && gam_done_q;
  assign ctl.repair_done = state_q == CMT_REPAIR && shd_done_q && gam_done_q;
  assign ctl.safety_cfg = cfg_out.safety;

  // Register sets
  klt_regs_file u_file (
      .clk         (clk),
      .rst         (rst),
      .host_we     (file_we),
      .host_slot   (slot_q),
      .host_wdata  (pwdata & slot_mask_q),
      .host_flip   (file_flip),
      .host_rdata  (file_rdata),
      .stage_start (file_stage),
      .apply_start (file_apply),
      .cancel      (file_cancel),
      .locked      (locked_q),
      .pass_busy   (file_busy),
      .pass_done   (file_done),
      .stage_failed(file_failed),
      .grant_load  (file_grant),
      .repair      (file_repair),
      .scrub_enable(file_scrub),
      .shadow      (shadow),
      .reserve_lock(reserve_lock),
      .ecc_config  (file_ecc_config),
      .ecc_staging (file_ecc_staging),
      .ecc_backup  (file_ecc_backup),
      .corrected   (file_corrected)
  );

  // Shading grid tables
  klt_regs_table #(
      .LANES     (SHD_BANKS),
      .BANKS     (SHD_BANKS),
      .BANK_WORDS(SHD_BANK_WORDS),
      .DATA_W    (SHD_DATA_W),
      .ADDR_W    (9),
      .RESET_RAMP(1'b0),
      .RESET_WORD({15'h1000, 15'h1000})
  ) u_shading (
      .clk(clk),
      .rst(rst),
      .cmd_fill(cmd_fill),
      .cmd_stage(cmd_stage),
      .cmd_apply(cmd_apply),
      .cmd_restore(cmd_restore),
      .apply_fallback(apply_fallback),
      .busy(shd_busy),
      .done(shd_done),
      .stage_failed(shd_failed),
      .host_req(shd_req),
      .host_we(pwrite),
      .host_bank(shd_bank_q),
      .host_addr(shd_addr_q),
      .host_wdata(pwdata[SHD_DATA_W-1:0]),
      .host_flip(shd_flip),
      .host_rdata(shd_rdata),
      .scrub_enable(table_scrub),
      .tbl(shd_tbl),
      .ecc_staging(shd_ecc_staging),
      .ecc_backup(shd_ecc_backup),
      .ecc_config(shd_ecc_config),
      .backup_bad(shd_backup_bad),
      .corrected(shd_corrected)
  );

  // Gamma tables
  klt_regs_table #(
      .LANES     (1),
      .BANKS     (GAM_BANKS),
      .BANK_WORDS(GAM_BANK_WORDS),
      .DATA_W    (GAM_DATA_W),
      .ADDR_W    (9),
      .RESET_RAMP(1'b1),
      .RESET_WORD('0)
  ) u_gamma (
      .clk           (clk),
      .rst           (rst),
      .cmd_fill      (cmd_fill),
      .cmd_stage     (cmd_stage),
      .cmd_apply     (cmd_apply),
      .cmd_restore   (cmd_restore),
      .apply_fallback(apply_fallback),
      .busy          (gam_busy),
      .done          (gam_done),
      .stage_failed  (gam_failed),
      .host_req      (gam_req),
      .host_we       (pwrite),
      .host_bank     (gam_bank_q),
      .host_addr     (gam_addr_q),
      .host_wdata    (pwdata[GAM_DATA_W-1:0]),
      .host_flip     (gam_flip),
      .host_rdata    (gam_rdata),
      .scrub_enable  (table_scrub),
      .tbl           (gam_tbl),
      .ecc_staging   (gam_ecc_staging),
      .ecc_backup    (gam_ecc_backup),
      .ecc_config    (gam_ecc_config),
      .backup_bad    (gam_backup_bad),
      .corrected     (gam_corrected)
  );

  // Register fault reports
  logic [FAULT_W-1:0] fault_q;
  logic [CORR_W-1:0] corrected_q;
  logic [5:0] corrected_sum;

  assign corrected_sum = 6'(file_corrected) + 6'(shd_corrected) + 6'(gam_corrected);

  always_ff @(posedge clk) begin
    if (rst) begin
      fault_q <= '0;
      corrected_q <= '0;
    end else begin
      fault_q <= '0;
      fault_q[FLT_ECC_CONFIG] <= file_ecc_config || shd_ecc_config || gam_ecc_config;
      fault_q[FLT_ECC_STAGING] <= file_ecc_staging || shd_ecc_staging || gam_ecc_staging;
      fault_q[FLT_ECC_BACKUP] <= file_ecc_backup || shd_ecc_backup || gam_ecc_backup;
      corrected_q <= (corrected_sum > 6'd15) ? 4'd15 : CORR_W'(corrected_sum);
    end
  end

  assign fault.fault = fault_q;
  assign fault.corrected = corrected_q;

  // Unpack the shadow set
  always_comb begin
    cfg_out = '0;
    cfg_out.geom.width = shadow[slot_of(16'h100)][11:0];
    cfg_out.geom.height = shadow[slot_of(16'h100)][27:16];
    cfg_out.geom.bayer = bayer_e'(shadow[slot_of(16'h104)][1:0]);
    cfg_out.ingress.test_pattern = test_pattern_e'(shadow[slot_of(16'h108)][1:0]);
    for (int unsigned knee = 0; knee < PWL_KNEES; knee++) begin
      cfg_out.frontend.dec_x[knee] = shadow[3+2*knee][11:0];
      cfg_out.frontend.dec_slope[knee] = shadow[3+2*knee][31:16];
      cfg_out.frontend.dec_y[knee] = shadow[4+2*knee][19:0];
      cfg_out.shading.cmp_x[knee] = shadow[47+2*knee][19:0];
      cfg_out.shading.cmp_y[knee] = shadow[48+2*knee][13:0];
      cfg_out.shading.cmp_slope[knee] = shadow[48+2*knee][31:16];
    end
    for (int unsigned phase = 0; phase < 4; phase++) begin
      cfg_out.frontend.black[phase]  = shadow[35+phase][19:0];
      cfg_out.shading.wb_gain[phase] = shadow[43+phase][15:0];
    end
    cfg_out.frontend.dpc_enable = shadow[slot_of(16'h1A0)][31];
    cfg_out.frontend.dpc_threshold = shadow[slot_of(16'h1A0)][19:0];
    cfg_out.shading.enable = shadow[slot_of(16'h200)][0];
    cfg_out.shading.cell_w = shadow[slot_of(16'h204)][7:0];
    cfg_out.shading.step_x = shadow[slot_of(16'h204)][31:16];
    cfg_out.shading.cell_h = shadow[slot_of(16'h208)][7:0];
    cfg_out.shading.step_y = shadow[slot_of(16'h208)][31:16];
    cfg_out.green.ratio = shadow[slot_of(16'h300)][11:0];
    cfg_out.green.t1 = shadow[slot_of(16'h304)][19:0];
    cfg_out.green.t2 = shadow[slot_of(16'h308)][19:0];
    cfg_out.green.de = shadow[slot_of(16'h30C)][19:0];
    cfg_out.cdiff.ratio = shadow[slot_of(16'h340)][11:0];
    cfg_out.cdiff.t1 = shadow[slot_of(16'h344)][19:0];
    cfg_out.cdiff.t2 = shadow[slot_of(16'h348)][19:0];
    cfg_out.cdiff.de = shadow[slot_of(16'h34C)][19:0];
    for (int unsigned index = 0; index < 9; index++) begin
      cfg_out.color.ccm[index] = shadow[87+index][15:0];
    end
    for (int unsigned channel = 0; channel < 3; channel++) begin
      cfg_out.color.offset[channel] = shadow[96+channel][14:0];
    end
    cfg_out.color.gamma_enable = shadow[slot_of(16'h430)][0];
    cfg_out.color.full_range = shadow[slot_of(16'h430)][1];
    cfg_out.stats.zone_w = shadow[slot_of(16'h500)][7:0];
    cfg_out.stats.zone_h = shadow[slot_of(16'h500)][15:8];
    cfg_out.stats.clip_level = shadow[slot_of(16'h504)][13:0];
    cfg_out.dma.y_base = {shadow[slot_of(16'h604)][7:0], shadow[slot_of(16'h600)]};
    cfg_out.dma.uv_base = {shadow[slot_of(16'h60C)][7:0], shadow[slot_of(16'h608)]};
    cfg_out.dma.y_stride = shadow[slot_of(16'h610)][15:0];
    cfg_out.dma.uv_stride = shadow[slot_of(16'h614)][15:0];
    cfg_out.dma.stats_base = {shadow[slot_of(16'h61C)][7:0], shadow[slot_of(16'h618)]};
    cfg_out.dma.meta_base = {shadow[slot_of(16'h624)][7:0], shadow[slot_of(16'h620)]};
    cfg_out.dma.format = format_e'(shadow[slot_of(16'h628)][0]);
    cfg_out.dma.stats_enable = shadow[slot_of(16'h628)][1];
    cfg_out.dma.resp_limit = shadow[slot_of(16'h62C)][15:0];
    cfg_out.safety.wdg_enable = shadow[slot_of(16'h700)][0];
    cfg_out.safety.wdg_open = shadow[slot_of(16'h704)][23:0];
    cfg_out.safety.wdg_close = shadow[slot_of(16'h708)][23:0];
    cfg_out.safety.progress_limit = shadow[slot_of(16'h70C)][23:0];
    cfg_out.safety.pair_mask = shadow[slot_of(16'h710)][FAULT_W-1:0];
    cfg_out.safety.irq_mask = shadow[slot_of(16'h714)][FAULT_W-1:0];
    cfg_out.safety.lock = shadow[slot_of(16'h718)][0];
  end

  // Pixel-unit injection not wired yet
  assign inj = '0;
  assign ctl.test_request = 1'b0;

endmodule
