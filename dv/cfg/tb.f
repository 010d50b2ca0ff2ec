rtl/sfx_pkg.sv
rtl/sfx_cfg_if.sv
rtl/sfx_cfg_err_log.sv
rtl/sfx_cfg.sv
rtl/chk/sfx_cfg_chk.sv
dv/cfg/tb_cfg.sv
