rtl/sfx_pkg.sv
rtl/sfx_stream_if.sv
rtl/sfx_link_switch.sv
rtl/chk/sfx_link_switch_chk.sv
dv/link_switch/tb_link_switch.sv
