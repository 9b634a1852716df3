// FIFO checker

module klt_fifo_chk (
    input logic clk,
    input logic rst,
    input logic clear,
    input logic push,
    input logic pop,
    input logic full,
    input logic empty
);

  // Push only with room
  a_push_full :
  assert property (@(posedge clk) disable iff (rst) !(push && full && !clear))
  else $error("FIFO push while full");

  // Pop only with data
  a_pop_empty :
  assert property (@(posedge clk) disable iff (rst) !(pop && empty))
  else $error("FIFO pop while empty");

  // Every instance filled at least once
  c_full :
  cover property (@(posedge clk) disable iff (rst) full);

endmodule
