// Configuration register sets

module klt_regs_file
  import klt_pkg::*;
  import klt_regs_pkg::*;
#(
    parameter  int unsigned WORDS     = CFG_WORDS,
    parameter  int unsigned LOCK_SLOT = slot_of(16'h718),
    localparam int unsigned ADDR_W    = $clog2(WORDS)
) (
    input  logic                             clk,
    input  logic                             rst,
    // Host port
    input  logic                             host_we,
    input  logic                             host_re,
    input  logic [    SLOT_W-1:0]            host_slot,
    input  logic [     REG_W-1:0]            host_wdata,
    input  logic [REG_CODE_W-1:0]            host_flip,
    output logic [     REG_W-1:0]            host_rdata,
    output logic                             host_ready,
    // Commit passes
    input  logic                             stage_start,
    input  logic                             apply_start,
    input  logic                             cancel,
    input  logic                             locked,
    output logic                             pass_busy,
    output logic                             pass_done,
    output logic                             stage_failed,
    output logic                             quiet,
    input  logic                             pass_waiting,
    // Grant, repair and scrub
    input  logic                             grant_load,
    input  logic                             repair,
    input  logic                             scrub_enable,
    input  logic                             staged,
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
  typedef enum logic [2:0] {
    MODE_INIT,
    MODE_IDLE,
    MODE_STAGE,
    MODE_APPLY,
    MODE_RESTORE,
    MODE_REPAIR
  } mode_e;
  typedef enum logic [1:0] {
    STEP_READ,
    STEP_DECODE,
    STEP_WRITE
  } step_e;
  typedef enum logic [1:0] {
    MOVE_HOLD,
    MOVE_NEXT,
    MOVE_FIRST,
    MOVE_LAST
  } move_e;

  localparam int unsigned SLOTS = 1 << SLOT_W;
  localparam logic [SLOTS-1:0] LOCKABLE = SLOTS'(lockable_slots());
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(WORDS - 1);
  localparam logic [WORDS-1:0] FIRST_HOT = WORDS'(1);

  code_t reserve[WORDS];
  code_t shadow_code[WORDS];
  code_t shadow_next[WORDS];
  code_t shadow_load[WORDS];
  code_t reset_code[WORDS];

  // Walk state
  mode_e mode_q;
  step_e step_q;
  logic [SLOT_W-1:0] walk_q;
  logic [SLOT_W-1:0] walk_next;
  logic [WORDS-1:0] walk_hot_q;
  logic [WORDS-1:0] walk_hot_d;
  logic [WORDS-1:0] walk_hot_next;
  move_e walk_move;
  logic stage_failed_q;
  logic host_hit_q;
  logic sweeping;
  logic last_slot;
  logic host_port;
  logic start_any;
  logic issue;
  logic chain;
  logic stall;
  logic complete;
  logic held;

  // Commit pass pipeline
  logic streaming;
  logic full_q;
  logic pending_q;
  logic [SLOT_W-1:0] read_slot_q;
  logic [SLOT_W-1:0] pending_slot_q;
  logic load;
  logic squash;
  logic stream_read;

  // RAM ports
  logic work_en, work_we, back_en, back_we;
  logic [ADDR_W-1:0] work_addr, back_addr;
  code_t work_wcode, back_wcode, work_rcode, back_rcode;

  // Read words, decoded and registered
  logic [REG_W-1:0] work_data, back_data;
  logic work_corr, back_corr, work_dbl, back_dbl;
  code_t work_fix, back_fix;
  code_t work_fix_q, back_fix_q;
  logic work_corr_q, back_corr_q, work_dbl_q, back_dbl_q;
  logic [REG_W-1:0] back_data_q;

  // Flop words of the walked slot
  code_t resv_code, shad_code, reset_walk;
  code_t resv_hold, shad_hold;
  code_t resv_step, shad_step, reset_step;
  code_t shad_load_walk;
  logic  shadow_dbl_walk;
  logic  scrub_walk;
  logic [REG_W-1:0] resv_data, shad_data;
  logic resv_corr, shad_corr, resv_dbl, shad_dbl;
  logic [REG_W-1:0] step_data, first_data, last_data;
  logic step_corr, first_corr, last_corr, step_dbl, first_dbl, last_dbl;
  code_t resv_fix, shad_fix;

  // Writes of a completed step
  logic lock_fix;
  logic work_write, back_write, resv_write, shad_write;
  code_t work_code, back_code, resv_next, shad_next;
  logic [REG_W-1:0] shad_next_data;
  code_t host_code;

  // Shadow decoders
  logic [WORDS-1:0] shadow_dbl_q;
  logic [WORDS-1:0] shadow_dbl_d;
  logic [WORDS-1:0][REG_W-1:0] shadow_dec;
  logic [WORDS-1:0][REG_W-1:0] shadow_load_dec;
  logic [WORDS-1:0] shadow_load_dbl;
  logic [WORDS-1:0] scrub_hit;
  logic [WORDS-1:0] unused_shadow_corr;
  logic unused_lock_corr, unused_lock_dbl;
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

  // Working and backup sets
  klt_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(REG_CODE_W)
  ) u_working (
      .clk  (clk),
      .en   (work_en),
      .we   (work_we),
      .addr (work_addr),
      .wdata(work_wcode),
      .rdata(work_rcode)
  );

  klt_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(REG_CODE_W)
  ) u_backup (
      .clk  (clk),
      .en   (back_en),
      .we   (back_we),
      .addr (back_addr),
      .wdata(back_wcode),
      .rdata(back_rcode)
  );

  // Decode the RAM words
  klt_secded_dec #(
      .DATA_W (REG_W),
      .CHECK_W(REG_CHECK_W)
  ) u_work_dec (
      .code         (work_rcode),
      .data         (work_data),
      .corrected    (work_corr),
      .uncorrectable(work_dbl)
  );

  klt_secded_dec #(
      .DATA_W (REG_W),
      .CHECK_W(REG_CHECK_W)
  ) u_back_dec (
      .code         (back_rcode),
      .data         (back_data),
      .corrected    (back_corr),
      .uncorrectable(back_dbl)
  );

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

  assign host_rdata = work_data;

  // Register the flop words of the walked slot, chosen a cycle ahead by the
  // walk's next move, so that the scrub decode does not wait for a select of
  // every slot. An AND-OR over the real slots keeps the reads inside the
  // arrays, which have no power-of-two length.
  assign walk_hot_next = {walk_hot_q[WORDS-2:0], walk_hot_q[WORDS-1]};

  always_comb begin
    resv_step = '0;
    shad_step = '0;
    reset_step = '0;
    shad_load_walk = '0;
    shadow_dbl_walk = 1'b0;
    for (int unsigned slot = 0; slot < WORDS; slot++) begin
      if (walk_hot_next[slot]) begin
        resv_step |= reserve[slot];
        shad_step |= shadow_load[slot];
        reset_step |= reset_code[slot];
      end
      if (walk_hot_q[slot]) begin
        shad_load_walk |= shadow_load[slot];
        shadow_dbl_walk |= shadow_dbl_q[slot];
      end
    end
  end

  // The walked slot keeps its words unless this step writes them
  assign scrub_walk = complete && sweeping && shad_write && !grant_load &&
      !(repair && shadow_dbl_walk);
  assign resv_hold = (complete && resv_write) ? resv_next : resv_code;
  assign shad_hold = scrub_walk ? shad_next : shad_load_walk;

  always_ff @(posedge clk) begin
    if (rst) begin
      resv_code  <= reset_code[0];
      shad_code  <= reset_code[0];
      reset_walk <= reset_code[0];
    end else begin
      case (walk_move)
        MOVE_NEXT: begin
          resv_code  <= resv_step;
          shad_code  <= shad_step;
          reset_walk <= reset_step;
        end
        MOVE_FIRST: begin
          resv_code  <= (complete && resv_write && walk_hot_q[0]) ? resv_next : reserve[0];
          shad_code  <= shadow_next[0];
          reset_walk <= reset_code[0];
        end
        MOVE_LAST: begin
          resv_code  <= (complete && resv_write && walk_hot_q[WORDS-1]) ? resv_next
                                                                       : reserve[WORDS-1];
          shad_code <= shadow_next[WORDS-1];
          reset_walk <= reset_code[WORDS-1];
        end
        default: begin
          resv_code <= resv_hold;
          shad_code <= shad_hold;
        end
      endcase
    end
  end

  // Decode the reserve word of the walked slot with the moves of resv_code, so
  // that its flags come from flops and the write decisions of a step, which
  // fan out to every slot, do not wait for a decoder. A word that the step
  // writes is a fresh codeword, whose data is its low bits.
  klt_secded_dec #(
      .DATA_W (REG_W),
      .CHECK_W(REG_CHECK_W)
  ) u_step_dec (
      .code         (resv_step),
      .data         (step_data),
      .corrected    (step_corr),
      .uncorrectable(step_dbl)
  );

  klt_secded_dec #(
      .DATA_W (REG_W),
      .CHECK_W(REG_CHECK_W)
  ) u_first_dec (
      .code         (reserve[0]),
      .data         (first_data),
      .corrected    (first_corr),
      .uncorrectable(first_dbl)
  );

  klt_secded_dec #(
      .DATA_W (REG_W),
      .CHECK_W(REG_CHECK_W)
  ) u_last_dec (
      .code         (reserve[WORDS-1]),
      .data         (last_data),
      .corrected    (last_corr),
      .uncorrectable(last_dbl)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      resv_data <= slot_reset(0);
      resv_corr <= 1'b0;
      resv_dbl  <= 1'b0;
    end else begin
      case (walk_move)
        MOVE_NEXT: begin
          resv_data <= step_data;
          resv_corr <= step_corr;
          resv_dbl  <= step_dbl;
        end
        MOVE_FIRST: begin
          resv_data <= first_data;
          resv_corr <= first_corr;
          resv_dbl  <= first_dbl;
          if (complete && resv_write && walk_hot_q[0]) begin
            resv_data <= resv_next[REG_W-1:0];
            resv_corr <= 1'b0;
            resv_dbl  <= 1'b0;
          end
        end
        MOVE_LAST: begin
          resv_data <= last_data;
          resv_corr <= last_corr;
          resv_dbl  <= last_dbl;
          if (complete && resv_write && walk_hot_q[WORDS-1]) begin
            resv_data <= resv_next[REG_W-1:0];
            resv_corr <= 1'b0;
            resv_dbl  <= 1'b0;
          end
        end
        default: begin
          if (complete && resv_write) begin
            resv_data <= resv_next[REG_W-1:0];
            resv_corr <= 1'b0;
            resv_dbl  <= 1'b0;
          end
        end
      endcase
    end
  end

  klt_secded_dec #(
      .DATA_W (REG_W),
      .CHECK_W(REG_CHECK_W)
  ) u_shad_dec (
      .code         (shad_code),
      .data         (shad_data),
      .corrected    (shad_corr),
      .uncorrectable(shad_dbl)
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

  // Step the walk. The host owns the working RAM port in every cycle in which
  // it asks for it, and a pass or the scrubber waits for the next free cycle.
  assign sweeping = mode_q == MODE_IDLE || mode_q == MODE_REPAIR;
  assign last_slot = walk_q == LAST_SLOT;
  assign walk_next = last_slot ? '0 : walk_q + 1'b1;
  assign host_port = host_we || host_re;
  assign start_any = stage_start || apply_start || cancel || repair;
  assign streaming = mode_q == MODE_STAGE || mode_q == MODE_APPLY;
  assign issue = step_q == STEP_READ && !host_port && !start_any &&
      (mode_q == MODE_REPAIR || (mode_q == MODE_IDLE && scrub_enable && !pass_waiting));
  assign lock_fix = locked && LOCKABLE[walk_q];

  // Choose the writes of the walked slot
  always_comb begin
    work_write = 1'b0;
    back_write = 1'b0;
    resv_write = 1'b0;
    shad_write = 1'b0;
    work_code = work_fix_q;
    back_code = back_fix_q;
    resv_next = back_fix_q;
    shad_next = shad_fix;
    shad_next_data = shad_data;
    case (mode_q)
      MODE_STAGE: begin
        back_write = 1'b1;
        back_code  = (work_dbl_q && lock_fix) ? resv_fix : work_fix_q;
        work_write = work_corr_q || (work_dbl_q && lock_fix);
        work_code  = work_corr_q ? work_fix_q : resv_fix;
      end
      MODE_APPLY: begin
        resv_write = 1'b1;
        resv_next  = back_dbl_q ? work_fix_q : back_fix_q;
        back_write = back_dbl_q || back_corr_q;
        back_code  = resv_next;
      end
      MODE_IDLE, MODE_REPAIR: begin
        work_write = !host_hit_q && (work_corr_q || (work_dbl_q && lock_fix && !resv_dbl));
        work_code  = work_corr_q ? work_fix_q : resv_fix;
        // A staged backup holds the working set, not the reserve, until the
        // apply pass, which rewrites every reserve word from it
        if (staged) begin
          back_write = back_corr_q || (back_dbl_q && !work_dbl_q);
          back_code  = back_corr_q ? back_fix_q : work_fix_q;
        end else begin
          back_write = back_corr_q || (back_dbl_q && !resv_dbl);
          back_code  = back_corr_q ? back_fix_q : resv_fix;
        end
        resv_write = resv_corr || (resv_dbl && !back_dbl_q && !staged);
        resv_next  = resv_corr ? resv_fix : back_fix_q;
        shad_write = shad_corr || (shad_dbl && !(resv_dbl && (back_dbl_q || staged)));
        if (!shad_corr) begin
          shad_next = resv_dbl ? back_fix_q : resv_fix;
          shad_next_data = resv_dbl ? back_data_q : resv_data;
        end
      end
      default: ;
    endcase
  end

  // Finish a step unless the host holds the working port it needs
  assign held = streaming ? full_q : step_q == STEP_WRITE;
  assign stall = held && work_write && host_port;
  assign complete = held && !stall;

  // Read the next slot of a sweep in the finishing cycle of a step, where the ports allow
  always_comb begin
    chain = complete && !host_port && !start_any && !work_write && !back_write;
    case (mode_q)
      MODE_REPAIR: chain = chain && !last_slot;
      MODE_IDLE: chain = chain && scrub_enable && !pass_waiting;
      default: chain = 1'b0;
    endcase
  end

  // A commit pass reads one slot a cycle while the ports are free. A read word
  // that cannot move on while the host holds the port is lost, because the
  // host read replaces the RAM output, so its slot is read again.
  assign load = streaming && pending_q && (!full_q || complete);
  assign squash = streaming && pending_q && !load;
  assign stream_read = streaming && read_slot_q != SLOT_W'(WORDS) && !host_port && !squash &&
      !(complete && (work_write || (mode_q == MODE_APPLY && back_write)));

  // Drive the working RAM
  always_comb begin
    work_en = 1'b0;
    work_we = 1'b0;
    work_addr = ADDR_W'(walk_q);
    work_wcode = work_code;
    if (host_port) begin
      work_en = 1'b1;
      work_we = host_we;
      work_addr = ADDR_W'(host_slot);
      work_wcode = host_code ^ host_flip;
    end else if (mode_q == MODE_INIT) begin
      work_en = 1'b1;
      work_we = 1'b1;
      work_wcode = reset_walk;
    end else if (complete && work_write) begin
      work_en = 1'b1;
      work_we = 1'b1;
    end else if (issue) begin
      work_en = 1'b1;
    end else if (chain) begin
      work_en   = 1'b1;
      work_addr = ADDR_W'(walk_next);
    end else if (stream_read) begin
      work_en   = 1'b1;
      work_addr = ADDR_W'(read_slot_q);
    end
  end

  // Drive the backup RAM
  always_comb begin
    back_en = 1'b0;
    back_we = 1'b0;
    back_addr = ADDR_W'(walk_q);
    back_wcode = back_code;
    if (mode_q == MODE_INIT) begin
      back_en = 1'b1;
      back_we = 1'b1;
      back_wcode = reset_walk;
    end else if (mode_q == MODE_RESTORE) begin
      back_en = 1'b1;
      back_we = 1'b1;
      back_wcode = resv_code;
    end else if (complete && back_write) begin
      back_en = 1'b1;
      back_we = 1'b1;
    end else if (issue) begin
      back_en = 1'b1;
    end else if (chain) begin
      back_en   = 1'b1;
      back_addr = ADDR_W'(walk_next);
    end else if (stream_read && mode_q == MODE_APPLY) begin
      back_en   = 1'b1;
      back_addr = ADDR_W'(read_slot_q);
    end
  end

  // Move the one-hot walk with walk_q
  always_comb begin
    if (cancel || repair) begin
      walk_move = MOVE_FIRST;
    end else if (stage_start || apply_start) begin
      walk_move = MOVE_LAST;
    end else if (mode_q == MODE_INIT || mode_q == MODE_RESTORE) begin
      walk_move = MOVE_NEXT;
    end else if (streaming) begin
      walk_move = load ? MOVE_NEXT : MOVE_HOLD;
    end else begin
      walk_move = complete ? MOVE_NEXT : MOVE_HOLD;
    end
    case (walk_move)
      MOVE_NEXT:  walk_hot_d = walk_hot_next;
      MOVE_FIRST: walk_hot_d = FIRST_HOT;
      MOVE_LAST:  walk_hot_d = {FIRST_HOT[0], FIRST_HOT[WORDS-1:1]};
      default:    walk_hot_d = walk_hot_q;
    endcase
  end

  // Step the passes and the scrubber
  always_ff @(posedge clk) begin
    if (rst) begin
      mode_q <= MODE_INIT;
      step_q <= STEP_READ;
      walk_q <= '0;
      walk_hot_q <= FIRST_HOT;
      stage_failed_q <= 1'b0;
      host_hit_q <= 1'b0;
      full_q <= 1'b0;
      pending_q <= 1'b0;
      read_slot_q <= '0;
      pending_slot_q <= '0;
    end else begin
      walk_hot_q <= walk_hot_d;
      if (host_we && host_slot == walk_q) begin
        host_hit_q <= 1'b1;
      end

      // A commit pass starts one slot before the first, because every load steps the walk
      if (stage_start || apply_start) begin
        walk_q <= LAST_SLOT;
        step_q <= STEP_READ;
        full_q <= 1'b0;
        pending_q <= 1'b0;
        read_slot_q <= '0;
      end
      if (cancel || repair) begin
        walk_q <= '0;
        step_q <= STEP_READ;
      end
      if (stage_start) begin
        mode_q <= MODE_STAGE;
        stage_failed_q <= 1'b0;
      end else if (apply_start) begin
        mode_q <= MODE_APPLY;
      end else if (cancel) begin
        mode_q <= MODE_RESTORE;
      end else if (repair) begin
        mode_q <= MODE_REPAIR;
      end else if (mode_q == MODE_INIT || mode_q == MODE_RESTORE) begin
        walk_q <= walk_next;
        if (last_slot) mode_q <= MODE_IDLE;
      end else if (streaming) begin
        pending_q <= stream_read;
        pending_slot_q <= read_slot_q;
        if (stream_read) read_slot_q <= read_slot_q + 1'b1;
        if (squash) read_slot_q <= pending_slot_q;
        if (complete) full_q <= 1'b0;
        if (load) begin
          full_q <= 1'b1;
          walk_q <= walk_next;
        end
        if (complete && last_slot) mode_q <= MODE_IDLE;
        if (complete && mode_q == MODE_STAGE && work_dbl_q && !lock_fix) stage_failed_q <= 1'b1;
      end else begin
        if (issue) begin
          step_q <= STEP_DECODE;
          host_hit_q <= 1'b0;
        end
        if (step_q == STEP_DECODE) begin
          step_q <= STEP_WRITE;
        end
        if (complete) begin
          walk_q <= walk_next;
          step_q <= chain ? STEP_DECODE : STEP_READ;
          host_hit_q <= 1'b0;
          if (last_slot && mode_q != MODE_IDLE) mode_q <= MODE_IDLE;
        end
      end
    end
  end

  // Register the decoded RAM words
  always_ff @(posedge clk) begin
    if (step_q == STEP_DECODE || load) begin
      work_fix_q  <= work_fix;
      work_corr_q <= work_corr;
      work_dbl_q  <= work_dbl;
      back_fix_q  <= back_fix;
      back_data_q <= back_data;
      back_corr_q <= back_corr && mode_q != MODE_STAGE;
      back_dbl_q  <= back_dbl && mode_q != MODE_STAGE;
    end
  end

  assign pass_busy = mode_q != MODE_IDLE;
  assign pass_done = ((mode_q == MODE_STAGE || mode_q == MODE_APPLY || mode_q == MODE_REPAIR) &&
                      complete && last_slot) || (mode_q == MODE_RESTORE && last_slot);
  assign stage_failed = stage_failed_q;
  // Offer a pass start only in the idle read step, where a waiting pass holds the
  // scrubber. A start in the write-back step would depend on this cycle's host
  // access, which comes too late for the repair load of every shadow word.
  assign quiet = mode_q == MODE_IDLE && step_q == STEP_READ;
  assign host_ready = mode_q != MODE_INIT;

  // Update the reserve
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int unsigned slot = 0; slot < WORDS; slot++) begin
        reserve[slot] <= reset_code[slot];
      end
    end else if (complete && resv_write) begin
      for (int unsigned slot = 0; slot < WORDS; slot++) begin
        if (walk_hot_q[slot]) reserve[slot] <= resv_next;
      end
    end
  end

  // Next shadow value, where a grant load and a repair win over a scrub write
  always_comb begin
    for (int unsigned slot = 0; slot < WORDS; slot++) begin
      shadow_load[slot] = shadow_code[slot];
      scrub_hit[slot]   = 1'b0;
      if (grant_load) begin
        shadow_load[slot] = reserve[slot];
      end else if (repair && shadow_dbl_q[slot]) begin
        shadow_load[slot] = reserve[slot];
      end else begin
        scrub_hit[slot] = complete && sweeping && shad_write && walk_hot_q[slot];
      end
      shadow_next[slot] = scrub_hit[slot] ? shad_next : shadow_load[slot];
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

    assign shadow_dec[slot]   = scrub_hit[slot] ? shad_next_data : shadow_load_dec[slot];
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

  // Report errors once per completed step
  always_comb begin
    ecc_config  = |shadow_dbl_q;
    ecc_staging = 1'b0;
    ecc_backup  = 1'b0;
    corrected   = '0;
    if (complete) begin
      case (mode_q)
        MODE_STAGE: begin
          ecc_staging = work_dbl_q;
          corrected   = 3'(work_corr_q);
        end
        MODE_APPLY: begin
          ecc_backup = back_dbl_q;
          corrected  = 3'(back_corr_q);
        end
        MODE_IDLE, MODE_REPAIR: begin
          ecc_staging = work_dbl_q && !host_hit_q;
          ecc_backup = back_dbl_q || resv_dbl;
          corrected = 3'(work_corr_q && work_write) + 3'(back_corr_q) + 3'(resv_corr) +
              3'(shad_corr);
        end
        default: ;
      endcase
    end
  end

endmodule
