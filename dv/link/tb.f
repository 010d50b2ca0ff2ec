rtl/sfx_pkg.sv
rtl/sfx_cfg_if.sv
rtl/sfx_stream_if.sv
rtl/sfx_ram_1r1w.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_128x64.sv
rtl/sfx_link_ctl_if.sv
rtl/sfx_link_tx_pkg.sv
rtl/sfx_link_tx_if.sv
rtl/sfx_link_crc16.sv
rtl/sfx_link_txq.sv
rtl/sfx_link_rxq.sv
rtl/sfx_link_tx_pack.sv
rtl/sfx_link_tx_credit.sv
rtl/sfx_link_tx_replay.sv
rtl/sfx_link_tx_out.sv
rtl/sfx_link_tx.sv
rtl/sfx_link_rx.sv
rtl/sfx_link.sv
rtl/sfx_link_switch.sv
rtl/sfx_addr_decode.sv
rtl/sfx_clock_gate.sv
rtl/sfx_power_mgr.sv
dv/link/tb_link.sv
rtl/chk/sfx_link_chk.sv
rtl/chk/sfx_link_tx_chk.sv
rtl/chk/sfx_link_rx_chk.sv
rtl/chk/sfx_link_txq_chk.sv
rtl/chk/sfx_link_rxq_chk.sv
rtl/chk/sfx_link_switch_chk.sv
rtl/chk/sfx_link_binds.sv
