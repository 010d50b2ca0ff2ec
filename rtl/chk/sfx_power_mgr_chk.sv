// Checker for sfx_power_mgr: retention flags only on empty filter ways.
module sfx_power_mgr_chk
  import sfx_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [FILTER_WAYS-1:0] way_empty,
    input logic [FILTER_WAYS-1:0] way_retain_in
);

  // RETAINED WAYS ARE EMPTY
  a_retain_only_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (way_retain_in & ~way_empty) == '0)
  else $error("sfx_power_mgr_chk: retention flagged on a way holding entries");

endmodule
