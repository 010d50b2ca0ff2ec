// Checker for sfx_link_txq: no overflow, no pop beyond the stored entries.
module sfx_link_txq_chk #(
    parameter int DEPTH   = 4,
    parameter int COUNT_W = 3,
    parameter int POP_W   = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic [  POP_W-1:0] pop_count,
    input logic [COUNT_W-1:0] count
);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));
  a_pop_stored :
  assert property (@(posedge clk) disable iff (!rst_n) COUNT_W'(pop_count) <= count);
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count < COUNT_W'(DEPTH));

endmodule
