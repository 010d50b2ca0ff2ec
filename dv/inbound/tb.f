rtl/sfx_pkg.sv
rtl/sfx_in_pkg.sv
rtl/sfx_export_pkg.sv
rtl/sfx_stream_if.sv
rtl/sfx_filter_if.sv
rtl/sfx_search_if.sv
rtl/sfx_cfg_if.sv
rtl/sfx_export_ctx_if.sv
rtl/sfx_export_filter_side_if.sv
rtl/sfx_export_link_side_if.sv
rtl/sfx_export_answer_side_if.sv
rtl/sfx_addr_decode.sv
rtl/sfx_clock_gate.sv
rtl/sfx_ram_1r1w.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_128x64.sv
rtl/sfx_in_fifo.sv
rtl/sfx_in_data.sv
rtl/sfx_in_rsnp.sv
rtl/sfx_in_ack_table.sv
rtl/sfx_in_alloc.sv
rtl/sfx_in_req_picks.sv
rtl/sfx_in_req_clocks.sv
rtl/sfx_in_req_entries.sv
rtl/sfx_in_home_ack.sv
rtl/sfx_in_decode.sv
rtl/sfx_in_filter_port.sv
rtl/sfx_in_send.sv
rtl/sfx_in_tracker.sv
rtl/sfx_export_data.sv
rtl/sfx_export_evict.sv
rtl/sfx_export_contexts.sv
rtl/sfx_export_search.sv
rtl/sfx_export_filter_port.sv
rtl/sfx_export_link_port.sv
rtl/sfx_export_picks.sv
rtl/sfx_export_answer.sv
rtl/sfx_export_snoop.sv
rtl/chk/sfx_in_tracker_chk.sv
rtl/chk/sfx_export_snoop_chk.sv
rtl/chk/sfx_in_fifo_chk.sv
rtl/chk/sfx_in_req_entries_chk.sv
rtl/chk/sfx_in_req_picks_chk.sv
rtl/chk/sfx_inbound_binds.sv
dv/inbound/tb_inbound.sv
