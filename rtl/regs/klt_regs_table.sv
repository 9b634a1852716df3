// Table staging and backup copies

module klt_regs_table
  import klt_pkg::*;
#(
    parameter  int unsigned              LANES      = 8,
    parameter  int unsigned              BANKS      = 8,
    parameter  int unsigned              BANK_WORDS = 273,
    parameter  int unsigned              DATA_W     = 30,
    parameter  int unsigned              ADDR_W     = 9,
    parameter  bit                       RESET_RAMP = 1'b0,
    parameter  logic        [DATA_W-1:0] RESET_WORD = '0,
    localparam int unsigned              BANK_W     = $clog2(BANKS),
    localparam int unsigned              WORD_W     = $clog2(BANK_WORDS),
    localparam int unsigned              CODE_W     = DATA_W + RAM_CHECK_W
) (
    input  logic                           clk,
    input  logic                           rst,
    // Passes
    input  logic                           cmd_fill,
    input  logic                           cmd_stage,
    input  logic                           cmd_apply,
    input  logic                           cmd_restore,
    input  logic                           apply_fallback,
    output logic                           busy,
    output logic                           done,
    output logic                           stage_failed,
    // Host access, one cycle
    input  logic                           host_req,
    input  logic                           host_we,
    input  logic             [ BANK_W-1:0] host_bank,
    input  logic             [ WORD_W-1:0] host_addr,
    input  logic             [ DATA_W-1:0] host_wdata,
    input  logic             [ CODE_W-1:0] host_flip,
    output logic             [ DATA_W-1:0] host_rdata,
    // Scrubber
    input  logic                           scrub_enable,
    input  logic                           staged,
    // Active copy
           klt_tbl_if.master               tbl,
    // Errors
    output logic                           ecc_staging,
    output logic                           ecc_backup,
    output logic                           ecc_config,
    output logic                           backup_bad,
    output logic             [2*BANKS-1:0] corrected
);

  // Banks form GROUPS groups of LANES, a power of two each, so a transfer's
  // group is its low bits and its bank address the rest
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned GROUP_W = BANK_W - LANE_W;
  localparam int unsigned GROUPS = 1 << GROUP_W;
  localparam int unsigned XFERS = BANK_WORDS * GROUPS;
  localparam int unsigned XFER_W = $clog2(XFERS + 1);
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_W = $clog2(FIFO_DEPTH);
  localparam logic [WORD_W-1:0] LAST_WORD = WORD_W'(BANK_WORDS - 1);
  localparam klt_secded_pkg::columns_t COLUMNS = klt_secded_pkg::hsiao_columns(DATA_W, RAM_CHECK_W);

  typedef enum logic [2:0] {
    MODE_IDLE,
    MODE_FILL,
    MODE_STAGE,
    MODE_APPLY,
    MODE_RESTORE
  } mode_e;

  mode_e mode_q;
  logic [XFER_W-1:0] issue_q;
  logic [XFER_W-1:0] finish_q;
  logic read_q;
  logic [WORD_W-1:0] read_addr_q;
  logic [XFER_W-1:0] read_xfer_q;
  logic stage_failed_q;
  logic table_ready_q;
  logic apply_broken_q;

  // Bank ports
  logic [BANKS-1:0] stg_en, stg_we, bak_en, bak_we;
  logic [BANKS-1:0][WORD_W-1:0] stg_addr, bak_addr;
  logic [BANKS-1:0][CODE_W-1:0] stg_wcode, bak_wcode, stg_rcode, bak_rcode;
  logic [BANKS-1:0][CODE_W-1:0] stg_fix, bak_fix, reset_code, restore_code;
  logic [BANKS-1:0][DATA_W-1:0] stg_rdata, bak_rdata;
  logic [BANKS-1:0] stg_corr, stg_dbl, bak_corr, bak_dbl;
  logic [BANKS-1:0] bak_renew;
  logic [CODE_W-1:0] host_code;

  // Scrubber state
  logic scrub_read_q;
  logic [WORD_W-1:0] scrub_addr_q;
  logic scrub_read;
  logic scrub_fix;
  logic scrub_chain;
  logic [WORD_W-1:0] scrub_addr_next;

  // Host read bank
  logic [BANK_W-1:0] host_bank_q;

  // Apply queue
  logic [FIFO_DEPTH-1:0][XFER_W-1:0] fifo_xfer;
  logic [FIFO_DEPTH-1:0][LANES-1:0][DATA_W-1:0] fifo_data;
  logic [FIFO_W-1:0] fifo_head_q, fifo_tail_q;
  logic [FIFO_W:0] fifo_count_q;
  logic fifo_push, fifo_pop;
  logic [LANES-1:0][DATA_W-1:0] apply_data;
  logic apply_bad;

  // Restore returns
  logic [XFER_W-1:0] return_q;
  logic apply_issue;
  logic cmd_any;

  // Refuse a bank count or lane count that is not a power of two
  if (BANKS != (1 << BANK_W) || LANES != (1 << LANE_W) || LANES > BANKS) begin : g_geometry_error
    $error("klt_regs_table: BANKS and LANES must be powers of two with LANES at most BANKS");
  end

  // Reset content of one word
  function automatic logic [DATA_W-1:0] reset_word(int unsigned bank, logic [WORD_W-1:0] addr);
    int unsigned word;
    logic [DATA_W-1:0] value;
    if (!RESET_RAMP) return RESET_WORD;
    word = int'(addr) * BANKS + bank;
    value = '0;
    value[DATA_W/2-1:0] = (DATA_W / 2)'(8 * word);
    value[DATA_W-1:DATA_W/2] = (DATA_W / 2)'(8 * word + 4);
    return value;
  endfunction

  // Bank of a lane and bank address of a transfer
  function automatic logic [BANK_W-1:0] group_bank(logic [XFER_W-1:0] xfer, int unsigned lane);
    return BANK_W'(((int'(xfer) & (GROUPS - 1)) << LANE_W) + lane);
  endfunction

  function automatic logic [WORD_W-1:0] group_addr(logic [XFER_W-1:0] xfer);
    return WORD_W'(xfer >> GROUP_W);
  endfunction

  // Form the corrected codeword of a read word. The check bits of the stored
  // data are formed beside the decoder, and a corrected data bit then changes
  // them by its column, so the late correction passes an OR and not a parity
  // tree. The result equals the encoded decoder output.
  function automatic logic [CODE_W-1:0] fixed_code(logic [CODE_W-1:0] code,
                                                   logic [DATA_W-1:0] data);
    logic [DATA_W-1:0] flip;
    logic [RAM_CHECK_W-1:0] check;
    logic [RAM_CHECK_W-1:0] moved;
    flip  = data ^ code[DATA_W-1:0];
    check = '0;
    moved = '0;
    for (int unsigned column = 0; column < DATA_W; column++) begin
      check ^= COLUMNS[column][RAM_CHECK_W-1:0] & {RAM_CHECK_W{code[column]}};
      moved |= COLUMNS[column][RAM_CHECK_W-1:0] & {RAM_CHECK_W{flip[column]}};
    end
    return {check ^ moved, data};
  endfunction

  // Instantiate banks with their codecs
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    klt_ram_sp #(
        .DEPTH(BANK_WORDS),
        .WIDTH(CODE_W)
    ) u_staging (
        .clk  (clk),
        .en   (stg_en[bank]),
        .we   (stg_we[bank]),
        .addr (stg_addr[bank]),
        .wdata(stg_wcode[bank]),
        .rdata(stg_rcode[bank])
    );

    klt_ram_sp #(
        .DEPTH(BANK_WORDS),
        .WIDTH(CODE_W)
    ) u_backup (
        .clk  (clk),
        .en   (bak_en[bank]),
        .we   (bak_we[bank]),
        .addr (bak_addr[bank]),
        .wdata(bak_wcode[bank]),
        .rdata(bak_rcode[bank])
    );

    klt_secded_enc #(
        .DATA_W (DATA_W),
        .CHECK_W(RAM_CHECK_W)
    ) u_reset_enc (
        .data(reset_word(bank, WORD_W'(issue_q))),
        .code(reset_code[bank])
    );

    klt_secded_enc #(
        .DATA_W (DATA_W),
        .CHECK_W(RAM_CHECK_W)
    ) u_restore_enc (
        .data(tbl.rdata[bank&(LANES-1)]),
        .code(restore_code[bank])
    );

    klt_secded_dec #(
        .DATA_W (DATA_W),
        .CHECK_W(RAM_CHECK_W)
    ) u_stg_dec (
        .code         (stg_rcode[bank]),
        .data         (stg_rdata[bank]),
        .corrected    (stg_corr[bank]),
        .uncorrectable(stg_dbl[bank])
    );

    klt_secded_dec #(
        .DATA_W (DATA_W),
        .CHECK_W(RAM_CHECK_W)
    ) u_bak_dec (
        .code         (bak_rcode[bank]),
        .data         (bak_rdata[bank]),
        .corrected    (bak_corr[bank]),
        .uncorrectable(bak_dbl[bank])
    );

    assign stg_fix[bank] = fixed_code(stg_rcode[bank], stg_rdata[bank]);
    assign bak_fix[bank] = fixed_code(bak_rcode[bank], bak_rdata[bank]);

    // Select whole codewords, by this bank's own request and checks only
    always_comb begin
      if (mode_q == MODE_FILL) begin
        stg_wcode[bank] = reset_code[bank];
      end else if (host_req && host_bank == BANK_W'(bank)) begin
        stg_wcode[bank] = host_code ^ host_flip;
      end else begin
        stg_wcode[bank] = stg_fix[bank];
      end
    end

    // Poison a restored word whose active copy was lost, so it stays
    // detectable. A scrub renews a bad backup word from staging.
    always_comb begin
      case (mode_q)
        MODE_FILL: bak_wcode[bank] = reset_code[bank];
        MODE_RESTORE: begin
          bak_wcode[bank] = restore_code[bank] ^
              ((tbl.rvalid && tbl.rerror[bank&(LANES-1)]) ? CODE_W'(3) : '0);
        end
        MODE_STAGE: bak_wcode[bank] = stg_fix[bank];
        default: bak_wcode[bank] = bak_dbl[bank] ? stg_fix[bank] : bak_fix[bank];
      endcase
    end
  end

  klt_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(RAM_CHECK_W)
  ) u_host_enc (
      .data(host_wdata),
      .code(host_code)
  );

  // Scrub when nothing else uses the banks
  assign cmd_any = cmd_fill || cmd_stage || cmd_apply || cmd_restore;
  assign scrub_read = scrub_enable && mode_q == MODE_IDLE && !host_req && !scrub_read_q && !cmd_any;
  assign scrub_fix = scrub_read_q && mode_q == MODE_IDLE && !host_req;
  assign scrub_addr_next = (scrub_addr_q == LAST_WORD) ? '0 : scrub_addr_q + 1'b1;

  // While a staged table waits for its apply pass, the backup holds the staging
  // content, so a bad backup word is rewritten from staging and not from the
  // active copy
  assign bak_renew = staged ? (bak_dbl & ~stg_dbl) : '0;

  // Read the next address in a step that has nothing to write back
  assign scrub_chain = scrub_fix && scrub_enable && !cmd_any && !(|stg_corr) && !(|bak_corr) &&
      !(|bak_renew);

  // Drive the bank ports
  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      stg_en[bank]   = 1'b0;
      stg_we[bank]   = 1'b0;
      stg_addr[bank] = scrub_addr_q;
      bak_en[bank]   = 1'b0;
      bak_we[bank]   = 1'b0;
      bak_addr[bank] = scrub_addr_q;
      case (mode_q)
        MODE_FILL: begin
          stg_en[bank]   = 1'b1;
          stg_we[bank]   = 1'b1;
          stg_addr[bank] = WORD_W'(issue_q);
          bak_en[bank]   = 1'b1;
          bak_we[bank]   = 1'b1;
          bak_addr[bank] = WORD_W'(issue_q);
        end
        MODE_STAGE: begin
          stg_en[bank]   = issue_q < XFER_W'(BANK_WORDS);
          stg_addr[bank] = WORD_W'(issue_q);
          bak_en[bank]   = read_q;
          bak_we[bank]   = read_q;
          bak_addr[bank] = read_addr_q;
        end
        MODE_APPLY: begin
          stg_addr[bank] = group_addr(issue_q);
          bak_addr[bank] = group_addr(issue_q);
          if (apply_issue && group_bank(issue_q, bank & (LANES - 1)) == BANK_W'(bank)) begin
            stg_en[bank] = 1'b1;
            bak_en[bank] = 1'b1;
          end
        end
        MODE_RESTORE: begin
          bak_addr[bank] = group_addr(return_q);
          if (tbl.rvalid && group_bank(return_q, bank & (LANES - 1)) == BANK_W'(bank)) begin
            bak_en[bank] = 1'b1;
            bak_we[bank] = 1'b1;
          end
        end
        default: begin
          if (host_req && host_bank == BANK_W'(bank)) begin
            stg_en[bank]   = 1'b1;
            stg_we[bank]   = host_we;
            stg_addr[bank] = host_addr;
          end else if (scrub_read) begin
            stg_en[bank] = 1'b1;
            bak_en[bank] = 1'b1;
          end else if (scrub_fix) begin
            // Write back this bank's word, or else read the next address, also
            // when another bank writes back, so that no port waits on the checks
            // of every bank. The read step after such a step reads it again.
            stg_en[bank] = 1'b1;
            stg_we[bank] = stg_corr[bank];
            if (!stg_corr[bank]) stg_addr[bank] = scrub_addr_next;
            bak_en[bank] = 1'b1;
            bak_we[bank] = bak_corr[bank] || bak_renew[bank];
            if (!bak_we[bank]) bak_addr[bank] = scrub_addr_next;
          end
        end
      endcase
    end
  end

  // Issue apply reads only when the queue has room
  assign apply_issue = mode_q == MODE_APPLY && issue_q < XFER_W'(XFERS) &&
      (fifo_count_q + (FIFO_W + 1)'(read_q)) < (FIFO_W + 1)'(FIFO_DEPTH);

  // Select decoded apply words
  always_comb begin
    apply_bad = 1'b0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [BANK_W-1:0] bank;
      bank = group_bank(read_xfer_q, lane);
      apply_data[lane] = bak_rdata[bank];
      if (bak_dbl[bank]) begin
        if (apply_fallback && !stg_dbl[bank]) begin
          apply_data[lane] = stg_rdata[bank];
        end else begin
          apply_bad = 1'b1;
        end
      end
    end
  end

  assign fifo_push = mode_q == MODE_APPLY && read_q;
  assign fifo_pop  = tbl.valid && tbl.ready && tbl.we;

  // Step the passes
  always_ff @(posedge clk) begin
    if (rst) begin
      mode_q <= MODE_IDLE;
      issue_q <= '0;
      finish_q <= '0;
      read_q <= 1'b0;
      read_addr_q <= '0;
      read_xfer_q <= '0;
      stage_failed_q <= 1'b0;
      table_ready_q <= 1'b0;
      apply_broken_q <= 1'b0;
      return_q <= '0;
      fifo_head_q <= '0;
      fifo_tail_q <= '0;
      fifo_count_q <= '0;
      scrub_read_q <= 1'b0;
      scrub_addr_q <= '0;
      host_bank_q <= '0;
    end else begin
      read_q <= 1'b0;
      host_bank_q <= host_req ? host_bank : host_bank_q;

      // Start a pass
      if (cmd_any) begin
        issue_q <= '0;
        finish_q <= '0;
        return_q <= '0;
        scrub_read_q <= 1'b0;
      end
      if (cmd_fill) begin
        mode_q <= MODE_FILL;
        table_ready_q <= 1'b0;
      end
      if (cmd_stage) begin
        mode_q <= MODE_STAGE;
        stage_failed_q <= 1'b0;
      end
      if (cmd_apply) begin
        mode_q <= MODE_APPLY;
        table_ready_q <= 1'b0;
        apply_broken_q <= 1'b0;
      end
      if (cmd_restore) begin
        mode_q <= MODE_RESTORE;
      end

      case (mode_q)
        MODE_FILL: begin
          issue_q <= issue_q + 1'b1;
          if (issue_q == XFER_W'(BANK_WORDS - 1)) begin
            mode_q <= MODE_IDLE;
          end
        end
        MODE_STAGE: begin
          if (issue_q < XFER_W'(BANK_WORDS)) begin
            read_q <= 1'b1;
            read_addr_q <= WORD_W'(issue_q);
            issue_q <= issue_q + 1'b1;
          end
          if (read_q && |stg_dbl) begin
            stage_failed_q <= 1'b1;
          end
          if (read_q && read_addr_q == LAST_WORD) begin
            mode_q <= MODE_IDLE;
          end
        end
        MODE_APPLY: begin
          if (apply_issue) begin
            read_q <= 1'b1;
            read_xfer_q <= issue_q;
            issue_q <= issue_q + 1'b1;
          end
          if (fifo_push && apply_bad) begin
            apply_broken_q <= 1'b1;
          end
          if (fifo_pop) begin
            finish_q <= finish_q + 1'b1;
            if (finish_q == XFER_W'(XFERS - 1)) begin
              mode_q <= MODE_IDLE;
              table_ready_q <= !apply_broken_q;
            end
          end
        end
        MODE_RESTORE: begin
          if (tbl.valid && tbl.ready) begin
            issue_q <= issue_q + 1'b1;
          end
          if (tbl.rvalid) begin
            return_q <= return_q + 1'b1;
            if (return_q == XFER_W'(XFERS - 1)) begin
              mode_q <= MODE_IDLE;
            end
          end
        end
        default: begin
          if (scrub_read) begin
            scrub_read_q <= 1'b1;
          end else if (scrub_read_q) begin
            scrub_read_q <= scrub_chain;
            if (scrub_fix) begin
              scrub_addr_q <= scrub_addr_next;
            end
          end
        end
      endcase

      // Keep the apply queue
      if (fifo_push) begin
        fifo_tail_q <= fifo_tail_q + 1'b1;
      end
      if (fifo_pop) begin
        fifo_head_q <= fifo_head_q + 1'b1;
      end
      fifo_count_q <= fifo_count_q + (FIFO_W + 1)'(fifo_push) - (FIFO_W + 1)'(fifo_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_push) begin
      fifo_xfer[fifo_tail_q] <= read_xfer_q;
      fifo_data[fifo_tail_q] <= apply_data;
    end
  end

  // Drive the active copy
  always_comb begin
    tbl.valid = 1'b0;
    tbl.we = 1'b0;
    tbl.addr = ADDR_W'(issue_q);
    tbl.wdata = fifo_data[fifo_head_q];
    tbl.table_ready = table_ready_q;
    if (mode_q == MODE_APPLY) begin
      tbl.valid = fifo_count_q != '0;
      tbl.we = 1'b1;
      tbl.addr = ADDR_W'(fifo_xfer[fifo_head_q]);
    end else if (mode_q == MODE_RESTORE) begin
      tbl.valid = issue_q < XFER_W'(XFERS);
    end
  end

  assign busy = mode_q != MODE_IDLE;
  assign done = (mode_q == MODE_FILL && issue_q == XFER_W'(BANK_WORDS - 1)) ||
      (mode_q == MODE_STAGE && read_q && read_addr_q == LAST_WORD) ||
      (mode_q == MODE_APPLY && fifo_pop && finish_q == XFER_W'(XFERS - 1)) ||
      (mode_q == MODE_RESTORE && tbl.rvalid && return_q == XFER_W'(XFERS - 1));
  assign stage_failed = stage_failed_q;
  assign host_rdata = stg_rdata[host_bank_q];

  // Report errors. A pass leaves a corrected word as stored, so the scrubber
  // finds it again; only the scrubber's write-back counts a correction.
  always_comb begin
    ecc_staging = 1'b0;
    ecc_backup  = 1'b0;
    ecc_config  = mode_q == MODE_RESTORE && tbl.rvalid && |tbl.rerror;
    backup_bad  = 1'b0;
    corrected   = '0;
    if (mode_q == MODE_STAGE && read_q) begin
      ecc_staging = |stg_dbl;
    end
    if (fifo_push) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        ecc_backup |= bak_dbl[group_bank(read_xfer_q, lane)];
      end
    end
    if (scrub_fix) begin
      ecc_staging = |stg_dbl;
      ecc_backup  = |bak_dbl;
      backup_bad  = |bak_dbl && !staged;
      corrected   = {bak_corr, stg_corr};
    end
  end

endmodule
