rtl/sfx_pkg.sv
-f rtl/sfx_macros.f
rtl/sfx_ram_1r1w.sv
rtl/sfx_fabric_fifo.sv
rtl/sfx_fabric_ram_fifo.sv
rtl/sfx_link_rx_hold.sv
dv/link_rx_hold/tb_link_rx_hold.sv
