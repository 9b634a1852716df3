// Shadow atomicity proof harness

module klt_regs_formal
  import klt_pkg::*;
  import klt_regs_pkg::*;
#(
    parameter int unsigned WORDS = 4
) (
    input logic              clk,
    input logic              host_we,
    input logic              host_re,
    input logic [SLOT_W-1:0] host_slot,
    input logic [ REG_W-1:0] host_wdata,
    input logic              stage_start,
    input logic              apply_start,
    input logic              cancel,
    input logic              locked,
    input logic              grant_load,
    input logic              repair,
    input logic              scrub_enable,
    input logic              staged,
    input logic              pass_waiting
);

  logic rst;
  logic started = 1'b0;
  logic pass_busy, pass_done, stage_failed, quiet, host_ready, reserve_lock;
  logic ecc_config, ecc_staging, ecc_backup;
  logic [2:0] corrected;
  logic [REG_W-1:0] host_rdata;
  logic [WORDS-1:0][REG_W-1:0] shadow, shadow_before;
  logic [WORDS-1:0][REG_W-1:0] reserve_data, reserve_before;
  logic changed_by_grant, changed_by_repair, applying;

  // Reset in the first cycle only
  assign rst = !started;
  always_ff @(posedge clk) started <= 1'b1;

  klt_regs_file #(
      .WORDS    (WORDS),
      .LOCK_SLOT(WORDS - 1)
  ) u_file (
      .clk         (clk),
      .rst         (rst),
      .host_we     (host_we),
      .host_re     (host_re),
      .host_slot   (host_slot),
      .host_wdata  (host_wdata),
      .host_flip   ('0),
      .host_rdata  (host_rdata),
      .host_ready  (host_ready),
      .stage_start (stage_start),
      .apply_start (apply_start),
      .cancel      (cancel),
      .locked      (locked),
      .pass_busy   (pass_busy),
      .pass_done   (pass_done),
      .stage_failed(stage_failed),
      .quiet       (quiet),
      .pass_waiting(pass_waiting),
      .grant_load  (grant_load),
      .repair      (repair),
      .scrub_enable(scrub_enable),
      .staged      (staged),
      .shadow      (shadow),
      .reserve_lock(reserve_lock),
      .ecc_config  (ecc_config),
      .ecc_staging (ecc_staging),
      .ecc_backup  (ecc_backup),
      .corrected   (corrected)
  );

  // Decode the reserve as the shadow would take it
  for (genvar slot = 0; slot < WORDS; slot++) begin : g_reserve
    klt_secded_dec #(
        .DATA_W (REG_W),
        .CHECK_W(REG_CHECK_W)
    ) u_dec (
        .code         (u_file.reserve[slot]),
        .data         (reserve_data[slot]),
        .corrected    (),
        .uncorrectable()
    );
  end

  // Keep the register block's own rules on the requests
  always_comb begin
    assume (host_slot < SLOT_W'(WORDS));
    assume (!(host_we && host_re));
    if (!host_ready) assume (!host_we && !host_re);
    if (pass_busy) begin
      assume (!host_we);
      assume (!stage_start && !apply_start && !cancel);
    end

    // A grant may meet a stage pass or a restore walk, which leave the reserve alone
    if (u_file.mode_q == 3'd3 || u_file.mode_q == 3'd5) assume (!grant_load);
    if (!quiet) assume (!stage_start && !apply_start && !cancel && !repair);
    assume (2'(stage_start) + 2'(apply_start) + 2'(cancel) + 2'(repair) <= 2'd1);

    // No upsets: every stored word is a codeword, which the SECDED proofs cover
    assume (!u_file.work_corr && !u_file.work_dbl && !u_file.back_corr && !u_file.back_dbl);
    assume (!u_file.work_corr_q && !u_file.work_dbl_q && !u_file.back_corr_q && !u_file.back_dbl_q);
    assume (!u_file.resv_corr && !u_file.resv_dbl && !u_file.shad_corr && !u_file.shad_dbl);
    assume (u_file.shadow_dbl_d == '0);
  end

  always_ff @(posedge clk) begin
    shadow_before <= shadow;
    reserve_before <= reserve_data;
    changed_by_grant <= grant_load;
    changed_by_repair <= repair;
    applying <= u_file.mode_q == 3'd3;
  end

  // The shadow changes only at a grant or a repair, a grant loads the whole reserve, and
  // only an apply pass, which follows a clean stage pass, writes the reserve
  always_ff @(posedge clk) begin
    if (started && !rst && $past(started)) begin
      if (!changed_by_grant && !changed_by_repair) assert (shadow == shadow_before);
      if (changed_by_grant) assert (shadow == reserve_before);
      if (!applying) assert (reserve_data == reserve_before);
    end
  end

endmodule
