// Binds the RAM, register block and power manager checkers.
bind sfx_ram_1r1w sfx_ram_chk #(
    .ADDR_W(ADDR_W)
) u_ram_chk (
    .clk  (clk),
    .wen  (wen),
    .waddr(waddr),
    .ren  (ren),
    .raddr(raddr)
);

bind sfx_cfg sfx_cfg_chk #(
    .LINKS        (LINKS),
    .FP_EVENTS    (FP_EVENTS),
    .OT_EVENTS    (OT_EVENTS),
    .IT_EVENTS    (IT_EVENTS),
    .XS_EVENTS    (XS_EVENTS),
    .FILTER_EVENTS(FILTER_EVENTS),
    .LINK_EVENTS  (LINK_EVENTS)
) u_cfg_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .apb_psel       (apb_psel),
    .apb_penable    (apb_penable),
    .apb_pready     (apb_pready),
    .apb_pslverr    (apb_pslverr),
    .irq            (irq),
    .isolated       (isolated_q),
    .link_up        (link_up),
    .link_fatal     (link_fatal),
    .link_pm        (link_pm),
    .link_slot      (link_slot),
    .link_data_first(link_data_first),
    .link_replayed  (link_replayed),
    .err_fp         (err_fp),
    .err_ot         (err_ot),
    .err_it         (err_it),
    .err_xs         (err_xs),
    .err_filter     (err_filter),
    .err_link       (err_link)
);

bind sfx_power_mgr sfx_power_mgr_chk #(
    .LINKS(LINKS)
) u_power_mgr_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .way_empty    (way_empty),
    .way_retain_in(way_retain_in),
    .link_pm      (link_pm),
    .held         (held),
    .held_gain_req(held_gain_req),
    .held_gain_snp(held_gain_snp),
    .held_drop_req(held_drop_req),
    .held_drop_snp(held_drop_snp)
);
