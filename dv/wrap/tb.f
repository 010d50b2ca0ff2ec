rtl/sfx_pkg.sv
-f rtl/sfx_macros.f
rtl/sfx_ram_1p.sv
rtl/sfx_ram_1r1w.sv
rtl/sfx_clock_gate.sv
rtl/sfx_cfg_if.sv
rtl/sfx_addr_decode.sv
rtl/sfx_power_mgr.sv
rtl/chk/sfx_ram_chk.sv
dv/wrap/tb_wrap.sv
dv/wrap/tb_wrap_ram_1p.sv
dv/wrap/tb_wrap_ram_1r1w.sv
