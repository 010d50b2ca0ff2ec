// Checker for sfx_link_rxq: the peer's credits bound the queue, output held while stalled.
module sfx_link_rxq_chk #(
    parameter int WIDTH    = 8,
    parameter int CAPACITY = 64,
    parameter int WRITES   = 3,
    parameter int COUNT_W  = 7
) (
    input logic               clk,
    input logic               rst_n,
    input logic [ WRITES-1:0] write_valid,
    input logic               out_valid,
    input logic [  WIDTH-1:0] out_data,
    input logic               out_ready,
    input logic [COUNT_W-1:0] occupancy
);

  a_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) int'(occupancy) + $countones(
      write_valid
  ) <= CAPACITY);
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

endmodule
