`verilator_config

// RAM WRAPPERS
// The last macro column of a width that is not a multiple of the macro width
// is padded, and its padding bits are never read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_ram_1p.sv" -match "*'macro_rdata'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_ram_1r1w.sv" -match "*'macro_rdata'*"

// POWER MANAGER
// way_empty is read only by the bound checker sfx_power_mgr_chk.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_power_mgr.sv" -match "*'way_empty'*"

// LINK BUSY
// Each link checks its own busy state before power entry, so the bridge has no
// reader of the busy vector. It stays on the port for status and the quad build.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_bridge.sv" -match "*'lk_busy'*"

// INTERFACE CLOCKS
// Every interface takes clk and rst_n so that assertions can be placed inside
// it. None reads them yet.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_*_if.sv" -match "*'clk'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_*_if.sv" -match "*'rst_n'*"

// ADDRESS DECODE
// Ranges are 1 MiB aligned, so line address bits 13:0 take no part in the decode.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_addr_decode.sv" -match "*'addr'[13:0]*"

// SHARED PACKAGE
// Protocol constants that only the testbenches use.
lint_off -rule UNUSEDPARAM -file "*rtl/sfx_pkg.sv" -match "*'LINE_DATA_W'*"
lint_off -rule UNUSEDPARAM -file "*rtl/sfx_pkg.sv" -match "*'NODE_HOME_BASE'*"
lint_off -rule UNUSEDPARAM -file "*rtl/sfx_pkg.sv" -match "*'PHY_LATENCY_MAX'*"

// FILTER AND SEARCH ANSWERS
// A self-snoop lookup that neither hits nor reserves is the all-pinned case,
// because the filter's select logic makes the two exclusive for FOP_LOOKUP. The
// export snoop engine decodes it that way and retries, so rsp_all_pinned is only
// for readability of traces.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_filter_if.sv" -match "*'rsp_all_pinned'*"
// rsp_index repeats rsp_tag.index, and the requesters use the tag.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_search_if.sv" -match "*'rsp_index'*"

// POWER MANAGER, ONE LINK
// The peer's held requests and snoops are counted only with several links. With
// one link every tracker entry holds the link, so the duo build leaves them unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_power_mgr.sv" -match "*'req_taken'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_power_mgr.sv" -match "*'req_socket'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_power_mgr.sv" -match "*'snp_taken'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_power_mgr.sv" -match "*'snp_socket'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_power_mgr.sv" -match "*'req_credit_return'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_power_mgr.sv" -match "*'snp_credit_return'*"

// INBOUND TRACKER
// Request entries, messages and filter answers are passed between the units
// as whole packed structs, and each unit reads only the fields it needs.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_in_req_entries.sv" -match "*'alloc_msg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_in_req_entries.sv" -match "*'filter_rsp_entry'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_in_req_entries.sv" -match "*'link_write'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_in_req_entries.sv" -match "*'fab_write'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_in_req_entries.sv" -match "*'fab_rsp'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_in_req_entries.sv" -match "*'done_data'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_in_req_entries.sv" -match "*'done_entry'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_in_decode.sv" -match "*'link_write'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_in_decode.sv" -match "*'fab_write'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_in_decode.sv" -match "*'link_write_entry'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_in_decode.sv" -match "*'fab_write_entry'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_in_decode.sv" -match "*'fab_rsp_entry'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_in_decode.sv" -match "*'link_rsp'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_in_decode.sv" -match "*'fab_rsp'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_in_send.sv" -match "*'fab_req_entry'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_in_send.sv" -match "*'link_rsp_entry'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_in_send.sv" -match "*'send_entry'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_in_send.sv" -match "*'fab_job_entry'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_in_filter_port.sv" -match "*'filter_entry_sel'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_in_filter_port.sv" -match "*'move_entry_sel'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_in_ack_table.sv" -match "*'ack'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_in_ack_table.sv" -match "*'write_sel'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_in_ack_table.sv" -match "*'send_sel'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_in_ack_table.sv" -match "*'done_sel'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_in_rsnp.sv" -match "*'answer'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_in_rsnp.sv" -match "*'data'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_in_home_ack.sv" -match "*'data'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_in_tracker.sv" -match "*'send_entry'*"
// Wake list pointers, parked flags and the report queue's full flag are read
// only by the bound checker sfx_in_tracker_chk.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_in_tracker.sv" -match "*'cam_next'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_in_tracker.sv" -match "*'parked'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_in_tracker.sv" -match "*'ack_cam_next'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfx_in_tracker.sv" -match "*'report_full'*"
// Status outputs of the inbound FIFOs that their users do not need stay open.
lint_off -rule PINCONNECTEMPTY -file "*rtl/sfx_in_data.sv" -match "*'count'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/sfx_in_data.sv" -match "*'full'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/sfx_in_home_ack.sv" -match "*'count'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/sfx_in_tracker.sv" -match "*'count'*"
