rtl/sfx_pkg.sv
rtl/sfx_cfg_if.sv
rtl/sfx_filter_if.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_64x256.sv
rtl/sfx_ram_1p.sv
rtl/macros/fakeregfile_128x64.sv
rtl/sfx_ram_1r1w.sv
rtl/sfx_filter_pin_table.sv
rtl/sfx_filter_response.sv
rtl/sfx_filter_select.sv
rtl/sfx_filter_aging.sv
rtl/sfx_filter_arbiter.sv
rtl/sfx_filter_occupancy.sv
rtl/sfx_sharer_filter.sv
rtl/chk/sfx_filter_chk.sv
rtl/chk/sfx_filter_binds.sv
dv/filter/tb_filter.sv
