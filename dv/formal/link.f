sfx_pkg.sv
sfx_link_ctl_if.sv
sfx_link_tx_pkg.sv
sfx_link_tx_if.sv
fakeregfile_64x64.sv
fakeregfile_128x64.sv
sfx_ram_1r1w.sv
sfx_link_txq.sv
sfx_link_rxq.sv
sfx_link_tx_pack.sv
sfx_link_tx_credit.sv
sfx_link_tx_replay.sv
sfx_link_tx_out.sv
sfx_link_tx.sv
sfx_link_rx.sv
sfx_link_crc16_cut.sv
sfx_link_pair_fv.sv
