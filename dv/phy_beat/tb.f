rtl/sfx_pkg.sv
rtl/sfx_phy_beat.sv
rtl/chk/sfx_phy_beat_chk.sv
dv/phy_beat/tb_phy_beat.sv
