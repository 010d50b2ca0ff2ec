rtl/chk/sfx_phy_beat_chk.sv
rtl/chk/sfx_quad_binds.sv
