module tb_reset_mon
  import sfx_pkg::*;
  import tb_sys_pkg::*;
#(
    parameter int SOCKET = 0,
    parameter int LINKS  = 1
) (
    input logic                   clk,
    input logic                   rst_n,            // this bridge's own reset
    input logic                   quiet,            // isolated or fatal, so the PHY transmitter stays off
    // BRIDGE OUTPUTS
    input logic [ REQUESTERS-1:0] req_in_credit,
    input logic                   snp_in_credit,
    input logic                   rsp_in_credit,
    input logic                   dat_in_credit,
    input logic                   req_out_valid,
    input logic                   snp_out_valid,
    input logic                   rsp_out_valid,
    input logic                   dat_out_valid,
    input logic [      LINKS-1:0] tx_valid,
    input logic [    2*LINKS-1:0] pm_req,
    input logic                   pready,
    input logic                   pslverr,
    input logic                   irq,
    input logic [FILTER_WAYS-1:0] way_retain,
    // INPUTS THE PLATFORM DRIVES
    input logic                   req_in_valid,
    input logic                   snp_in_valid,
    input logic                   rsp_in_valid,
    input logic                   dat_in_valid,
    input logic                   req_out_credit,
    input logic                   wb_out_credit,
    input logic                   snp_out_credit,
    input logic                   rsp_out_credit,
    input logic                   dat_out_credit
);
  int in_reset;  // cycles rst_n has been low
  int out_of_reset;  // cycles since rst_n rose
  longint checked;  // reset cycles checked

  function automatic void fail(string text);
    tb_error($sformatf("socket %0d: %s", SOCKET, text));
  endfunction

  // Reset is synchronous, so the outputs are checked from the second cycle of reset.
  always @(posedge clk) begin
    if (!rst_n) begin
      if (in_reset >= 1) begin
        checked++;
        if (req_in_credit !== '0 || snp_in_credit !== 1'b0 || rsp_in_credit !== 1'b0 || dat_in_credit !== 1'b0)
          fail("ingress credit pulsed in reset");
        if (req_out_valid !== 1'b0 || snp_out_valid !== 1'b0 || rsp_out_valid !== 1'b0 || dat_out_valid !== 1'b0)
          fail("fabric egress valid in reset");
        if (tx_valid !== '0) fail("phy_tx_valid in reset");
        if (pm_req !== {LINKS{PM_ACTIVE}}) fail($sformatf("phy_pm_req %h in reset", pm_req));
        if (pready !== 1'b0 || pslverr !== 1'b0) fail("APB ready or error in reset");
        if (irq !== 1'b0) fail("irq in reset");
        if (way_retain !== '0) fail($sformatf("filter_way_retain %h in reset", way_retain));
        // The testbench's own drivers are cleared at the second reset edge.
        if (in_reset >= 2 && (req_in_valid === 1'b1 || snp_in_valid === 1'b1 || rsp_in_valid === 1'b1 || dat_in_valid === 1'b1))
          fail("testbench fabric sent a message to the bridge in reset");
        if (in_reset >= 2 && (req_out_credit === 1'b1 || wb_out_credit === 1'b1 || snp_out_credit === 1'b1 || rsp_out_credit === 1'b1 ||
            dat_out_credit === 1'b1))
          fail("testbench fabric pulsed a credit to the bridge in reset");
      end
      in_reset <= in_reset + 1;
      out_of_reset <= 0;
    end else begin
      if (out_of_reset == 0) begin
        if (req_out_valid !== 1'b0 || snp_out_valid !== 1'b0 || rsp_out_valid !== 1'b0 || dat_out_valid !== 1'b0)
          fail("fabric egress valid in the first cycle after reset");
        if (tx_valid !== '0) fail("phy_tx_valid in the first cycle after reset");
        if (irq !== 1'b0) fail("irq in the first cycle after reset");
        if (pm_req !== {LINKS{PM_ACTIVE}}) fail("phy_pm_req not PM_ACTIVE in the first cycle after reset");
      end
      if (out_of_reset < 2048 && way_retain !== '0) fail($sformatf("filter_way_retain %h during the reset sweep", way_retain));
      if (quiet && (|tx_valid) === 1'b1) fail("phy_tx_valid while the link must stay down");
      in_reset <= 0;
      out_of_reset <= out_of_reset + 1;
    end
  end
endmodule
