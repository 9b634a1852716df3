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

  // Commit state
  commit_e state_q;
  logic busy_q;
  logic committed_q;
  logic commit_failed_q;
  logic locked_q;
  logic new_set_q;
  logic staged_q;
  logic tables_new_q;
  logic repair_pending_q;
  logic restore_pending_q;
  logic file_done_q, shd_done_q, gam_done_q;
  logic pass_waiting_q;
  logic commit_request;
  logic table_busy;
  logic all_done;
  logic pass_start;
  logic table_start;

  // Register sets
  logic file_we, file_re, file_ready, file_quiet;
  logic [SLOT_W-1:0] file_slot;
  logic [REG_W-1:0] file_wdata;
  logic [REG_CODE_W-1:0] file_flip;
  logic [REG_W-1:0] file_rdata;
  logic file_stage, file_apply, file_cancel, file_busy, file_done, file_failed;
  logic file_grant, file_repair, file_scrub;
  logic [CFG_WORDS-1:0][REG_W-1:0] shadow;
  logic reserve_lock;
  logic file_ecc_config, file_ecc_staging, file_ecc_backup;
  logic [2:0] file_corrected;

  // Tables
  logic cmd_fill, cmd_stage, cmd_apply, cmd_restore, apply_fallback, table_scrub;
  logic shd_busy, shd_done, shd_failed, gam_busy, gam_done, gam_failed;
  logic table_we, shd_req, gam_req;
  logic [SHD_BANK_W-1:0] shd_bank;
  logic [SHD_WORD_W-1:0] shd_addr;
  logic [GAM_BANK_W-1:0] gam_bank;
  logic [GAM_WORD_W-1:0] gam_addr;
  logic [SHD_DATA_W-1:0] shd_rdata;
  logic [GAM_DATA_W-1:0] gam_rdata;
  logic [SHD_CODE_W-1:0] shd_flip;
  logic [GAM_CODE_W-1:0] gam_flip;
  logic shd_ecc_staging, shd_ecc_backup, shd_ecc_config, shd_backup_bad;
  logic gam_ecc_staging, gam_ecc_backup, gam_ecc_config, gam_backup_bad;
  logic [2*SHD_BANKS-1:0] shd_corrected;
  logic [2*GAM_BANKS-1:0] gam_corrected;

  // APB slave and direct registers
  klt_regs_apb u_apb (
      .clk              (clk),
      .rst              (rst),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .busy             (busy_q),
      .committed        (committed_q),
      .commit_failed    (commit_failed_q),
      .locked           (locked_q),
      .init_busy        (ctl.init_busy),
      .table_busy       (table_busy),
      .commit_request   (commit_request),
      .file_ready       (file_ready),
      .file_we          (file_we),
      .file_re          (file_re),
      .file_slot        (file_slot),
      .file_wdata       (file_wdata),
      .file_flip        (file_flip),
      .file_rdata       (file_rdata),
      .table_we         (table_we),
      .shd_req          (shd_req),
      .shd_bank         (shd_bank),
      .shd_addr         (shd_addr),
      .shd_flip         (shd_flip),
      .shd_rdata        (shd_rdata),
      .gam_req          (gam_req),
      .gam_bank         (gam_bank),
      .gam_addr         (gam_addr),
      .gam_flip         (gam_flip),
      .gam_rdata        (gam_rdata),
      .start            (ctl.start),
      .stop             (ctl.stop),
      .test_request     (ctl.test_request),
      .wdg_service      (ctl.wdg_service),
      .irq_clear        (ctl.irq_clear),
      .fault_clear      (ctl.fault_clear),
      .irq_enable       (ctl.irq_enable),
      .running          (ctl.running),
      .recovering       (ctl.recovering),
      .frame_active     (ctl.frame_active),
      .frame_count      (ctl.frame_count),
      .corr_count       (ctl.corr_count),
      .irq_status       (ctl.irq_status),
      .fault_status     (ctl.fault_status),
      .test_pending     (ctl.test_pending),
      .test_running     (ctl.test_running),
      .test_dropped     (ctl.test_dropped),
      .safety_inj_arm   (ctl.inj_arm),
      .safety_inj_kind  (ctl.inj_kind),
      .safety_inj_target(ctl.inj_target),
      .safety_inj_bit   (ctl.inj_bit),
      .safety_inj_done  (ctl.inj_done),
      .inj              (inj),
      .inj_done         (inj_done)
  );

  assign table_busy = state_q != CMT_IDLE || shd_busy || gam_busy;

  // Run the commit, the hardware pass, the repair and the restore
  assign all_done   = (file_done_q || !file_busy) && shd_done_q && gam_done_q;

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
      CMT_INIT_FILL: cmd_apply = shd_done_q && gam_done_q && file_ready;
      CMT_IDLE: begin
        // Start passes only between scrub steps of the register sets. The stage
        // pass touches only staging and backups, so unlike the apply and restore
        // passes it does not wait for an idle pipeline.
        if (file_quiet) begin
          if (repair_pending_q) begin
            file_repair = 1'b1;
            cmd_apply   = !tables_new_q;
          end else if (busy_q && !staged_q) begin
            file_stage = 1'b1;
            cmd_stage  = 1'b1;
          end else if (staged_q && ctl.commit_allow) begin
            file_apply = 1'b1;
            cmd_apply  = 1'b1;
          end else if (restore_pending_q && !staged_q && ctl.commit_allow) begin
            cmd_restore = 1'b1;
          end
        end
      end
      CMT_STAGE: begin
        // Restore the register backup at once. The table backups wait for a
        // restore pass, which reads the active copies and so needs an idle pipeline.
        if (all_done && file_done_q && (file_failed || shd_failed || gam_failed)) begin
          file_cancel = 1'b1;
        end
      end
      default: ;
    endcase
  end

  assign table_start = cmd_fill || cmd_stage || cmd_apply || cmd_restore;
  assign pass_start = table_start || file_stage || file_apply || file_cancel || file_repair;

  assign apply_fallback = state_q == CMT_STAGE || state_q == CMT_APPLY;

  always_ff @(posedge clk) begin
    if (rst) begin
      state_q <= CMT_BOOT;
      busy_q <= 1'b0;
      committed_q <= 1'b0;
      commit_failed_q <= 1'b0;
      locked_q <= 1'b0;
      new_set_q <= 1'b0;
      staged_q <= 1'b0;
      tables_new_q <= 1'b0;
      repair_pending_q <= 1'b0;
      restore_pending_q <= 1'b0;
      file_done_q <= 1'b0;
      shd_done_q <= 1'b0;
      gam_done_q <= 1'b0;
      pass_waiting_q <= 1'b0;
    end else begin
      // Hold the register scrubber while a pass waits for it. The wait is
      // registered to keep commit_allow off the working RAM enables.
      pass_waiting_q <= state_q == CMT_IDLE && !file_quiet && (repair_pending_q ||
          (busy_q && !staged_q) || ((staged_q || restore_pending_q) && ctl.commit_allow));

      // Latch pass ends, counting the tables done for a pass that leaves them out
      if (file_done) file_done_q <= 1'b1;
      if (shd_done) shd_done_q <= 1'b1;
      if (gam_done) gam_done_q <= 1'b1;
      if (pass_start) begin
        file_done_q <= 1'b0;
        shd_done_q  <= !table_start;
        gam_done_q  <= !table_start;
      end

      // Take requests
      if (commit_request) busy_q <= 1'b1;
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
            tables_new_q <= 1'b1;
          end else if (file_apply) begin
            state_q <= CMT_APPLY;
          end else if (cmd_restore) begin
            state_q <= CMT_RESTORE;
            restore_pending_q <= 1'b0;
          end
        end
        CMT_STAGE: begin
          if (file_cancel) begin
            state_q <= CMT_CANCEL;
            restore_pending_q <= 1'b1;
          end else if (all_done && file_done_q) begin
            state_q  <= CMT_IDLE;
            staged_q <= 1'b1;
          end
        end
        CMT_APPLY: begin
          // The stage pass rewrote both table backups, so a pending restore is void
          if (all_done) begin
            state_q <= CMT_IDLE;
            busy_q <= 1'b0;
            committed_q <= 1'b1;
            commit_failed_q <= 1'b0;
            new_set_q <= 1'b1;
            staged_q <= 1'b0;
            tables_new_q <= 1'b0;
            restore_pending_q <= 1'b0;
            locked_q <= locked_q || reserve_lock;
          end
        end
        CMT_CANCEL: begin
          if (all_done) begin
            state_q <= CMT_IDLE;
            busy_q <= 1'b0;
            commit_failed_q <= 1'b1;
          end
        end
        CMT_REPAIR: begin
          if (all_done) state_q <= CMT_IDLE;
        end
        CMT_RESTORE: begin
          if (all_done) begin
            state_q <= CMT_IDLE;
            tables_new_q <= 1'b0;
          end
        end
        default: state_q <= CMT_IDLE;
      endcase
    end
  end

  // A grant during an apply or repair keeps the old set; the sequencer never
  // gives one. A test start may come during a stage pass, which leaves the
  // reserve alone.
  assign file_grant = ctl.grant && new_set_q && state_q != CMT_APPLY && state_q != CMT_REPAIR;
  assign file_scrub = state_q != CMT_STAGE && state_q != CMT_APPLY && state_q != CMT_CANCEL;
  assign table_scrub = state_q == CMT_IDLE;

  // Report to the safety manager
  assign ctl.hold = busy_q || restore_pending_q || (state_q != CMT_IDLE && state_q != CMT_REPAIR);
  assign ctl.init_busy = state_q == CMT_BOOT || state_q == CMT_INIT_FILL || state_q == CMT_INIT_APPLY;
  assign ctl.commit_done = state_q == CMT_APPLY && all_done;
  assign ctl.commit_failed = state_q == CMT_CANCEL && all_done;
  assign ctl.repair_done = state_q == CMT_REPAIR && all_done;
  assign ctl.safety_cfg = cfg_out.safety;

  // Register sets
  klt_regs_file u_file (
      .clk         (clk),
      .rst         (rst),
      .host_we     (file_we),
      .host_re     (file_re),
      .host_slot   (file_slot),
      .host_wdata  (file_wdata),
      .host_flip   (file_flip),
      .host_rdata  (file_rdata),
      .host_ready  (file_ready),
      .stage_start (file_stage),
      .apply_start (file_apply),
      .cancel      (file_cancel),
      .locked      (locked_q),
      .pass_busy   (file_busy),
      .pass_done   (file_done),
      .stage_failed(file_failed),
      .quiet       (file_quiet),
      .pass_waiting(pass_waiting_q),
      .grant_load  (file_grant),
      .repair      (file_repair),
      .scrub_enable(file_scrub),
      .staged      (staged_q),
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
      .host_we(table_we),
      .host_bank(shd_bank),
      .host_addr(shd_addr),
      .host_wdata(pwdata[SHD_DATA_W-1:0]),
      .host_flip(shd_flip),
      .host_rdata(shd_rdata),
      .scrub_enable(table_scrub),
      .staged(staged_q),
      .tbl(shd_tbl),
      .ecc_staging(shd_ecc_staging),
      .ecc_backup(shd_ecc_backup),
      .ecc_config(shd_ecc_config),
      .backup_bad(shd_backup_bad),
      .corrected(shd_corrected)
  );

  // Gamma tables
  klt_regs_table #(
      .LANES     (GAM_BANKS),
      .BANKS     (GAM_BANKS),
      .BANK_WORDS(GAM_BANK_WORDS),
      .DATA_W    (GAM_DATA_W),
      .ADDR_W    (GAM_WORD_W),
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
      .host_we       (table_we),
      .host_bank     (gam_bank),
      .host_addr     (gam_addr),
      .host_wdata    (pwdata[GAM_DATA_W-1:0]),
      .host_flip     (gam_flip),
      .host_rdata    (gam_rdata),
      .scrub_enable  (table_scrub),
      .staged        (staged_q),
      .tbl           (gam_tbl),
      .ecc_staging   (gam_ecc_staging),
      .ecc_backup    (gam_ecc_backup),
      .ecc_config    (gam_ecc_config),
      .backup_bad    (gam_backup_bad),
      .corrected     (gam_corrected)
  );

  // Register fault reports
  localparam int unsigned FILE_COUNT_W = $bits(file_corrected);
  localparam int unsigned SHD_COUNT_W = $clog2(SHD_BANKS + 1);
  localparam int unsigned GAM_COUNT_W = $clog2(2 * GAM_BANKS + 1);

  logic [FAULT_W-1:0] fault_q;
  logic [FILE_COUNT_W-1:0] file_corrected_q;
  logic [SHD_COUNT_W-1:0] shd_staging_corrected_q, shd_backup_corrected_q;
  logic [GAM_COUNT_W-1:0] gam_corrected_q;
  logic [5:0] corrected_sum;

  always_ff @(posedge clk) begin
    if (rst) begin
      fault_q <= '0;
      file_corrected_q <= '0;
      shd_staging_corrected_q <= '0;
      shd_backup_corrected_q <= '0;
      gam_corrected_q <= '0;
    end else begin
      fault_q <= '0;
      fault_q[FLT_ECC_CONFIG] <= file_ecc_config || shd_ecc_config || gam_ecc_config;
      fault_q[FLT_ECC_STAGING] <= file_ecc_staging || shd_ecc_staging || gam_ecc_staging;
      fault_q[FLT_ECC_BACKUP] <= file_ecc_backup || shd_ecc_backup || gam_ecc_backup;
      file_corrected_q <= file_corrected;
      shd_staging_corrected_q <= SHD_COUNT_W'($countones(shd_corrected[SHD_BANKS-1:0]));
      shd_backup_corrected_q <= SHD_COUNT_W'($countones(shd_corrected[2*SHD_BANKS-1:SHD_BANKS]));
      gam_corrected_q <= GAM_COUNT_W'($countones(gam_corrected));
    end
  end

  assign corrected_sum = 6'(file_corrected_q) + 6'(shd_staging_corrected_q) +
      6'(shd_backup_corrected_q) + 6'(gam_corrected_q);
  assign fault.fault = fault_q;
  assign fault.corrected = (corrected_sum > 6'd15) ? 4'd15 : CORR_W'(corrected_sum);

  // HDR slots
  localparam int unsigned HDR_CTRL_SLOT = slot_of(16'h800);
  localparam int unsigned HDR_SAT_SLOT = slot_of(16'h804);
  localparam int unsigned HDR_RATIO_SLOT = slot_of(16'h808);
  localparam int unsigned HDR_BLEND_SLOT = slot_of(16'h810);
  localparam int unsigned HDR_BLACK_SLOT = slot_of(16'h820);

  logic [1:0] exposures_field;
  logic [1:0] exposures;

  // Tone slots
  localparam int unsigned TONE_CTRL_SLOT = slot_of(16'h900);
  localparam int unsigned TONE_WEIGHT_SLOT = slot_of(16'h904);
  localparam int unsigned TONE_ZONE_X_SLOT = slot_of(16'h908);
  localparam int unsigned TONE_ZONE_Y_SLOT = slot_of(16'h90C);
  localparam int unsigned TONE_STEP_LAST_SLOT = slot_of(16'h910);
  localparam int unsigned TONE_LIMIT_SLOT = slot_of(16'h914);
  localparam int unsigned TONE_RECIP_SLOT = slot_of(16'h918);
  localparam int unsigned TONE_RANGE_SLOT = slot_of(16'h928);
  localparam int unsigned TONE_CURVE_SLOT = slot_of(16'h93C);
  localparam logic [TONE_STRENGTH_W-1:0] STRENGTH_FULL = TONE_STRENGTH_W'(256);
  localparam logic [TONE_ALPHA_W-1:0] ALPHA_FULL = TONE_ALPHA_W'(16);
  localparam logic [5:0] ZONE_COLS_MAX = 6'(TONE_ZONES_X);
  localparam logic [4:0] ZONE_ROWS_MAX = 5'(TONE_ZONES_Y);

  // Noise filter slots
  localparam int unsigned TNR_CTRL_SLOT = slot_of(16'hA00);
  localparam int unsigned TNR_LUMA_SLOT = slot_of(16'hA04);
  localparam int unsigned TNR_CHROMA_SLOT = slot_of(16'hA28);

  logic [TONE_STRENGTH_W-1:0] strength_field;
  logic [TONE_ALPHA_W-1:0] alpha_field;
  logic [5:0] zone_cols_field;
  logic [4:0] zone_rows_field;
  logic [TONE_STRENGTH_W-1:0] strength;
  logic [TONE_ALPHA_W-1:0] alpha;
  logic [5:0] zone_cols;
  logic [4:0] zone_rows;

  // Count an EXPOSURES field of 0 as one exposure
  assign exposures_field = shadow[HDR_CTRL_SLOT][1:0];
  assign exposures = {exposures_field[1], exposures_field[0] || !exposures_field[1]};

  // Clamp the tone fields to their ranges, with no zones counted as one
  assign strength_field = shadow[TONE_CTRL_SLOT][8:0];
  assign alpha_field = shadow[TONE_CTRL_SLOT][20:16];
  assign zone_cols_field = shadow[TONE_ZONE_X_SLOT][5:0];
  assign zone_rows_field = shadow[TONE_ZONE_Y_SLOT][4:0];
  assign strength = (strength_field > STRENGTH_FULL) ? STRENGTH_FULL : strength_field;
  assign alpha = (alpha_field > ALPHA_FULL) ? ALPHA_FULL : alpha_field;

  always_comb begin
    zone_cols = zone_cols_field;
    if (zone_cols_field == '0) zone_cols = 6'd1;
    if (zone_cols_field > ZONE_COLS_MAX) zone_cols = ZONE_COLS_MAX;
    zone_rows = zone_rows_field;
    if (zone_rows_field == '0) zone_rows = 5'd1;
    if (zone_rows_field > ZONE_ROWS_MAX) zone_rows = ZONE_ROWS_MAX;
  end

  // Unpack the shadow set
  always_comb begin
    cfg_out = '0;
    cfg_out.geom.width = shadow[slot_of(16'h100)][11:0];
    cfg_out.geom.height = shadow[slot_of(16'h100)][27:16];
    cfg_out.geom.bayer = bayer_e'(shadow[slot_of(16'h104)][1:0]);
    cfg_out.ingress.test_pattern = test_pattern_e'(shadow[slot_of(16'h108)][1:0]);
    cfg_out.ingress.exposures = exposures;
    // A second test frame exercises the tone gains or the noise filter's read path
    cfg_out.ingress.test_pair = (strength_field != '0) ||
        (shadow[TNR_CTRL_SLOT][0] && shadow[slot_of(16'h628)][2]);
    cfg_out.hdr.exposures = exposures;
    cfg_out.hdr.saturation[0] = shadow[HDR_SAT_SLOT][11:0];
    cfg_out.hdr.saturation[1] = shadow[HDR_SAT_SLOT][27:16];
    for (int unsigned step = 0; step < HDR_STEPS; step++) begin
      cfg_out.hdr.ratio[step] = shadow[HDR_RATIO_SLOT+step][HDR_RATIO_W-1:0];
      cfg_out.hdr.low[step]   = shadow[HDR_BLEND_SLOT+2*step][11:0];
      cfg_out.hdr.high[step]  = shadow[HDR_BLEND_SLOT+2*step][27:16];
      cfg_out.hdr.slope[step] = shadow[HDR_BLEND_SLOT+2*step+1][HDR_SLOPE_W-1:0];
    end
    for (int unsigned exposure = 0; exposure < MAX_EXPOSURES; exposure++) begin
      cfg_out.hdr.black[exposure][0] = shadow[HDR_BLACK_SLOT+2*exposure][11:0];
      cfg_out.hdr.black[exposure][1] = shadow[HDR_BLACK_SLOT+2*exposure][27:16];
      cfg_out.hdr.black[exposure][2] = shadow[HDR_BLACK_SLOT+2*exposure+1][11:0];
      cfg_out.hdr.black[exposure][3] = shadow[HDR_BLACK_SLOT+2*exposure+1][27:16];
    end
    for (int unsigned knee = 0; knee < PWL_KNEES; knee++) begin
      cfg_out.frontend.dec_x[knee] = shadow[3+2*knee][11:0];
      cfg_out.frontend.dec_slope[knee] = shadow[3+2*knee][31:16];
      cfg_out.frontend.dec_y[knee] = shadow[4+2*knee][19:0];
      cfg_out.tone.cmp_x[knee] = shadow[47+2*knee][19:0];
      cfg_out.tone.cmp_y[knee] = shadow[48+2*knee][13:0];
      cfg_out.tone.cmp_slope[knee] = shadow[48+2*knee][31:16];
    end
    for (int unsigned phase = 0; phase < 4; phase++) begin
      cfg_out.frontend.black[phase]  = shadow[35+phase][19:0];
      cfg_out.shading.wb_gain[phase] = shadow[43+phase][15:0];
    end
    cfg_out.frontend.dpc_enable = shadow[slot_of(16'h1A0)][31];
    cfg_out.frontend.dpc_threshold = shadow[slot_of(16'h1A0)][19:0];
    cfg_out.frontend.linear_input = exposures_field[1];
    cfg_out.shading.enable = shadow[slot_of(16'h200)][0];
    cfg_out.shading.cell_w = shadow[slot_of(16'h204)][7:0];
    cfg_out.shading.step_x = shadow[slot_of(16'h204)][31:16];
    cfg_out.shading.cell_h = shadow[slot_of(16'h208)][7:0];
    cfg_out.shading.step_y = shadow[slot_of(16'h208)][31:16];
    cfg_out.tone.strength = strength;
    cfg_out.tone.alpha = alpha;
    cfg_out.tone.weight_r = shadow[TONE_WEIGHT_SLOT][7:0];
    cfg_out.tone.weight_g = shadow[TONE_WEIGHT_SLOT][15:8];
    cfg_out.tone.weight_b = shadow[TONE_WEIGHT_SLOT][23:16];
    cfg_out.tone.zone_cols = zone_cols;
    cfg_out.tone.zone_rows = zone_rows;
    cfg_out.tone.zone_w = shadow[TONE_ZONE_X_SLOT][15:8];
    cfg_out.tone.zone_h = shadow[TONE_ZONE_Y_SLOT][15:8];
    cfg_out.tone.step_x = shadow[TONE_ZONE_X_SLOT][31:16];
    cfg_out.tone.step_y = shadow[TONE_ZONE_Y_SLOT][31:16];
    cfg_out.tone.step_x_last = shadow[TONE_STEP_LAST_SLOT][15:0];
    cfg_out.tone.step_y_last = shadow[TONE_STEP_LAST_SLOT][31:16];
    cfg_out.tone.boost = shadow[TONE_LIMIT_SLOT][14:0];
    cfg_out.tone.cut = shadow[TONE_LIMIT_SLOT][30:16];
    for (int unsigned area = 0; area < TONE_AREAS; area++) begin
      cfg_out.tone.recip_mantissa[area] = shadow[TONE_RECIP_SLOT+area][15:0];
      cfg_out.tone.recip_shift[area] = shadow[TONE_RECIP_SLOT+area][21:16];
    end
    for (int unsigned entry = 0; entry < TONE_RANGE_ENTRIES; entry++) begin
      cfg_out.tone.range[entry] = shadow[TONE_RANGE_SLOT+entry/4][8*(entry%4)+:8];
    end
    for (int unsigned node = 0; node < TONE_CURVE_NODES; node++) begin
      cfg_out.tone.curve[node] = shadow[TONE_CURVE_SLOT+node][TONE_LOG_W-1:0];
    end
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
    cfg_out.tnr.enable = shadow[TNR_CTRL_SLOT][0];
    cfg_out.tnr.chroma_enable = shadow[TNR_CTRL_SLOT][1];
    cfg_out.tnr.shift = shadow[TNR_CTRL_SLOT][6:4];
    for (int unsigned entry = 0; entry < TNR_ENTRIES; entry++) begin
      cfg_out.tnr.luma_table[entry]   = shadow[TNR_LUMA_SLOT+entry/2][16*(entry%2)+:TNR_K_W];
      cfg_out.tnr.chroma_table[entry] = shadow[TNR_CHROMA_SLOT+entry/2][16*(entry%2)+:TNR_K_W];
    end
    cfg_out.dma.y_base = {shadow[slot_of(16'h604)][7:0], shadow[slot_of(16'h600)]};
    cfg_out.dma.uv_base = {shadow[slot_of(16'h60C)][7:0], shadow[slot_of(16'h608)]};
    cfg_out.dma.y_base2 = {shadow[slot_of(16'h644)][7:0], shadow[slot_of(16'h640)]};
    cfg_out.dma.uv_base2 = {shadow[slot_of(16'h64C)][7:0], shadow[slot_of(16'h648)]};
    cfg_out.dma.y_stride = shadow[slot_of(16'h610)][15:0];
    cfg_out.dma.uv_stride = shadow[slot_of(16'h614)][15:0];
    cfg_out.dma.stats_base = {shadow[slot_of(16'h61C)][7:0], shadow[slot_of(16'h618)]};
    cfg_out.dma.meta_base = {shadow[slot_of(16'h624)][7:0], shadow[slot_of(16'h620)]};
    cfg_out.dma.format = format_e'(shadow[slot_of(16'h628)][0]);
    cfg_out.dma.stats_enable = shadow[slot_of(16'h628)][1];
    cfg_out.dma.alternate = shadow[slot_of(16'h628)][2];
    cfg_out.dma.resp_limit = shadow[slot_of(16'h62C)][15:0];
    cfg_out.dma.expect_crc_y = shadow[slot_of(16'h630)];
    cfg_out.dma.expect_crc_uv = shadow[slot_of(16'h634)];
    cfg_out.dma.expect_crc_stats = shadow[slot_of(16'h638)];
    cfg_out.dma.expect2_crc_y = shadow[slot_of(16'h9C0)];
    cfg_out.dma.expect2_crc_uv = shadow[slot_of(16'h9C4)];
    cfg_out.dma.expect2_crc_stats = shadow[slot_of(16'h9C8)];
    cfg_out.dma.exposures = exposures;
    cfg_out.safety.wdg_enable = shadow[slot_of(16'h700)][0];
    cfg_out.safety.wdg_open = shadow[slot_of(16'h704)][23:0];
    cfg_out.safety.wdg_close = shadow[slot_of(16'h708)][23:0];
    cfg_out.safety.progress_limit = shadow[slot_of(16'h70C)][23:0];
    cfg_out.safety.pair_mask = shadow[slot_of(16'h710)][FAULT_W-1:0];
    cfg_out.safety.irq_mask = shadow[slot_of(16'h714)][FAULT_W-1:0];
    cfg_out.safety.lock = shadow[slot_of(16'h718)][0];
  end

endmodule
