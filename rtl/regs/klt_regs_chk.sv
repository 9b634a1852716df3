// Register block checks

module klt_regs_chk
  import klt_pkg::*;
  import klt_regs_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic pready,
    input logic pslverr,
    input logic busy,
    input logic config_write,
    input logic set_busy,
    input logic grant_load,
    input logic repair,
    input logic shadow_repair,
    input logic shadow_fault,
    input logic scrub_write,
    input logic applying,
    input logic [REG_CODE_W-1:0] reserve[CFG_WORDS],
    input cfg_t cfg_out,
    input logic shd_valid,
    input logic gam_valid,
    input logic table_idle,
    input logic host_write_walked,
    input logic write_back_stalled,
    input logic host_meets_pass,
    input logic pass_waits_step,
    input logic grant_meets_scrub,
    input logic repair_meets_scrub,
    input logic host_meets_table_scrub,
    input logic host_write_table_scrubbed,
    input logic host_waits_table_pass,
    input logic repair_during_commit,
    input logic commit_during_repair,
    input logic inj_applied
);

  // Transfers only inside an access, and none after a reset edge
  assert property (@(posedge clk) disable iff (rst) pready |-> psel && penable);
  assert property (@(posedge clk) rst |=> !pready);
  assert property (@(posedge clk) disable iff (rst) pslverr |-> pready);

  // Staging is never written while a commit is pending or running
  assert property (@(posedge clk) disable iff (rst) config_write |-> !busy);

  // The shadow set changes only at a grant or a repair, so a frame sees one set; a
  // double-bit upset changes it too, but is reported and recovered
  assert property (@(posedge clk) disable iff (rst)
                   !grant_load && !repair && !shadow_repair |=> $stable(
      cfg_out
  ) || shadow_fault);

  // Only an apply pass writes the committed set, apart from scrub repairs of upsets
  logic [CFG_WORDS-1:0][REG_CODE_W-1:0] reserve_bits;
  always_comb begin
    for (int unsigned slot = 0; slot < CFG_WORDS; slot++) reserve_bits[slot] = reserve[slot];
  end

  // Let a word change by at most two bits outside a pass: that is an upset, which the ECC reports
  logic [CFG_WORDS-1:0][REG_CODE_W-1:0] reserve_last;
  logic upsets_only;

  always_ff @(posedge clk) reserve_last <= reserve_bits;

  always_comb begin
    upsets_only = 1'b1;
    for (int unsigned slot = 0; slot < CFG_WORDS; slot++) begin
      if ($countones(reserve_bits[slot] ^ reserve_last[slot]) > 2) upsets_only = 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (rst) !applying && !shadow_fault |=> $stable(
      reserve_bits
  ) || $past(
      scrub_write
  ) || upsets_only);

  // Every unit sees one exposure count, never 0
  assert property (@(posedge clk) disable iff (rst)
                   cfg_out.hdr.exposures != 2'd0 &&
                   cfg_out.ingress.exposures == cfg_out.hdr.exposures &&
                   cfg_out.dma.exposures == cfg_out.hdr.exposures &&
                   cfg_out.frontend.linear_input == (cfg_out.hdr.exposures > 2'd1));

  // Bound the wait of a pass for the register scrubber
  logic [2:0] step_wait;

  always_ff @(posedge clk) begin
    if (rst || !pass_waits_step) step_wait <= '0;
    else if (step_wait != '1) step_wait <= step_wait + 1'b1;
  end

  assert property (@(posedge clk) disable iff (rst) pass_waits_step |-> step_wait < 3'd4);

  // A grant never loads a half-copied set
  assert property (@(posedge clk) disable iff (rst) grant_load |-> !set_busy);

  // Table ports are driven only by a pass
  assert property (@(posedge clk) disable iff (rst) (shd_valid || gam_valid) |-> !table_idle);

  // Requests that meet on one word or port
  c_host_write_walked :
  cover property (@(posedge clk) disable iff (rst) host_write_walked);
  c_write_back_stalled :
  cover property (@(posedge clk) disable iff (rst) write_back_stalled);
  c_host_meets_pass :
  cover property (@(posedge clk) disable iff (rst) host_meets_pass);
  c_pass_waits_step :
  cover property (@(posedge clk) disable iff (rst) pass_waits_step);
  c_grant_meets_scrub :
  cover property (@(posedge clk) disable iff (rst) grant_meets_scrub);
  c_repair_meets_scrub :
  cover property (@(posedge clk) disable iff (rst) repair_meets_scrub);
  c_host_meets_table_scrub :
  cover property (@(posedge clk) disable iff (rst) host_meets_table_scrub);
  c_host_write_table_scrubbed :
  cover property (@(posedge clk) disable iff (rst) host_write_table_scrubbed);
  c_host_waits_table_pass :
  cover property (@(posedge clk) disable iff (rst) host_waits_table_pass);
  c_repair_during_commit :
  cover property (@(posedge clk) disable iff (rst) repair_during_commit);
  c_commit_during_repair :
  cover property (@(posedge clk) disable iff (rst) commit_during_repair);

  // An accepted INJ_CTRL write completes while an applied flip clears ARM
  logic inj_write_done;
  assign inj_write_done = psel && penable && pready && pwrite && !pslverr &&
      {paddr[APB_ADDR_W-1:2], 2'b00} == ADDR_INJ_CTRL;

  c_inj_write_meets_apply :
  cover property (@(posedge clk) disable iff (rst) inj_write_done && inj_applied);

endmodule
