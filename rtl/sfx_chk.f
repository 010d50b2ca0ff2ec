rtl/chk/sfx_cfg_chk.sv
rtl/chk/sfx_export_snoop_chk.sv
rtl/chk/sfx_fabric_port_chk.sv
rtl/chk/sfx_filter_chk.sv
rtl/chk/sfx_in_fifo_chk.sv
rtl/chk/sfx_in_req_entries_chk.sv
rtl/chk/sfx_in_req_picks_chk.sv
rtl/chk/sfx_in_tracker_chk.sv
rtl/chk/sfx_link_chk.sv
rtl/chk/sfx_link_rx_chk.sv
rtl/chk/sfx_link_rxq_chk.sv
rtl/chk/sfx_link_switch_chk.sv
rtl/chk/sfx_link_tx_chk.sv
rtl/chk/sfx_link_txq_chk.sv
rtl/chk/sfx_out_tracker_chk.sv
rtl/chk/sfx_power_mgr_chk.sv
rtl/chk/sfx_ram_chk.sv
rtl/chk/sfx_filter_binds.sv
rtl/chk/sfx_inbound_binds.sv
rtl/chk/sfx_infra_binds.sv
rtl/chk/sfx_link_binds.sv
rtl/chk/sfx_outbound_binds.sv
