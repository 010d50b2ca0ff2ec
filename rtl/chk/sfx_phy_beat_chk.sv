// Checker for sfx_phy_beat: one flit per two cycles, beats in pairs.
module sfx_phy_beat_chk (
    input logic clk,
    input logic rst_n,
    input logic phy_link_up,
    input logic tx_valid,
    input logic tx_second,
    input logic phy_tx_valid,
    input logic phy_rx_valid,
    input logic rx_second,
    input logic rx_valid,
    input logic phy_low
);

  // TRANSMIT
  a_tx_slot :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid |=> !tx_valid);
  a_tx_beat1_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && phy_link_up |=> phy_tx_valid || !phy_link_up);
  a_tx_no_lone_beat1 :
  assert property (@(posedge clk) disable iff (!rst_n) tx_second |-> $past(tx_valid));
  a_tx_down_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !phy_link_up |-> !phy_tx_valid);

  // RECEIVE
  a_rx_on_beat1 :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid |-> phy_rx_valid && rx_second);
  a_rx_frame_restart :
  assert property (@(posedge clk) disable iff (!rst_n) !phy_link_up || phy_low |=> !rx_second);
  a_rx_gap_restart :
  assert property (@(posedge clk) disable iff (!rst_n) !phy_rx_valid |=> !rx_second);

  // Beats from before an entry that arrive from its acknowledgement up to the
  // first cycle without a beat never make a flit, including a beat 1 in the
  // cycle of the acknowledgement.
  logic draining;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      draining <= 1'b0;
    end else begin
      draining <= phy_link_up && phy_rx_valid && (phy_low || draining);
    end
  end

  a_rx_drain_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) phy_low || draining |-> !rx_valid);

endmodule
