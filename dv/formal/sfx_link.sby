[tasks]
order
credit
limit
cover
reach
reach_fast
progress

[options]
order: mode bmc
order: depth 14
credit: mode bmc
credit: depth 14
limit: mode bmc
limit: depth 21
cover: mode cover
cover: depth 18
reach: mode cover
reach: depth 20
reach_fast: mode cover
reach_fast: depth 18
progress: mode bmc
progress: depth 30

[engines]
smtbmc yices

[script]
order: read_slang -G PROOF=0 -f link.f --top sfx_link_pair_fv
credit: read_slang -G PROOF=1 -f link.f --top sfx_link_pair_fv
limit: read_slang -G PROOF=2 -f link.f --top sfx_link_pair_fv
cover: read_slang -G PROOF=2 -f link.f --top sfx_link_pair_fv
reach: read_slang -G PROOF=0 -G REACH=1 -f link.f --top sfx_link_pair_fv
reach_fast: read_slang -G PROOF=0 -G SHORT_TIMEOUT=1 -G REACH=1 -f link.f --top sfx_link_pair_fv
progress: read_slang -G PROOF=3 -G ALLOW_DROP=0 -f link.f --top sfx_link_pair_fv
prep -top sfx_link_pair_fv
memory_map
opt -fast
setundef -zero -init
opt -fast

[files]
link.f
../../rtl/sfx_pkg.sv
../../rtl/sfx_link_ctl_if.sv
../../rtl/sfx_link_tx_pkg.sv
../../rtl/sfx_link_tx_if.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/sfx_ram_1r1w.sv
../../rtl/sfx_link_txq.sv
../../rtl/sfx_link_rxq.sv
../../rtl/sfx_link_tx_pack.sv
../../rtl/sfx_link_tx_credit.sv
../../rtl/sfx_link_tx_replay.sv
../../rtl/sfx_link_tx_out.sv
../../rtl/sfx_link_tx.sv
../../rtl/sfx_link_rx.sv
sfx_link_crc16_cut.sv
sfx_link_pair_fv.sv
