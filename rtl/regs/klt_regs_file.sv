// Configuration register sets

module klt_regs_file
  import klt_pkg::*;
  import klt_regs_pkg::*;
#(
    parameter int unsigned WORDS     = CFG_WORDS,
    parameter int unsigned LOCK_SLOT = slot_of(16'h718)
) (
    input  logic                             clk,
    input  logic                             rst,
    // Host port
    input  logic                             host_we,
    input  logic [    SLOT_W-1:0]            host_slot,
    input  logic [     REG_W-1:0]            host_wdata,
    input  logic [REG_CODE_W-1:0]            host_flip,
    output logic [     REG_W-1:0]            host_rdata,
    // Commit passes
    input  logic                             stage_start,
    input  logic                             apply_start,
    input  logic                             cancel,
    input  logic                             locked,
    output logic                             pass_busy,
    output logic                             pass_done,
    output logic                             stage_failed,
    // Grant, repair and scrub
    input  logic                             grant_load,
    input  logic                             repair,
    input  logic                             scrub_enable,
    // Committed view
    output logic [     WORDS-1:0][REG_W-1:0] shadow,
    output logic                             reserve_lock,
    // Errors
    output logic                             ecc_config,
    output logic                             ecc_staging,
    output logic                             ecc_backup,
    output logic [           2:0]            corrected
);

  typedef logic [REG_CODE_W-1:0] code_t;
  typedef enum logic [1:0] {
    PASS_IDLE,
    PASS_STAGE,
    PASS_APPLY
  } pass_e;

  localparam int unsigned SLOTS = 1 << SLOT_W;
  localparam logic [SLOTS-1:0] LOCKABLE = SLOTS'(lockable_slots());
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(WORDS - 1);
  localparam logic [WORDS-1:0] FIRST_HOT = WORDS'(1);

  code_t working[WORDS];
  code_t backup[WORDS];
  code_t reserve[WORDS];
  code_t shadow_code[WORDS];
  code_t shadow_next[WORDS];
  code_t shadow_load[WORDS];
  code_t reset_code[WORDS];

  pass_e pass_q;
  logic [SLOT_W-1:0] walk_q;
  logic [WORDS-1:0] walk_hot_q;
  logic stage_failed_q;
  logic scrubbing;

  logic [REG_W-1:0] work_data, back_data, resv_data, shad_data;
  logic work_corr, back_corr, resv_corr, shad_corr;
  logic work_dbl, back_dbl, resv_dbl, shad_dbl;
  code_t work_fix, back_fix, resv_fix, shad_fix;
  code_t host_code, pass_code;
  code_t work_code, back_code, resv_code, shad_code, host_read_code;
  logic [WORDS-1:0] shadow_dbl_q;
  logic [WORDS-1:0] shadow_dbl_d;
  logic [WORDS-1:0][REG_W-1:0] shadow_dec;
  logic [WORDS-1:0][REG_W-1:0] shadow_load_dec;
  logic [WORDS-1:0] shadow_load_dbl;
  logic [WORDS-1:0] scrub_hit;
  logic shadow_scrub;
  code_t scrub_code;
  logic [REG_W-1:0] scrub_data;
  logic [WORDS-1:0] unused_shadow_corr;
  logic unused_host_corr, unused_host_dbl, unused_lock_corr, unused_lock_dbl;
  logic unused_lock_bits;
  logic [REG_W-1:0] lock_word;

  // Encode reset values
  for (genvar slot = 0; slot < WORDS; slot++) begin : g_reset
    klt_secded_enc #(
        .DATA_W (REG_W),
        .CHECK_W(REG_CHECK_W)
    ) u_reset_enc (
        .data(slot_reset(slot)),
        .code(reset_code[slot])
    );
  end

  // Select the walked slot of every set and the host slot. An AND-OR over the
  // real slots keeps the reads inside the arrays, which have no power-of-two
  // length. The walk is also kept one-hot, so the select needs no compare.
  always_comb begin
    host_read_code = '0;
    work_code = '0;
    back_code = '0;
    resv_code = '0;
    shad_code = '0;
    for (int unsigned slot = 0; slot < WORDS; slot++) begin
      if (walk_hot_q[slot]) begin
        work_code |= working[slot];
        back_code |= backup[slot];
        resv_code |= reserve[slot];
        shad_code |= shadow_code[slot];
      end
      if (host_slot == SLOT_W'(slot)) begin
        host_read_code |= working[slot];
      end
    end
  end

  // Decode the walked slot of every set
  klt_secded_dec #(
      .DATA_W (REG_W),
      .CHECK_W(REG_CHECK_W)
  ) u_work_dec (
      .code         (work_code),
      .data         (work_data),
      .corrected    (work_corr),
      .uncorrectable(work_dbl)
  );

  klt_secded_dec #(
      .DATA_W (REG_W),
      .CHECK_W(REG_CHECK_W)
  ) u_back_dec (
      .code         (back_code),
      .data         (back_data),
      .corrected    (back_corr),
      .uncorrectable(back_dbl)
  );

  klt_secded_dec #(
      .DATA_W (REG_W),
      .CHECK_W(REG_CHECK_W)
  ) u_resv_dec (
      .code         (resv_code),
      .data         (resv_data),
      .corrected    (resv_corr),
      .uncorrectable(resv_dbl)
  );

  klt_secded_dec #(
      .DATA_W (REG_W),
      .CHECK_W(REG_CHECK_W)
  ) u_shad_dec (
      .code         (shad_code),
      .data         (shad_data),
      .corrected    (shad_corr),
      .uncorrectable(shad_dbl)
  );

  // Re-encode corrected words
  klt_secded_enc #(
      .DATA_W (REG_W),
      .CHECK_W(REG_CHECK_W)
  ) u_work_enc (
      .data(work_data),
      .code(work_fix)
  );

  klt_secded_enc #(
      .DATA_W (REG_W),
      .CHECK_W(REG_CHECK_W)
  ) u_back_enc (
      .data(back_data),
      .code(back_fix)
  );

  klt_secded_enc #(
      .DATA_W (REG_W),
      .CHECK_W(REG_CHECK_W)
  ) u_resv_enc (
      .data(resv_data),
      .code(resv_fix)
  );

  klt_secded_enc #(
      .DATA_W (REG_W),
      .CHECK_W(REG_CHECK_W)
  ) u_shad_enc (
      .data(shad_data),
      .code(shad_fix)
  );

  klt_secded_enc #(
      .DATA_W (REG_W),
      .CHECK_W(REG_CHECK_W)
  ) u_host_enc (
      .data(host_wdata),
      .code(host_code)
  );

  // Read the working word for the host
  klt_secded_dec #(
      .DATA_W (REG_W),
      .CHECK_W(REG_CHECK_W)
  ) u_host_dec (
      .code         (host_read_code),
      .data         (host_rdata),
      .corrected    (unused_host_corr),
      .uncorrectable(unused_host_dbl)
  );

  // Read the committed lock bit

  klt_secded_dec #(
      .DATA_W (REG_W),
      .CHECK_W(REG_CHECK_W)
  ) u_lock_dec (
      .code         (reserve[LOCK_SLOT]),
      .data         (lock_word),
      .corrected    (unused_lock_corr),
      .uncorrectable(unused_lock_dbl)
  );

  assign reserve_lock = lock_word[0];
  assign unused_lock_bits = ^lock_word[REG_W-1:1];

  // Choose the word a pass writes from the re-encoded words, so the choice
  // comes after the encoders rather than before one
  always_comb begin
    pass_code = work_fix;
    if (pass_q == PASS_STAGE && work_dbl && locked && LOCKABLE[walk_q]) begin
      pass_code = resv_fix;
    end else if (pass_q == PASS_APPLY) begin
      pass_code = back_dbl ? work_fix : back_fix;
    end
  end

  assign scrubbing = (pass_q == PASS_IDLE) && scrub_enable;

  // Step the walk and the passes
  always_ff @(posedge clk) begin
    if (rst) begin
      pass_q <= PASS_IDLE;
      walk_q <= '0;
      walk_hot_q <= FIRST_HOT;
      stage_failed_q <= 1'b0;
    end else begin
      if (stage_start) begin
        pass_q <= PASS_STAGE;
        walk_q <= '0;
        walk_hot_q <= FIRST_HOT;
        stage_failed_q <= 1'b0;
      end else if (apply_start) begin
        pass_q <= PASS_APPLY;
        walk_q <= '0;
        walk_hot_q <= FIRST_HOT;
      end else if (pass_q != PASS_IDLE || scrubbing) begin
        walk_q <= (walk_q == LAST_SLOT) ? '0 : walk_q + 1'b1;
        walk_hot_q <= {walk_hot_q[WORDS-2:0], walk_hot_q[WORDS-1]};
        if (pass_q != PASS_IDLE && walk_q == LAST_SLOT) begin
          pass_q <= PASS_IDLE;
        end
      end
      if (pass_q == PASS_STAGE && work_dbl && !(locked && LOCKABLE[walk_q])) begin
        stage_failed_q <= 1'b1;
      end
    end
  end

  assign pass_busy = pass_q != PASS_IDLE;
  assign pass_done = pass_q != PASS_IDLE && walk_q == LAST_SLOT;
  assign stage_failed = stage_failed_q;

  // Update the working, backup and reserve sets
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int unsigned slot = 0; slot < WORDS; slot++) begin
        working[slot] <= reset_code[slot];
        backup[slot]  <= reset_code[slot];
        reserve[slot] <= reset_code[slot];
      end
    end else begin
      for (int unsigned slot = 0; slot < WORDS; slot++) begin
        if (walk_hot_q[slot]) begin
          // Scrub the walked slot
          if (scrubbing) begin
            if (work_corr) begin
              working[slot] <= work_fix;
            end else if (work_dbl && locked && LOCKABLE[slot] && !resv_dbl) begin
              working[slot] <= resv_fix;
            end
            if (back_corr) begin
              backup[slot] <= back_fix;
            end else if (back_dbl && !resv_dbl) begin
              backup[slot] <= resv_fix;
            end
            if (resv_corr) begin
              reserve[slot] <= resv_fix;
            end else if (resv_dbl && !back_dbl) begin
              reserve[slot] <= back_fix;
            end
          end

          // Copy through the passes
          if (pass_q == PASS_STAGE) begin
            backup[slot] <= pass_code;
            if (work_dbl && locked && LOCKABLE[slot]) begin
              working[slot] <= resv_fix;
            end
          end
          if (pass_q == PASS_APPLY) begin
            reserve[slot] <= pass_code;
            if (back_dbl || back_corr) begin
              backup[slot] <= pass_code;
            end
          end
        end
      end

      // Restore the backup after a cancelled commit
      if (cancel) begin
        for (int unsigned slot = 0; slot < WORDS; slot++) begin
          backup[slot] <= reserve[slot];
        end
      end

      // Host write wins over the scrubber
      if (host_we) begin
        working[host_slot] <= host_code ^ host_flip;
      end
    end
  end

  // Choose the scrub repair of the walked shadow word
  assign shadow_scrub = scrubbing && (shad_corr || (shad_dbl && !back_dbl));
  assign scrub_code   = shad_corr ? shad_fix : back_fix;
  assign scrub_data   = shad_corr ? shad_data : back_data;

  // Next shadow value
  always_comb begin
    for (int unsigned slot = 0; slot < WORDS; slot++) begin
      shadow_load[slot] = shadow_code[slot];
      scrub_hit[slot]   = 1'b0;
      if (grant_load) begin
        shadow_load[slot] = reserve[slot];
      end else if (repair && shadow_dbl_q[slot]) begin
        shadow_load[slot] = backup[slot];
      end else begin
        scrub_hit[slot] = shadow_scrub && walk_hot_q[slot];
      end
      shadow_next[slot] = scrub_hit[slot] ? scrub_code : shadow_load[slot];
    end
  end

  // Decode the next shadow value of every slot. A scrub repair writes a fresh
  // codeword, so its decoded data is taken straight from the scrub decoders to
  // keep the re-encode and a second decode off the walk path.
  for (genvar slot = 0; slot < WORDS; slot++) begin : g_shadow
    klt_secded_dec #(
        .DATA_W (REG_W),
        .CHECK_W(REG_CHECK_W)
    ) u_shadow_dec (
        .code         (shadow_load[slot]),
        .data         (shadow_load_dec[slot]),
        .corrected    (unused_shadow_corr[slot]),
        .uncorrectable(shadow_load_dbl[slot])
    );

    assign shadow_dec[slot]   = scrub_hit[slot] ? scrub_data : shadow_load_dec[slot];
    assign shadow_dbl_d[slot] = !scrub_hit[slot] && shadow_load_dbl[slot];
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int unsigned slot = 0; slot < WORDS; slot++) begin
        shadow_code[slot] <= reset_code[slot];
        shadow[slot] <= slot_reset(slot);
      end
      shadow_dbl_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < WORDS; slot++) begin
        shadow_code[slot] <= shadow_next[slot];
        shadow[slot] <= shadow_dec[slot];
      end
      shadow_dbl_q <= shadow_dbl_d;
    end
  end

  // Report errors
  always_comb begin
    ecc_config  = |shadow_dbl_q;
    ecc_staging = (pass_q == PASS_STAGE || scrubbing) && work_dbl;
    ecc_backup  = (scrubbing && (back_dbl || resv_dbl)) || (pass_q == PASS_APPLY && back_dbl);
    corrected   = '0;
    if (scrubbing) begin
      corrected = 3'(work_corr) + 3'(back_corr) + 3'(resv_corr) + 3'(shad_corr);
    end else if (pass_q == PASS_STAGE) begin
      corrected = 3'(work_corr);
    end else if (pass_q == PASS_APPLY) begin
      corrected = 3'(back_corr);
    end
  end

endmodule
