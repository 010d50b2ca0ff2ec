rtl/sfx_pkg.sv
rtl/sfx_in_pkg.sv
rtl/sfx_out_pkg.sv
rtl/sfx_export_pkg.sv
rtl/sfx_stream_if.sv
rtl/sfx_filter_if.sv
rtl/sfx_search_if.sv
rtl/sfx_req_arb_if.sv
rtl/sfx_cfg_if.sv
rtl/sfx_link_ctl_if.sv
rtl/sfx_link_tx_pkg.sv
rtl/sfx_link_tx_if.sv
rtl/sfx_export_ctx_if.sv
rtl/sfx_export_filter_side_if.sv
rtl/sfx_export_link_side_if.sv
rtl/sfx_export_answer_side_if.sv
rtl/sfx_addr_decode.sv
rtl/sfx_ram_1p.sv
rtl/sfx_ram_1r1w.sv
rtl/sfx_clock_gate.sv
rtl/sfx_cfg.sv
rtl/sfx_cfg_err_log.sv
rtl/sfx_power_mgr.sv
rtl/sfx_export_data.sv
rtl/sfx_export_evict.sv
rtl/sfx_export_contexts.sv
rtl/sfx_export_search.sv
rtl/sfx_export_filter_port.sv
rtl/sfx_export_link_port.sv
rtl/sfx_export_picks.sv
rtl/sfx_export_answer.sv
rtl/sfx_export_snoop.sv
rtl/sfx_fabric_credit_return.sv
rtl/sfx_fabric_egress.sv
rtl/sfx_fabric_fifo.sv
rtl/sfx_fabric_port.sv
rtl/sfx_fabric_ram_fifo.sv
rtl/sfx_fabric_req_queues.sv
rtl/sfx_filter_aging.sv
rtl/sfx_filter_arbiter.sv
rtl/sfx_filter_occupancy.sv
rtl/sfx_filter_pin_table.sv
rtl/sfx_filter_response.sv
rtl/sfx_filter_select.sv
rtl/sfx_in_ack_table.sv
rtl/sfx_in_alloc.sv
rtl/sfx_in_data.sv
rtl/sfx_in_decode.sv
rtl/sfx_in_fifo.sv
rtl/sfx_in_filter_port.sv
rtl/sfx_in_home_ack.sv
rtl/sfx_in_req_picks.sv
rtl/sfx_in_req_clocks.sv
rtl/sfx_in_req_entries.sv
rtl/sfx_in_rsnp.sv
rtl/sfx_in_send.sv
rtl/sfx_in_tracker.sv
rtl/sfx_link.sv
rtl/sfx_link_crc16.sv
rtl/sfx_link_rx.sv
rtl/sfx_link_rxq.sv
rtl/sfx_link_switch.sv
rtl/sfx_link_tx_pack.sv
rtl/sfx_link_tx_credit.sv
rtl/sfx_link_tx_replay.sv
rtl/sfx_link_tx_out.sv
rtl/sfx_link_tx.sv
rtl/sfx_link_txq.sv
rtl/sfx_out_alloc.sv
rtl/sfx_out_alloc_arb.sv
rtl/sfx_out_cam.sv
rtl/sfx_out_datapath.sv
rtl/sfx_out_entry_bank.sv
rtl/sfx_out_entry_ctrl.sv
rtl/sfx_out_msg_send.sv
rtl/sfx_out_search.sv
rtl/sfx_out_tracker.sv
rtl/sfx_sharer_filter.sv
rtl/sfx_bridge.sv
rtl/sfx_duo.sv
