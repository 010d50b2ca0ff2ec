-f rtl/sfx_macros.f
-f rtl/sfx_quad.f
-f rtl/sfx_chk.f
-f rtl/sfx_quad_chk.f
+incdir+dv/sys
+incdir+dv/quad
dv/sys/tb_sys_pkg.sv
dv/sys/tb_phy.sv
dv/sys/tb_link_mon.sv
dv/sys/tb_port_rules.sv
dv/sys/tb_pm_open_mon.sv
dv/sys/tb_reset_mon.sv
dv/sys/tb_bound_mon.sv
dv/quad/tb_quad.sv
