rtl/sfx_pkg.sv
rtl/sfx_out_pkg.sv
rtl/sfx_stream_if.sv
rtl/sfx_req_arb_if.sv
rtl/sfx_search_if.sv
rtl/sfx_cfg_if.sv
rtl/sfx_addr_decode.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_128x64.sv
rtl/sfx_ram_1r1w.sv
rtl/sfx_clock_gate.sv
rtl/sfx_fabric_fifo.sv
rtl/sfx_fabric_ram_fifo.sv
rtl/sfx_fabric_credit_return.sv
rtl/sfx_fabric_egress.sv
rtl/sfx_fabric_req_queues.sv
rtl/sfx_fabric_port.sv
rtl/sfx_out_alloc_arb.sv
rtl/sfx_out_cam.sv
rtl/sfx_out_alloc.sv
rtl/sfx_out_entry_bank.sv
rtl/sfx_out_entry_ctrl.sv
rtl/sfx_out_msg_send.sv
rtl/sfx_out_datapath.sv
rtl/sfx_out_search.sv
rtl/sfx_out_tracker.sv
dv/out_tracker/tb_out_tracker_pkg.sv
dv/out_tracker/tb_out_tracker.sv
rtl/chk/sfx_out_tracker_chk.sv
rtl/chk/sfx_fabric_port_chk.sv
rtl/chk/sfx_outbound_binds.sv
