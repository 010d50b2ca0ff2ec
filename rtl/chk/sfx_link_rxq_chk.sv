// Checker for sfx_link_rxq: the peer's credits bound the queue, output held while stalled.
module sfx_link_rxq_chk #(
    parameter int WIDTH     = 8,
    parameter int CAPACITY  = 64,
    parameter int WRITES    = 3,
    parameter int COUNT_W   = 7,
    parameter int DEPTH     = 64,
    parameter int PTR_W     = 7,
    parameter int OUT_DEPTH = 8,
    parameter int OUT_CNT_W = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [   WRITES-1:0] write_valid,
    input logic                 out_valid,
    input logic [    WIDTH-1:0] out_data,
    input logic                 out_ready,
    input logic [  COUNT_W-1:0] occupancy,
    input logic [    PTR_W-1:0] ram_used,     // rows or entries in the RAM
    input logic [OUT_CNT_W-1:0] out_count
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

  // STORAGE BOUNDS
  a_ram_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(ram_used) <= DEPTH)
  else $error("receive queue RAM holds more than its depth");

  a_out_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(out_count) <= OUT_DEPTH)
  else $error("output buffer over its depth");

endmodule
