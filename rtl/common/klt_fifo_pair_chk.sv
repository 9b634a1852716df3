// Paired FIFO checker

module klt_fifo_pair_chk #(
    parameter int unsigned DEPTH      = 256,
    parameter int unsigned HEAD_DEPTH = 6
) (
    input logic                         clk,
    input logic                         rst,
    input logic                         pair_done,
    input logic                         pending_valid,
    input logic                         write_issue,
    input logic                         bypass,
    input logic                         read_issue,
    input logic                         read_flight,
    input logic                         assembly_valid,
    input logic [$clog2(DEPTH/2+1)-1:0] ram_pairs,
    input logic [                  2:0] head_count,
    input logic [  $clog2(DEPTH+1)-1:0] count
);

  // A finished pair never lands on a waiting one
  a_pending_free :
  assert property (@(posedge clk) disable iff (rst)
    pair_done |-> !pending_valid || write_issue || bypass)
  else $error("paired FIFO: pending pair overwritten");

  // A read always finds room in the head queue
  a_head_room :
  assert property (@(posedge clk) disable iff (rst) head_count <= 3'(HEAD_DEPTH))
  else $error("paired FIFO: head queue overflow");

  // The port is never asked for a write and a read at once
  a_one_access :
  assert property (@(posedge clk) disable iff (rst) !(write_issue && read_issue))
  else $error("paired FIFO: write and read in one cycle");

  // Every entry is in exactly one place
  a_entries :
  assert property (@(posedge clk) disable iff (rst)
    32'(count) == 32'(head_count) + 2 * 32'(ram_pairs) + 2 * 32'(read_flight) +
        2 * 32'(pending_valid) + 32'(assembly_valid))
  else $error("paired FIFO: count %0d does not match the entries held", count);

endmodule
