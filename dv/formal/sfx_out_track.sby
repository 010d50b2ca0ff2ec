[tasks]
cam4
cam8
reach4

[options]
cam4: mode bmc
cam4: depth 10
cam8: mode bmc
cam8: depth 10
reach4: mode cover
reach4: depth 16

[engines]
smtbmc yices

[script]
cam4: read_slang -f out_track.f --top sfx_out_track_fv -G ENTRIES=4
reach4: read_slang -f out_track.f --top sfx_out_track_fv -G ENTRIES=4
cam8: read_slang -f out_track.f --top sfx_out_track_fv -G ENTRIES=8
hierarchy -top sfx_out_track_fv
proc
flatten
opt_clean
opt_expr
opt_clean

[files]
out_track.f
../../rtl/sfx_pkg.sv
../../rtl/sfx_out_pkg.sv
../../rtl/sfx_cfg_if.sv
../../rtl/sfx_req_arb_if.sv
../../rtl/sfx_stream_if.sv
../../rtl/sfx_search_if.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/sfx_ram_1p.sv
../../rtl/sfx_ram_1r1w.sv
../../rtl/sfx_fabric_fifo.sv
../../rtl/sfx_out_alloc_arb.sv
../../rtl/sfx_out_alloc.sv
../../rtl/sfx_out_cam.sv
../../rtl/sfx_out_entry_bank.sv
../../rtl/sfx_out_entry_ctrl.sv
../../rtl/sfx_out_msg_send.sv
../../rtl/sfx_out_datapath.sv
../../rtl/sfx_out_search.sv
../../rtl/sfx_out_tracker.sv
sfx_out_track_fv.sv
