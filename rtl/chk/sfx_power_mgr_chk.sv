// Checker for sfx_power_mgr: retention flags, held credit counts, and the power state of each link around reset.
module sfx_power_mgr_chk
  import sfx_pkg::*;
#(
    parameter int LINKS = 1
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic      [FILTER_WAYS-1:0] way_empty,
    input logic      [FILTER_WAYS-1:0] way_retain_in,
    input pm_state_e                   link_pm      [LINKS],
    input logic      [            7:0] held         [LINKS],
    input logic      [      LINKS-1:0] held_gain_req,
    input logic      [      LINKS-1:0] held_gain_snp,
    input logic      [      LINKS-1:0] held_drop_req,
    input logic      [      LINKS-1:0] held_drop_snp
);

  // the peer's REQ and SNP credits toward the inbound tracker
  localparam int HELD_MAX = IN_ENTRIES + RSNP_ENTRIES;

  // RETAINED WAYS ARE EMPTY
  a_retain_only_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (way_retain_in & ~way_empty) == '0)
  else $error("sfx_power_mgr_chk: retention flagged on a way holding entries");

  // No way is flagged for retention during reset.
  a_no_retain_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> way_retain_in == '0)
  else $error("sfx_power_mgr_chk: way flagged for retention during reset");

  // LINK POWER IN RESET AND AFTER IT
  // The link's flops take their reset at the first edge, so the reset checks
  // start at the second reset cycle.
  for (genvar l = 0; l < LINKS; l++) begin : g_link
    a_active_in_reset :
    assert property (@(posedge clk) !rst_n ##1 !rst_n |-> link_pm[l] == PM_ACTIVE)
    else $error("sfx_power_mgr_chk: link %0d in low power during reset", l);

    a_active_first_cycle :
    assert property (@(posedge clk) rst_n && !$past(rst_n) |-> link_pm[l] == PM_ACTIVE)
    else $error("sfx_power_mgr_chk: link %0d in low power in the first cycle after reset", l);
  end

  // HELD CREDIT COUNTS
  // Every credit that returns was taken before.
  for (genvar l = 0; l < LINKS; l++) begin : g_held
    a_held_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        9'(held_drop_req[l]) + 9'(held_drop_snp[l]) <=
        9'(held[l]) + 9'(held_gain_req[l]) + 9'(held_gain_snp[l]))
    else $error("sfx_power_mgr_chk: link %0d returns a credit that it does not hold", l);

    a_held_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(held[l]) <= HELD_MAX)
    else
      $error("sfx_power_mgr_chk: link %0d holds %0d credits, more than %0d", l, held[l], HELD_MAX);
  end

endmodule
