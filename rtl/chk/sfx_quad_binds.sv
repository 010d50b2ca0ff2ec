// Binds the checkers of the quad build's own modules.
bind sfx_phy_beat sfx_phy_beat_chk u_beat_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .phy_link_up (phy_link_up),
    .tx_valid    (tx_valid),
    .tx_second   (tx_second),
    .phy_tx_valid(phy_tx_valid),
    .phy_rx_valid(phy_rx_valid),
    .rx_second   (rx_second),
    .rx_valid    (rx_valid),
    .phy_low     (phy_low)
);
