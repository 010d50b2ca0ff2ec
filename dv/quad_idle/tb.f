-f rtl/sfx_macros.f
-f rtl/sfx_quad.f
-f rtl/sfx_chk.f
-f rtl/sfx_quad_chk.f
dv/quad_idle/tb_quad_idle.sv
