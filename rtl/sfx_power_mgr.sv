// Tracker group clock gates and the filter retention flags.
module sfx_power_mgr
  import sfx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sfx_cfg_if.user cfg,

    // TRACKER GROUPS
    input  logic [GROUPS-1:0] ot_group_req,  // group has work next cycle
    output logic [GROUPS-1:0] ot_group_clk,
    input  logic [GROUPS-1:0] it_group_req,
    output logic [GROUPS-1:0] it_group_clk,

    // FILTER WAYS
    input  logic [FILTER_WAYS-1:0] way_empty,
    input  logic [FILTER_WAYS-1:0] way_retain_in,
    output logic [FILTER_WAYS-1:0] way_retain
);

  logic [GROUPS-1:0] ot_group_enable;
  logic [GROUPS-1:0] it_group_enable;

  // GROUP ENABLES
  // The groups reset synchronously, so every gate stays open while rst_n is
  // low. CTRL.pm_enable does not touch the gates. It governs the link power
  // states only, and CTRL.group_force_on overrides the gates group by group.
  assign ot_group_enable = ot_group_req | cfg.group_force_on | {GROUPS{!rst_n}};
  assign it_group_enable = it_group_req | cfg.group_force_on | {GROUPS{!rst_n}};

  // CLOCK GATES
  // There is no scan chain in this flow, so the test enables are tied low.
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    sfx_clock_gate u_ot_gate (
        .clk    (clk),
        .en     (ot_group_enable[g]),
        .test_en(1'b0),
        .gclk   (ot_group_clk[g])
    );

    sfx_clock_gate u_it_gate (
        .clk    (clk),
        .en     (it_group_enable[g]),
        .test_en(1'b0),
        .gclk   (it_group_clk[g])
    );
  end

  // RETENTION
  // The filter's flags go out unchanged whatever CTRL.pm_enable says. The
  // filter treats a flagged way as empty and wakes it before a write, so
  // masking the flag here would only keep an empty way powered.
  assign way_retain = way_retain_in;

endmodule
