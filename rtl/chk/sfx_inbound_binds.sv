// Binds the inbound tracker and export snoop engine checkers.
bind sfx_in_tracker sfx_in_tracker_chk #(
    .LINKS(LINKS)
) u_in_tracker_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .filter_ready     (filter_ready),
    .req_valid        (link_req_in.valid),
    .req_ready        (link_req_in.ready),
    .alloc_pending    (u_alloc.s2_valid_q),
    .free_found       (free_sel[6]),
    .cam_valid        (cam_valid),
    .cam_has_next     (cam_has_next),
    .cam_next         (cam_next),
    .cam_addr         (cam_addr),
    .parked           (parked),
    .ack_valid        (ack_cam_valid),
    .ack_has_next     (ack_cam_has_next),
    .ack_next         (ack_cam_next),
    .ack_addr         (ack_cam_addr),
    .req_credit_return(req_credit_return),
    .snp_credit_return(snp_credit_return),
    .socket_id        (cfg.socket_id),
    .link_rsp_valid   (link_rsp.valid),
    .link_dat_valid   (link_dat.valid),
    .fab_req_valid    (fab_req_out.valid),
    .fab_snp_valid    (fab_snp_out.valid),
    .fab_rsp_valid    (fab_rsp_out.valid),
    .fab_dat_valid    (fab_dat_out.valid),
    .report_push      (snoop_report_push),
    .report_full      (report_full),
    .entry_q          (entry_q),
    .socket_usable    (socket_usable),
    .link_usable      (link_usable),
    .isolated         (cfg.isolated),
    .link_rsp_ready   (link_rsp.ready),
    .link_rsp_data    (link_rsp.data),
    .link_dat_ready   (link_dat.ready),
    .link_dat_data    (link_dat.data),
    .fab_req_ready    (fab_req_out.ready),
    .fab_req_data     (fab_req_out.data),
    .fab_snp_ready    (fab_snp_out.ready),
    .fab_snp_data     (fab_snp_out.data),
    .fab_rsp_ready    (fab_rsp_out.ready),
    .fab_rsp_data     (fab_rsp_out.data),
    .fab_dat_ready    (fab_dat_out.ready),
    .fab_dat_data     (fab_dat_out.data)
);

bind sfx_export_snoop sfx_export_snoop_chk #(
    .LINKS(LINKS)
) u_export_snoop_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .evict_create    (evict_create),
    .evict_free_found(evict_free_found),
    .victim_addr     (filter.rsp_victim_addr),
    .ctx_busy        (ctx_busy),
    .ctx_pinned      (ctx_pinned),
    .ctx_addr        (ctx_addr),
    .ctx_evict_wait  (ctx_evict_wait),
    .ctx_evict_index (ctx_evict_index),
    .accept_self     (accept && fab_snp_in.data.self_snoop),
    .accept_self_ok  (accept_self_ok),
    .fab_snp_ready   (fab_snp_in.ready),
    .filter_ready    (filter_ready),
    .isolated        (cfg.isolated),
    .link_snp_valid  (link_snp.valid),
    .fab_rsp_valid   (fab_rsp_out.valid),
    .fab_req_valid   (fab_req_out.valid),
    .release_valid   (search.release_valid),
    .link_usable     (link_usable),
    .link_snp_ready  (link_snp.ready),
    .link_snp_data   (link_snp.data),
    .fab_req_ready   (fab_req_out.ready),
    .fab_req_data    (fab_req_out.data),
    .fab_rsp_ready   (fab_rsp_out.ready),
    .fab_rsp_data    (fab_rsp_out.data),
    .fab_dat_valid   (fab_dat_out.valid),
    .fab_dat_ready   (fab_dat_out.ready),
    .fab_dat_data    (fab_dat_out.data),
    .done_valid      (self_snoop_done.valid),
    .done_ready      (self_snoop_done.ready),
    .done_data       (self_snoop_done.data)
);

bind sfx_in_fifo sfx_in_fifo_chk u_fifo_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .empty(empty),
    .full (full)
);

bind sfx_in_req_entries sfx_in_req_entries_chk #(
    .PORTS(PORTS)
) u_req_entries_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .entry_q  (entry_q),
    .entry_d  (entry_d),
    .touch    (touch),
    .group_req(group_req),
    .want     (want),
    .pick_live(pick_live),
    .pick_q   (pick_q)
);
