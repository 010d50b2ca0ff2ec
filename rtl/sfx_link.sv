// One inter-socket link: transmitter, receiver and link state.
module sfx_link
  import sfx_pkg::*;
#(
    parameter int LINK    = 0,
    parameter int SOCKETS = 2
) (
    input logic clk,
    input logic rst_n,
    sfx_cfg_if.user cfg,
    input logic filter_ready,

    // TRANSMIT MESSAGES
    input  logic      tx_req_valid,
    input  link_msg_t tx_req,
    output logic      tx_req_ready,
    input  logic      tx_snp_valid,
    input  link_msg_t tx_snp,
    output logic      tx_snp_ready,
    input  logic      tx_rsp_valid,
    input  link_msg_t tx_rsp,
    output logic      tx_rsp_ready,
    input  logic      tx_dat_valid,
    input  link_dat_t tx_dat,
    output logic      tx_dat_ready,

    // RECEIVE MESSAGES
    output logic      rx_req_valid,
    output link_msg_t rx_req,
    input  logic      rx_req_ready,
    output logic      rx_snp_valid,
    output link_msg_t rx_snp,
    input  logic      rx_snp_ready,
    output logic      rx_rsp_valid,
    output link_msg_t rx_rsp,
    output logic      rx_dat_valid,
    output link_dat_t rx_dat,

    input logic req_credit_return,
    input logic snp_credit_return,

    // PHY
    output logic      phy_tx_valid,
    output flit_t     phy_tx_flit,
    input  logic      phy_rx_valid,
    input  flit_t     phy_rx_flit,
    input  logic      phy_link_up,
    output pm_state_e phy_pm_req,
    input  logic      phy_pm_ack,
    input  logic      phy_wake,

    output logic       fatal,
    output logic       busy,
    output err_event_t err
);

  localparam err_source_e SOURCE = err_source_e'(int'(SRC_LINK0) + LINK);

  sfx_link_ctl_if ctl ();

  logic enable;
  logic link_was_up;
  logic link_down;
  logic replay_limit_hit;
  logic crc_error;
  logic tx_busy;
  logic rx_busy;

  // ---------------------------------------------------------------------------
  // LINK STATE
  // ---------------------------------------------------------------------------
  assign enable = phy_link_up && !fatal && !cfg.isolated;
  assign link_down = link_was_up && !phy_link_up;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_was_up <= 1'b0;
      fatal       <= 1'b0;
    end else begin
      if (phy_link_up) begin
        link_was_up <= 1'b1;
      end
      if (replay_limit_hit || link_down) begin
        fatal <= 1'b1;
      end
    end
  end

  // Power states are not built yet, so the PHY is always asked to stay active.
  assign phy_pm_req = PM_ACTIVE;

  // ---------------------------------------------------------------------------
  // ERRORS
  // ---------------------------------------------------------------------------
  // One event a cycle: a CRC count that meets a fatal event in the same cycle
  // is dropped, because the fatal error ends the link anyway.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err <= '0;
    end else begin
      err        <= '0;
      err.source <= SOURCE;
      if (replay_limit_hit && !fatal) begin
        err.valid <= 1'b1;
        err.code  <= ERR_REPLAY_LIMIT;
      end else if (link_down && !fatal) begin
        err.valid <= 1'b1;
        err.code  <= ERR_LINK_DOWN;
      end else if (crc_error) begin
        err.valid <= 1'b1;
        err.code  <= ERR_CRC;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // TRANSMITTER AND RECEIVER
  // ---------------------------------------------------------------------------
  sfx_link_tx #(
      .SOCKETS(SOCKETS)
  ) u_tx (
      .clk              (clk),
      .rst_n            (rst_n),
      .enable           (enable),
      .filter_ready     (filter_ready),
      .replay_limit     (cfg.replay_limit),
      .bi_pack_timeout  (cfg.bi_pack_timeout),
      .tx_req_valid     (tx_req_valid),
      .tx_req           (tx_req),
      .tx_req_ready     (tx_req_ready),
      .tx_snp_valid     (tx_snp_valid),
      .tx_snp           (tx_snp),
      .tx_snp_ready     (tx_snp_ready),
      .tx_rsp_valid     (tx_rsp_valid),
      .tx_rsp           (tx_rsp),
      .tx_rsp_ready     (tx_rsp_ready),
      .tx_dat_valid     (tx_dat_valid),
      .tx_dat           (tx_dat),
      .tx_dat_ready     (tx_dat_ready),
      .req_credit_return(req_credit_return),
      .snp_credit_return(snp_credit_return),
      .ctl              (ctl.tx),
      .phy_tx_valid     (phy_tx_valid),
      .phy_tx_flit      (phy_tx_flit),
      .replay_limit_hit (replay_limit_hit),
      .busy             (tx_busy)
  );

  sfx_link_rx #(
      .SOCKETS(SOCKETS)
  ) u_rx (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (enable),
      .phy_rx_valid(phy_rx_valid),
      .phy_rx_flit (phy_rx_flit),
      .rx_req_valid(rx_req_valid),
      .rx_req      (rx_req),
      .rx_req_ready(rx_req_ready),
      .rx_snp_valid(rx_snp_valid),
      .rx_snp      (rx_snp),
      .rx_snp_ready(rx_snp_ready),
      .rx_rsp_valid(rx_rsp_valid),
      .rx_rsp      (rx_rsp),
      .rx_dat_valid(rx_dat_valid),
      .rx_dat      (rx_dat),
      .ctl         (ctl.rx),
      .crc_error   (crc_error),
      .busy        (rx_busy)
  );

  assign busy = tx_busy || rx_busy;

  // The power handshake inputs are unused until link power states are built.
  logic unused_pm;
  assign unused_pm = phy_pm_ack ^ phy_wake;

endmodule
