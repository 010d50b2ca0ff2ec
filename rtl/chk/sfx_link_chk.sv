// Checker for sfx_link: fatal state and a quiet PHY while the link is unusable.
module sfx_link_chk
  import sfx_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      enable,
    input logic      fatal,
    input logic      phy_tx_valid,
    input pm_state_e phy_pm_req
);

  a_fatal_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) fatal |=> fatal);
  a_quiet_when_unusable :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |=> !phy_tx_valid);
  a_pm_active :
  assert property (@(posedge clk) phy_pm_req == PM_ACTIVE);

endmodule
