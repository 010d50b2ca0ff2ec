sfx_pkg.sv
sfx_out_pkg.sv
sfx_cfg_if.sv
sfx_req_arb_if.sv
sfx_stream_if.sv
sfx_search_if.sv
fakeregfile_64x64.sv
fakeregfile_128x64.sv
sfx_ram_1p.sv
sfx_ram_1r1w.sv
sfx_fabric_fifo.sv
sfx_out_alloc_arb.sv
sfx_out_alloc.sv
sfx_out_cam.sv
sfx_out_entry_bank.sv
sfx_out_entry_ctrl.sv
sfx_out_msg_send.sv
sfx_out_datapath.sv
sfx_out_search.sv
sfx_out_tracker.sv
sfx_out_track_fv.sv
