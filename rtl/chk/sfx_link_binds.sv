// Binds the link checkers into the link modules.
bind sfx_link sfx_link_chk u_link_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .enable        (enable),
    .fatal         (fatal),
    .phy_tx_valid  (phy_tx_valid),
    .phy_pm_req    (phy_pm_req),
    .phy_pm_ack    (phy_pm_ack),
    .pm_fsm        (pm_fsm),
    .pm_entry      (pm_entry),
    .pm_early_exit (pm_early_exit),
    .pm_tx_on      (pm_tx_on),
    .pm_seq_stop   (pm_seq_stop),
    .seq_sent      (seq_sent),
    .pm_flit_send  (pm_flit_send),
    .pm_flit_sent  (pm_flit_sent),
    .pm_flit_ctl   (pm_flit_ctl),
    .own_send      (own_send),
    .own_wake      (own_wake),
    .replay_empty  (!u_tx.replay_busy),
    .replay_start  (u_tx.u_replay.replay_start),
    .replay_pending(u_rx.replay_pending)
);

bind sfx_link_tx sfx_link_tx_chk u_tx_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .tx_req_valid(tx_req_valid),
    .tx_req      (tx_req),
    .tx_req_ready(tx_req_ready),
    .tx_snp_valid(tx_snp_valid),
    .tx_snp      (tx_snp),
    .tx_snp_ready(tx_snp_ready),
    .tx_rsp_valid(tx_rsp_valid),
    .tx_rsp      (tx_rsp),
    .tx_rsp_ready(tx_rsp_ready),
    .tx_dat_valid(tx_dat_valid),
    .tx_dat      (tx_dat),
    .tx_dat_ready(tx_dat_ready),
    .credit      (u_credit.credit),
    .owed        (u_credit.owed),
    .credit_used (u_credit.credit_used),
    .full_credit (u_credit.full_credit),
    .window_used (u_replay.window_used),
    .replay_start(u_replay.replay_start),
    .replay_from (u_replay.replay_start_seq),
    .oldest      ((u_replay.ack_advance ? u_replay.peer_ack : u_replay.acked_seq) + 7'd1),
    .send_beat1  (send_beat1),
    .send_replay (send_replay),
    .send_link   (send_link),
    .send_data   (send_data),
    .send_ctrl   (send_ctrl),
    .send_credit (send_credit),
    .send_new    (send_new),
    .beat1_due   (beat1_due),
    .enable      (enable),
    .slot        (slot),
    .dq_count    (u_pack.dq_count),
    .dq_head     (u_pack.dq_head),
    .phy_tx_valid(phy_tx_valid),
    .phy_tx_flit (phy_tx_flit)
);

bind sfx_link_rx sfx_link_rx_chk u_rx_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .rx_req_valid    (rx_req_valid),
    .rx_req          (rx_req),
    .rx_req_ready    (rx_req_ready),
    .rx_snp_valid    (rx_snp_valid),
    .rx_snp          (rx_snp),
    .rx_snp_ready    (rx_snp_ready),
    .in_order        (in_order),
    .replay_send     (replay_send),
    .replay_pending  (replay_pending),
    .replay_limit_hit(replay_limit_hit),
    .pm_low          (pm_low),
    .accept_valid    (accept_valid),
    .accept_kind     (accept_kind)
);

bind sfx_link_txq sfx_link_txq_chk #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W),
    .POP_W  (POP_W)
) u_txq_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .pop_count(pop_count),
    .count    (count)
);

bind sfx_link_rxq sfx_link_rxq_chk #(
    .WIDTH    (WIDTH),
    .CAPACITY (CAPACITY),
    .WRITES   (WRITES),
    .COUNT_W  (COUNT_W),
    .DEPTH    (DEPTH),
    .PTR_W    (PTR_W),
    .OUT_DEPTH(OUT_DEPTH),
    .OUT_CNT_W(OUT_CNT_W)
) u_rxq_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .write_valid(write_valid),
    .out_valid  (out_valid),
    .out_data   (out_data),
    .out_ready  (out_ready),
    .occupancy  (occupancy),
    .ram_used   (ram_used),
    .out_count  (out_count)
);

bind sfx_link_switch sfx_link_switch_chk #(
    .SOCKETS(SOCKETS)
) u_switch_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ot_rsp_in_valid(ot_rsp_in.valid),
    .ot_rsp_in_ready(ot_rsp_in.ready),
    .it_rsp_in_valid(it_rsp_in.valid),
    .it_rsp_in_ready(it_rsp_in.ready),
    .xs_rsp_in_valid(xs_rsp_in.valid),
    .xs_rsp_in_ready(xs_rsp_in.ready),
    .ot_dat_in_valid(ot_dat_in.valid),
    .ot_dat_in_ready(ot_dat_in.ready),
    .it_dat_in_valid(it_dat_in.valid),
    .it_dat_in_ready(it_dat_in.ready),
    .xs_dat_in_valid(xs_dat_in.valid),
    .xs_dat_in_ready(xs_dat_in.ready),
    .it_req_in_valid(it_req_in.valid),
    .it_req_in_ready(it_req_in.ready),
    .it_req_in_data (it_req_in.data),
    .it_snp_in_valid(it_snp_in.valid),
    .it_snp_in_ready(it_snp_in.ready),
    .it_snp_in_data (it_snp_in.data),
    .tx_dat_valid   (tx_dat_valid),
    .tx_dat_ready   (tx_dat_ready),
    .tx_dat         (tx_dat),
    .rx_rsp_valid   (rx_rsp_valid),
    .rsp_unit       (rsp_unit),
    .rx_dat_valid   (rx_dat_valid),
    .dat_unit       (dat_unit),
    .rx_req_valid   (rx_req_valid),
    .rx_req         (rx_req)
);

