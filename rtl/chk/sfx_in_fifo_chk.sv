// Checker for sfx_in_fifo: no overflow or underflow.
module sfx_in_fifo_chk (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic pop,
    input logic empty,
    input logic full
);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push && full |-> pop)
  else $error("sfx_in_fifo_chk: push into a full queue");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("sfx_in_fifo_chk: pop from an empty queue");

endmodule
