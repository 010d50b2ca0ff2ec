// Link transmitter: flit choice over the packer, credits, replay buffer and output stage.
module sfx_link_tx
  import sfx_pkg::*;
  import sfx_link_tx_pkg::*;
#(
    parameter int SOCKETS = 2,
    parameter int SLOT_CYCLES = 1,  // cycles per flit slot, 1 or 2
    parameter int ACK_TIMEOUT = 2 * (2 * PHY_LATENCY_MAX + 8)  // cycles
) (
    input logic       clk,
    input logic       rst_n,
    input logic       enable,          // link up, not fatal, not isolated
    input logic       filter_ready,
    input logic [7:0] replay_limit,
    input logic [7:0] bi_pack_timeout,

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

    input logic req_credit_return,
    input logic snp_credit_return,

    sfx_link_ctl_if.tx ctl,

    // POWER HANDSHAKE
    input  logic      seq_stop,  // no new sequenced flit
    input  logic      pm_send,   // handshake flit waiting
    input  link_ctl_e pm_ctl,
    input  pm_state_e pm_state,
    output logic      pm_sent,
    output logic      seq_sent,  // sequenced flit sent or resent

    output logic  phy_tx_valid,
    output flit_t phy_tx_flit,

    // EVENTS, WITH phy_tx_valid
    output logic sent_data_first,  // data flit sent for the first time
    output logic sent_replayed,    // flit resent

    output logic replay_limit_hit,
    output logic busy
);

  // ---------------------------------------------------------------------------
  // DECLARATIONS
  // ---------------------------------------------------------------------------
  sfx_link_tx_if tx ();

  logic slot;  // a flit may be chosen this cycle
  logic beat1_due;
  logic control_turn;  // a control flit waited through the last line
  logic credit_ok;

  logic send_beat1;
  logic send_replay;
  logic send_link;
  logic send_data;
  logic send_ctrl;
  logic send_credit;
  logic send_new;  // new sequenced flit
  replay_entry_t new_entry;

  logic pack_busy;
  logic credit_busy;
  logic replay_busy;

  // ---------------------------------------------------------------------------
  // PARTS
  // ---------------------------------------------------------------------------
  sfx_link_tx_pack u_pack (
      .clk            (clk),
      .rst_n          (rst_n),
      .bi_pack_timeout(bi_pack_timeout),
      .tx_req_valid   (tx_req_valid),
      .tx_req         (tx_req),
      .tx_req_ready   (tx_req_ready),
      .tx_snp_valid   (tx_snp_valid),
      .tx_snp         (tx_snp),
      .tx_snp_ready   (tx_snp_ready),
      .tx_rsp_valid   (tx_rsp_valid),
      .tx_rsp         (tx_rsp),
      .tx_rsp_ready   (tx_rsp_ready),
      .tx_dat_valid   (tx_dat_valid),
      .tx_dat         (tx_dat),
      .tx_dat_ready   (tx_dat_ready),
      .tx             (tx.pack),
      .busy           (pack_busy)
  );

  sfx_link_tx_credit #(
      .SOCKETS(SOCKETS)
  ) u_credit (
      .clk              (clk),
      .rst_n            (rst_n),
      .filter_ready     (filter_ready),
      .req_credit_return(req_credit_return),
      .snp_credit_return(snp_credit_return),
      .peer_credit_valid(ctl.peer_credit_valid),
      .peer_credit_vc   (ctl.peer_credit_vc),
      .peer_credit_count(ctl.peer_credit_count),
      .owe_rsp          (ctl.owe_rsp),
      .owe_dat          (ctl.owe_dat),
      .tx               (tx.credits),
      .busy             (credit_busy)
  );

  sfx_link_tx_replay #(
      .ACK_TIMEOUT(ACK_TIMEOUT)
  ) u_replay (
      .clk              (clk),
      .rst_n            (rst_n),
      .enable           (enable),
      .replay_limit     (replay_limit),
      .peer_ack_valid   (ctl.peer_ack_valid),
      .peer_ack         (ctl.peer_ack),
      .peer_replay_valid(ctl.peer_replay_valid),
      .peer_replay_seq  (ctl.peer_replay_seq),
      .tx               (tx.replay),
      .busy             (replay_busy)
  );

  sfx_link_tx_out u_out (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (enable),
      .slot            (slot),
      .replay_limit_hit(replay_limit_hit),
      .ack             (ctl.ack),
      .pm_ctl          (pm_ctl),
      .pm_state        (pm_state),
      .tx              (tx.out),
      .phy_tx_valid    (phy_tx_valid),
      .phy_tx_flit     (phy_tx_flit),
      .sent_data_first (sent_data_first),
      .sent_replayed   (sent_replayed)
  );

  // ---------------------------------------------------------------------------
  // FLIT SLOTS
  // ---------------------------------------------------------------------------
  // With two-cycle slots the PHY adapter sends each flit as two beats, so a
  // choice is followed by one cycle without one. The phase restarts whenever
  // the transmitter is disabled.
  if (SLOT_CYCLES == 1) begin : g_slot_every_cycle
    assign slot = 1'b1;
  end else if (SLOT_CYCLES == 2) begin : g_slot_two_cycles
    logic slot_gap;  // the last cycle was a flit slot

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_gap <= 1'b0;
      end else begin
        slot_gap <= enable && !slot_gap;
      end
    end

    assign slot = !slot_gap;
  end else begin : g_bad_slot_cycles
    $error("sfx_link_tx: SLOT_CYCLES must be 1 or 2");
  end

  // ---------------------------------------------------------------------------
  // FLIT CHOICE
  // ---------------------------------------------------------------------------
  // The second data flit of a line goes first, so a replay or a link flit
  // never splits a line on the wire. Between lines data and control
  // alternate when both are ready, to avoid starving headers.
  assign credit_ok = tx.credit_valid && tx.room_one;

  always_comb begin
    send_beat1 = 1'b0;
    send_replay = 1'b0;
    send_link = 1'b0;
    send_data = 1'b0;
    send_ctrl = 1'b0;
    send_credit = 1'b0;
    replay_limit_hit = 1'b0;
    if (enable && slot) begin
      if (beat1_due) begin
        send_beat1 = 1'b1;
      end else if (tx.replay_active) begin
        if (tx.replay_over) begin
          replay_limit_hit = 1'b1;
        end else begin
          send_replay = 1'b1;
        end
      end else if (ctl.replay_send || pm_send) begin
        send_link = 1'b1;
      end else if (!seq_stop) begin
        if (tx.data_ready && (!tx.ctrl_ready || !control_turn)) begin
          send_data = 1'b1;
        end else if (tx.ctrl_ready) begin
          send_ctrl = 1'b1;
        end else if (credit_ok) begin
          send_credit = 1'b1;
        end
      end
    end
  end

  assign send_new = send_beat1 || send_data || send_ctrl || send_credit;
  assign ctl.replay_sent = send_link && ctl.replay_send;
  assign pm_sent = send_link && !ctl.replay_send;
  assign seq_sent = send_new || send_replay;

  // NEW FLIT CONTENT
  always_comb begin
    new_entry = '0;
    new_entry.credit_vc = tx.credit_vc;
    new_entry.credit_count = tx.credit_count;
    if (send_beat1 || send_data) begin
      new_entry.is_data = 1'b1;
      new_entry.kind_field = tx.data_field;
      new_entry.payload = tx.data_payload;
    end else if (send_ctrl) begin
      new_entry.payload = tx.ctrl_payload;
    end
  end

  assign tx.send_beat1 = send_beat1;
  assign tx.send_replay = send_replay;
  assign tx.send_link = send_link;
  assign tx.link_replay = ctl.replay_send;
  assign tx.send_data = send_data;
  assign tx.send_ctrl = send_ctrl;
  assign tx.send_new = send_new;
  assign tx.new_entry = new_entry;

  // ---------------------------------------------------------------------------
  // LINE AND TURN STATE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat1_due    <= 1'b0;
      control_turn <= 1'b0;
    end else begin
      if (slot) begin
        beat1_due <= send_data;
      end

      if (send_data && tx.ctrl_ready) begin
        control_turn <= 1'b1;
      end else if (send_ctrl) begin
        control_turn <= 1'b0;
      end
    end
  end

  assign busy = pack_busy || credit_busy || replay_busy || beat1_due;

endmodule
