rtl/sfx_pkg.sv
rtl/sfx_link_ctl_if.sv
rtl/sfx_link_tx_pkg.sv
rtl/sfx_link_tx_if.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_128x64.sv
rtl/sfx_ram_1r1w.sv
rtl/sfx_link_crc16.sv
rtl/sfx_link_txq.sv
rtl/sfx_link_rxq.sv
rtl/sfx_link_tx_pack.sv
rtl/sfx_link_tx_credit.sv
rtl/sfx_link_tx_replay.sv
rtl/sfx_link_tx_out.sv
rtl/sfx_link_tx.sv
rtl/sfx_link_rx.sv
dv/formal/sfx_link_pair_fv.sv
dv/formal/sfx_link_pair_sva.sv
dv/formal/tb_link_pair.sv
