// PHY beat adapter: one 304-bit flit as two 152-bit beats on consecutive cycles.
module sfx_phy_beat
  import sfx_pkg::*;
#(
    localparam int LANES = FLIT_W / 2
) (
    input logic      clk,
    input logic      rst_n,
    input logic      phy_link_up,
    input pm_state_e phy_pm_req,
    input logic      phy_pm_ack,

    // FLIT SIDE, AT MOST ONE FLIT EVERY TWO CYCLES
    input  logic  tx_valid,
    input  flit_t tx_flit,
    output logic  rx_valid,
    output flit_t rx_flit,

    // BEAT SIDE
    output logic             phy_tx_valid,
    output logic [LANES-1:0] phy_tx_data,
    input  logic             phy_rx_valid,
    input  logic [LANES-1:0] phy_rx_data
);

  // ---------------------------------------------------------------------------
  // TRANSMIT
  // ---------------------------------------------------------------------------
  // Beat 0 leaves with the flit, straight from the transmitter's output
  // register, and beat 1 follows from here in the next cycle.
  logic tx_second;  // beat 1 goes out this cycle
  logic [LANES-1:0] tx_upper;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_second <= 1'b0;
    end else begin
      tx_second <= tx_valid && phy_link_up;
    end
  end

  always_ff @(posedge clk) begin
    if (tx_valid) begin
      tx_upper <= tx_flit[FLIT_W-1:LANES];
    end
  end

  assign phy_tx_valid = phy_link_up && (tx_valid || tx_second);
  assign phy_tx_data  = tx_second ? tx_upper : tx_flit[LANES-1:0];

  // ---------------------------------------------------------------------------
  // RECEIVE
  // ---------------------------------------------------------------------------
  // Framing restarts while the link is down and in every cycle without a
  // valid beat, because the two beats of a flit are consecutive.
  //
  // Beats sent before a standby or sleep entry still arrive after the PHY
  // acknowledges it, possibly after this end has asked to leave again. They
  // are dropped up to the first cycle without a beat, since counting them from
  // the middle of the run could leave every later flit one beat off. The peer
  // stops at the same entry, so that gap comes before the first beat after the
  // exit. The acknowledgement counts only once the request has settled, as in
  // the link. A beat 1 can arrive in the cycle of the acknowledgement with its
  // beat 0 taken in the cycle before, so the output is gated with the hold as
  // well. The receiver registers its input, so the flit is assembled here
  // without a register of its own.
  logic rx_second;  // the next valid beat is beat 1
  logic rx_drain;  // beats from before the entry are still arriving
  logic rx_hold;  // beats are dropped
  logic [LANES-1:0] rx_lower;
  pm_state_e pm_req_q;
  logic phy_low;  // the PHY is in standby or sleep

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pm_req_q <= PM_ACTIVE;
    end else begin
      pm_req_q <= phy_pm_req;
    end
  end

  assign phy_low = phy_pm_req != PM_ACTIVE && phy_pm_req == pm_req_q && phy_pm_ack;
  assign rx_hold = phy_low || rx_drain;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_drain <= 1'b0;
    end else begin
      rx_drain <= phy_link_up && phy_rx_valid && rx_hold;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !phy_link_up || !phy_rx_valid || rx_hold) begin
      rx_second <= 1'b0;
    end else begin
      rx_second <= !rx_second;
    end
  end

  always_ff @(posedge clk) begin
    if (phy_rx_valid && !rx_second) begin
      rx_lower <= phy_rx_data;
    end
  end

  assign rx_valid = phy_link_up && phy_rx_valid && rx_second && !rx_hold;
  assign rx_flit  = flit_t'({phy_rx_data, rx_lower});

endmodule
