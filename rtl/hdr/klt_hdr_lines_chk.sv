// Exposure line counter copy assertions

module klt_hdr_lines_chk
  import klt_pkg::*;
#(
    parameter logic [7:0] COPY_A   = 8'd4,
    parameter logic [7:0] COPY_END = 8'd10
) (
    input logic                                   clk,
    input logic                                   rst,
    input logic [MAX_EXPOSURES-1:0][HEIGHT_W-1:0] lines,
    input logic [MAX_EXPOSURES-1:0][HEIGHT_W-1:0] copy_a,
    input logic [MAX_EXPOSURES-1:0][HEIGHT_W-1:0] copy_b,
    input logic                                   counter_inject,
    input logic [              7:0]               inj_target,
    input logic [              3:0]               inj_bit,
    input logic                                   recovering,
    input logic                                   recovery_start,
    input logic                                   counter_fault
);

  logic copy_inject;
  logic copy_upset;
  logic copy_flip;
  logic [1:0] upsets;
  logic [MAX_EXPOSURES-1:0][HEIGHT_W-1:0] lines_q;

  assign copy_inject = counter_inject && inj_target >= COPY_A && inj_target < COPY_END;
  assign copy_upset  = copy_inject && inj_bit < 4'(HEIGHT_W) && !recovery_start;
  assign copy_flip   = copy_upset && !recovering;

  // Count upsets since the last repair. The vote mends one wrong copy, so
  // the copies are checked again only after a recovery that met one upset.
  // A flip armed in the cycle of a recovery start is dropped by the manager.
  always_ff @(posedge clk) begin
    if (rst) begin
      upsets  <= '0;
      lines_q <= '0;
    end else begin
      lines_q <= lines;
      if (recovery_start && upsets <= 2'd1) begin
        upsets <= '0;
      end else if (copy_upset && upsets != '1) begin
        upsets <= upsets + 1'b1;
      end
    end
  end

  // Without upsets both copies hold the merge unit's counters of the cycle before
  a_copies_follow :
  assert property (@(posedge clk) disable iff (rst) upsets == '0 |-> copy_a == lines_q && copy_b == lines_q)
  else $error("exposure counter copies %h and %h, merge unit %h", copy_a, copy_b, lines_q);

  // An upset copy raises COUNTER in the next cycle, unless a recovery starts there
  a_upset_flagged :
  assert property (@(posedge clk) disable iff (rst) copy_flip |=> counter_fault || recovery_start)
  else $error("exposure counter upset not flagged");

  a_upset_recovers :
  assert property (@(posedge clk) disable iff (rst) copy_flip |=> ##1 recovery_start || recovering)
  else $error("exposure counter upset did not start a recovery");

  c_upset :
  cover property (@(posedge clk) disable iff (rst) copy_flip);

endmodule
