// One inter-socket link: transmitter, receiver, link state and power state.
module sfx_link
  import sfx_pkg::*;
#(
    parameter  int LINK        = 0,
    parameter  int SOCKETS     = 2,
    parameter  int SLOT_CYCLES = 1,  // cycles per flit slot: 1 duo, 2 quad
    parameter  bit RX_HOLD     = 0,  // RSP and DAT wait for the switch, for several links
    localparam int ERR_EVENTS  = 3   // one per error condition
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
    input  logic      rx_rsp_ready = 1'b1,
    output logic      rx_dat_valid,
    output link_dat_t rx_dat,
    input  logic      rx_dat_ready = 1'b1,

    input logic req_credit_return,
    input logic snp_credit_return,

    // POWER
    input  logic      pm_hold,  // tracker or snoop entries wait on the link
    input  logic      pm_wake,  // a request or snoop for the link is on its way
    output pm_state_e pm_state,

    // PHY
    output logic      phy_tx_valid,
    output flit_t     phy_tx_flit,
    input  logic      phy_rx_valid,
    input  flit_t     phy_rx_flit,
    input  logic      phy_link_up,
    output pm_state_e phy_pm_req,
    input  logic      phy_pm_ack,
    input  logic      phy_wake,

    // EVENTS FOR THE LINK COUNTERS
    output logic count_slot,        // flit slot while the link is up and active
    output logic count_data_first,  // data flit sent for the first time
    output logic count_replayed,    // flit resent

    output logic       fatal,
    output logic       busy,
    output err_event_t err  [ERR_EVENTS]
);

  localparam err_source_e SOURCE = err_source_e'(int'(SRC_LINK0) + LINK);
  localparam int IDLE_W = 16;
  localparam int RESEND_CYCLES = 2 * REPLAY_DEPTH;
  localparam int RESEND_W = $clog2(RESEND_CYCLES);
  localparam int PEER_OFFSET = 1 + LINK;

  // power states
  typedef enum logic [2:0] {
    PM_ST_ACTIVE,    // normal operation
    PM_ST_REQUEST,   // own entry request out, no new sequenced flits
    PM_ST_WITHDRAW,  // own request withdrawn, normal operation
    PM_ST_COMMIT,    // PHY asked for the target, waiting for the two-sided entry
    PM_ST_LOW,       // PHY in standby or sleep
    PM_ST_WAKE       // PHY asked for active, waiting for its acknowledgement
  } pm_fsm_e;

  sfx_link_ctl_if ctl ();  // transmitter side
  sfx_link_ctl_if rx_ctl ();  // receiver side

  logic enable;
  logic link_was_up;
  logic link_down;
  logic replay_limit_hit;
  logic rx_limit_hit;  // the receiver awaited a replay past the limit
  logic rx_timeout;  // the receiver got no good flit for its time-out
  logic limit_hit;
  logic crc_error;
  logic tx_busy;
  logic rx_busy;
  logic hold_busy;

  logic core_rsp_valid;
  link_msg_t core_rsp;
  logic core_dat_valid;
  link_dat_t core_dat;

  logic tx_enable;
  logic tx_valid;
  logic lane_on;
  logic wire_on;  // the PHY takes flits from this end
  logic seq_sent;
  logic seq_seen;
  logic tx_data_first;
  logic tx_replayed;

  pm_fsm_e pm_fsm;
  pm_fsm_e pm_fsm_next;
  pm_state_e pm_target;  // state of the handshake in progress, or of the PHY while low
  pm_state_e pm_target_next;
  logic pm_initiator;  // committed on the peer's acknowledgement
  logic pm_initiator_next;
  pm_state_e pm_req_q;
  pm_state_e pm_req_next;
  logic pm_req_settled;  // phy_pm_req unchanged since the last cycle
  logic [IDLE_W-1:0] idle_count;
  logic idle_restart;
  logic [RESEND_W-1:0] resend_timer;
  logic resend_due;
  logic resend_clear;

  logic answer_set;  // answer to the peer's handshake flit
  link_ctl_e answer_ctl;
  pm_state_e answer_state;
  logic answer_send;
  link_ctl_e answer_ctl_q;
  pm_state_e answer_state_q;
  logic answer_sent;
  logic own_set;  // own request or withdrawal, or its resend
  logic own_keep;
  logic own_send;
  logic own_send_next;
  logic own_wake;  // the own flit is a withdrawal
  logic wake_owed;  // the withdrawal has not been sent once
  logic withdraw_start;
  link_ctl_e own_ctl;
  pm_state_e own_state;
  logic own_sent;
  logic pm_flit_send;  // handshake flit waiting
  link_ctl_e pm_flit_ctl;
  pm_state_e pm_flit_state;
  logic pm_flit_sent;

  logic pm_rx_valid;  // handshake flit with a good CRC
  link_ctl_e pm_rx_ctl;
  pm_state_e pm_rx_state;
  logic rx_pm_req;
  logic rx_pm_ack;
  logic rx_pm_nak;
  logic rx_pm_wake;
  logic rx_target_ok;

  socket_t peer_socket;
  logic own_wins;  // the lower socket's request wins a crossing
  logic work;  // a message wants the link
  logic sleep_due;
  logic standby_due;
  logic pm_due;
  pm_state_e due_target;
  logic quiet;  // entry conditions hold at this end
  logic ack_ok;
  logic promote;
  logic leave_low;
  logic pm_tx_on;  // the PHY carries flits
  logic pm_seq_stop;  // no new sequenced flit
  logic pm_entry;  // the PHY has just entered standby or sleep
  logic pm_early_exit;  // exit begun before this end's entry acknowledgement
  logic pm_down_start;
  logic pm_down;  // the PHY entered and the exit has not ended
  logic pm_low;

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
      if (limit_hit || link_down) begin
        fatal <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ERRORS
  // ---------------------------------------------------------------------------
  // A CRC error in the cycle of a fatal error is still counted.
  logic      [ERR_EVENTS-1:0] err_event;
  err_code_e                  err_code  [ERR_EVENTS];

  assign limit_hit   = replay_limit_hit || rx_limit_hit || rx_timeout;
  assign err_event   = {crc_error, link_down && !fatal, limit_hit && !fatal};
  assign err_code[0] = ERR_REPLAY_LIMIT;
  assign err_code[1] = ERR_LINK_DOWN;
  assign err_code[2] = ERR_CRC;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < ERR_EVENTS; e++) begin
        err[e] <= '0;
      end
    end else begin
      for (int e = 0; e < ERR_EVENTS; e++) begin
        err[e].valid  <= err_event[e];
        err[e].code   <= err_code[e];
        err[e].source <= SOURCE;
        err[e].addr   <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // TRANSMITTER AND RECEIVER
  // ---------------------------------------------------------------------------
  sfx_link_tx #(
      .SOCKETS    (SOCKETS),
      .SLOT_CYCLES(SLOT_CYCLES)
  ) u_tx (
      .clk              (clk),
      .rst_n            (rst_n),
      .enable           (tx_enable),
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
      .seq_stop         (pm_seq_stop),
      .pm_send          (pm_flit_send),
      .pm_ctl           (pm_flit_ctl),
      .pm_state         (pm_flit_state),
      .pm_sent          (pm_flit_sent),
      .seq_sent         (seq_sent),
      .phy_tx_valid     (tx_valid),
      .phy_tx_flit      (phy_tx_flit),
      .sent_data_first  (tx_data_first),
      .sent_replayed    (tx_replayed),
      .replay_limit_hit (replay_limit_hit),
      .busy             (tx_busy)
  );

  sfx_link_rx #(
      .SOCKETS(SOCKETS)
  ) u_rx (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (enable),
      .replay_limit    (cfg.replay_limit),
      .phy_rx_valid    (phy_rx_valid),
      .phy_rx_flit     (phy_rx_flit),
      .rx_req_valid    (rx_req_valid),
      .rx_req          (rx_req),
      .rx_req_ready    (rx_req_ready),
      .rx_snp_valid    (rx_snp_valid),
      .rx_snp          (rx_snp),
      .rx_snp_ready    (rx_snp_ready),
      .rx_rsp_valid    (core_rsp_valid),
      .rx_rsp          (core_rsp),
      .rx_dat_valid    (core_dat_valid),
      .rx_dat          (core_dat),
      .ctl             (rx_ctl.rx),
      .pm_low          (pm_low),
      .pm_valid        (pm_rx_valid),
      .pm_ctl          (pm_rx_ctl),
      .pm_state        (pm_rx_state),
      .seq_seen        (seq_seen),
      .crc_error       (crc_error),
      .replay_limit_hit(rx_limit_hit),
      .receive_timeout (rx_timeout),
      .busy            (rx_busy)
  );

  // ---------------------------------------------------------------------------
  // RSP AND DAT TO THE SWITCH
  // ---------------------------------------------------------------------------
  assign ctl.ack               = rx_ctl.ack;
  assign ctl.replay_send       = rx_ctl.replay_send;
  assign rx_ctl.replay_sent    = ctl.replay_sent;
  assign ctl.peer_ack_valid    = rx_ctl.peer_ack_valid;
  assign ctl.peer_ack          = rx_ctl.peer_ack;
  assign ctl.peer_replay_valid = rx_ctl.peer_replay_valid;
  assign ctl.peer_replay_seq   = rx_ctl.peer_replay_seq;
  assign ctl.peer_credit_valid = rx_ctl.peer_credit_valid;
  assign ctl.peer_credit_vc    = rx_ctl.peer_credit_vc;
  assign ctl.peer_credit_count = rx_ctl.peer_credit_count;

  // With several links the switch may serve another link first. RSP and DAT
  // then wait in hold queues as deep as their credits, and a credit is owed
  // only when its message leaves, so nothing can be lost.
  if (RX_HOLD) begin : g_hold
    logic rsp_taken;
    logic dat_taken;
    logic rsp_busy;
    logic dat_busy;

    sfx_link_rx_hold #(
        .T    (link_msg_t),
        .DEPTH(LINK_RSP_CREDITS),
        .RAM_W(64)
    ) u_rsp_hold (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (core_rsp_valid),
        .in_data  (core_rsp),
        .out_valid(rx_rsp_valid),
        .out_data (rx_rsp),
        .out_ready(rx_rsp_ready),
        .taken    (rsp_taken),
        .busy     (rsp_busy)
    );

    sfx_link_rx_hold #(
        .T    (link_dat_t),
        .DEPTH(LINK_DAT_CREDITS),
        .RAM_W(BEAT_W)
    ) u_dat_hold (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (core_dat_valid),
        .in_data  (core_dat),
        .out_valid(rx_dat_valid),
        .out_data (rx_dat),
        .out_ready(rx_dat_ready),
        .taken    (dat_taken),
        .busy     (dat_busy)
    );

    assign ctl.owe_rsp = rsp_taken;
    assign ctl.owe_dat = dat_taken;
    assign hold_busy   = rsp_busy || dat_busy;
  end else begin : g_direct
    assign rx_rsp_valid = core_rsp_valid;
    assign rx_rsp       = core_rsp;
    assign rx_dat_valid = core_dat_valid;
    assign rx_dat       = core_dat;
    assign ctl.owe_rsp  = rx_ctl.owe_rsp && rx_rsp_ready;
    assign ctl.owe_dat  = rx_ctl.owe_dat && rx_dat_ready;
    assign hold_busy    = 1'b0;
  end

  assign busy = tx_busy || rx_busy || hold_busy;

  // ---------------------------------------------------------------------------
  // POWER STATE CONDITIONS
  // ---------------------------------------------------------------------------
  always_comb begin
    int sum;
    sum = int'(cfg.socket_id) + PEER_OFFSET;
    if (sum >= SOCKETS) begin
      sum = sum - SOCKETS;
    end
    peer_socket = socket_t'(sum);
  end

  assign own_wins = cfg.socket_id < peer_socket;

  assign rx_pm_req = pm_rx_valid && pm_rx_ctl == LCTL_PM_REQ;
  assign rx_pm_ack = pm_rx_valid && pm_rx_ctl == LCTL_PM_ACK;
  assign rx_pm_nak = pm_rx_valid && pm_rx_ctl == LCTL_PM_NAK;
  assign rx_pm_wake = pm_rx_valid && pm_rx_ctl == LCTL_PM_WAKE;
  assign rx_target_ok = pm_rx_state == PM_STANDBY || pm_rx_state == PM_SLEEP;

  assign work = tx_req_valid || tx_snp_valid || tx_rsp_valid || tx_dat_valid || pm_wake;

  assign sleep_due = cfg.sleep_idle != '0 && idle_count >= cfg.sleep_idle;
  assign standby_due = cfg.standby_idle != '0 && idle_count >= cfg.standby_idle;
  assign pm_due = sleep_due || standby_due;
  assign due_target = sleep_due ? PM_SLEEP : PM_STANDBY;

  assign quiet = cfg.pm_enable && enable && !busy && !pm_hold && !work && !phy_wake && !seq_seen;

  // The PHY may still answer the old request in the cycle after a change, so
  // the acknowledgement counts only once the request has settled.
  assign ack_ok = phy_pm_ack && pm_req_settled;

  // Standby is promoted to sleep through active, because the handshake needs
  // an active link.
  assign promote = pm_target == PM_STANDBY && sleep_due;
  assign leave_low = work || busy || phy_wake || !cfg.pm_enable || !enable || promote;

  assign resend_due = resend_timer == RESEND_W'(RESEND_CYCLES - 1);

  // ---------------------------------------------------------------------------
  // POWER STATE MACHINE
  // ---------------------------------------------------------------------------
  always_comb begin
    pm_fsm_next = pm_fsm;
    pm_target_next = pm_target;
    pm_initiator_next = pm_initiator;
    pm_req_next = pm_req_q;
    idle_restart = 1'b0;
    resend_clear = 1'b0;
    answer_set = 1'b0;
    answer_ctl = LCTL_PM_NAK;
    answer_state = PM_ACTIVE;
    own_set = 1'b0;
    unique case (pm_fsm)
      PM_ST_ACTIVE: begin
        if (rx_pm_req) begin
          answer_set   = 1'b1;
          answer_state = pm_rx_state;
          if (quiet && rx_target_ok) begin
            answer_ctl        = LCTL_PM_ACK;
            pm_fsm_next       = PM_ST_COMMIT;
            pm_target_next    = pm_rx_state;
            pm_initiator_next = 1'b0;
            pm_req_next       = pm_rx_state;
          end
        end else if (rx_pm_wake) begin
          answer_set = 1'b1;
        end else if (quiet && pm_due) begin
          own_set        = 1'b1;
          pm_fsm_next    = PM_ST_REQUEST;
          pm_target_next = due_target;
          resend_clear   = 1'b1;
        end
      end

      PM_ST_REQUEST: begin
        if (rx_pm_req && !own_wins) begin
          // crossing requests: the peer's wins and this end answers it
          answer_set   = 1'b1;
          answer_state = pm_rx_state;
          if (quiet && rx_target_ok) begin
            answer_ctl        = LCTL_PM_ACK;
            pm_fsm_next       = PM_ST_COMMIT;
            pm_target_next    = pm_rx_state;
            pm_initiator_next = 1'b0;
            pm_req_next       = pm_rx_state;
          end else begin
            pm_fsm_next  = PM_ST_ACTIVE;
            idle_restart = 1'b1;
          end
        end else if (rx_pm_ack && pm_rx_state == pm_target) begin
          pm_fsm_next       = PM_ST_COMMIT;
          pm_initiator_next = 1'b1;
          pm_req_next       = pm_target;
        end else if (rx_pm_nak && pm_rx_state == pm_target) begin
          pm_fsm_next  = PM_ST_ACTIVE;
          idle_restart = 1'b1;
        end else begin
          answer_set = rx_pm_wake;
          if (!quiet) begin
            own_set      = 1'b1;
            pm_fsm_next  = PM_ST_WITHDRAW;
            idle_restart = 1'b1;
            resend_clear = 1'b1;
          end else begin
            own_set = resend_due;
          end
        end
      end

      // The withdrawal holds until the peer confirms it, so that a late
      // answer to the old request is not taken for one to a new request. The
      // confirmation is the NAK that carries PM_ACTIVE, because an answer to
      // the withdrawn request carries its target.
      PM_ST_WITHDRAW: begin
        if ((rx_pm_nak && pm_rx_state == PM_ACTIVE) || seq_seen) begin
          pm_fsm_next = PM_ST_ACTIVE;
        end else begin
          answer_set   = rx_pm_req || rx_pm_wake;
          answer_state = rx_pm_req ? pm_rx_state : PM_ACTIVE;
          own_set      = resend_due;
        end
      end

      // A committed end never aborts on its own. Only the peer's withdrawal,
      // refusal or traffic returns the request to active, which is safe
      // because the PHY enters only while both ends request the state.
      PM_ST_COMMIT: begin
        if (phy_wake) begin
          pm_fsm_next = PM_ST_WAKE;
          pm_req_next = PM_ACTIVE;
        end else if (ack_ok) begin
          pm_fsm_next = PM_ST_LOW;
        end else if (rx_pm_wake || rx_pm_nak || seq_seen) begin
          // the responder confirms the withdrawal
          pm_fsm_next  = PM_ST_WAKE;
          pm_req_next  = PM_ACTIVE;
          idle_restart = 1'b1;
          answer_set   = !pm_initiator && !rx_pm_nak;
        end else if (rx_pm_req && !pm_initiator) begin
          // A repeated request means the acknowledgement was lost. A request
          // for another state, or an acknowledgement to this end, means the
          // ends disagree after crossing handshakes, and this end backs out.
          answer_set   = 1'b1;
          answer_state = pm_rx_state;
          if (pm_rx_state == pm_target) begin
            answer_ctl = LCTL_PM_ACK;
          end else begin
            pm_fsm_next  = PM_ST_WAKE;
            pm_req_next  = PM_ACTIVE;
            idle_restart = 1'b1;
          end
        end else if (rx_pm_req) begin
          // A request reaching a committed initiator means that the peer has
          // backed out, for example on a late NAK, so the PHY cannot enter.
          answer_set   = 1'b1;
          answer_state = pm_rx_state;
          pm_fsm_next  = PM_ST_WAKE;
          pm_req_next  = PM_ACTIVE;
          idle_restart = 1'b1;
        end else if (rx_pm_ack && !pm_initiator && pm_rx_state != pm_target) begin
          pm_fsm_next  = PM_ST_WAKE;
          pm_req_next  = PM_ACTIVE;
          idle_restart = 1'b1;
        end
      end

      // Only local work restarts the idle count. After a wake from the peer
      // both ends keep counting, so a peer that left standby to promote it
      // meets a sleep request from this end rather than a standby one, which
      // would win a crossing from the lower socket and repeat the promotion.
      PM_ST_LOW: begin
        if (leave_low) begin
          pm_fsm_next  = PM_ST_WAKE;
          pm_req_next  = PM_ACTIVE;
          idle_restart = work || busy;
        end
      end

      PM_ST_WAKE: begin
        if (ack_ok) begin
          pm_fsm_next    = PM_ST_ACTIVE;
          pm_target_next = PM_ACTIVE;
        end
      end

      default: begin
        pm_fsm_next = PM_ST_ACTIVE;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pm_fsm         <= PM_ST_ACTIVE;
      pm_target      <= PM_ACTIVE;
      pm_initiator   <= 1'b0;
      pm_req_q       <= PM_ACTIVE;
      pm_req_settled <= 1'b1;
      resend_timer   <= '0;
    end else begin
      pm_fsm         <= pm_fsm_next;
      pm_target      <= pm_target_next;
      pm_initiator   <= pm_initiator_next;
      pm_req_q       <= pm_req_next;
      pm_req_settled <= pm_req_next == pm_req_q;
      if (resend_clear || resend_due) begin
        resend_timer <= '0;
      end else begin
        resend_timer <= resend_timer + RESEND_W'(1);
      end
    end
  end

  // IDLE COUNT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_count <= '0;
    end else if (seq_sent || seq_seen || work || idle_restart) begin
      idle_count <= '0;
    end else if (idle_count != '1) begin
      idle_count <= idle_count + IDLE_W'(1);
    end
  end

  // HANDSHAKE FLITS
  // An answer and the own request or withdrawal wait in slots of their own,
  // and the answer goes first. A newer answer replaces an older one. The own
  // flit is dropped when the state moves on. Flits still waiting when the PHY
  // enters are dropped, because both ends are committed.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_send    <= 1'b0;
      answer_ctl_q   <= LCTL_PM_NAK;
      answer_state_q <= PM_ACTIVE;
    end else begin
      if (answer_set) begin
        answer_send    <= 1'b1;
        answer_ctl_q   <= answer_ctl;
        answer_state_q <= answer_state;
      end else if (answer_sent || pm_down_start) begin
        answer_send <= 1'b0;
      end
    end
  end

  // A withdrawal is sent at least once, also when a sequenced flit of the
  // peer ends it first while a replay holds the slot.
  assign withdraw_start = pm_fsm == PM_ST_REQUEST && pm_fsm_next == PM_ST_WITHDRAW;
  assign own_keep = pm_fsm_next == PM_ST_REQUEST || pm_fsm_next == PM_ST_WITHDRAW ||
      (wake_owed && own_wake && pm_fsm_next == PM_ST_ACTIVE);
  assign own_send_next = own_keep && (own_set || (own_send && !own_sent));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      own_send  <= 1'b0;
      own_wake  <= 1'b0;
      wake_owed <= 1'b0;
    end else begin
      own_send  <= own_send_next;
      wake_owed <= withdraw_start || (wake_owed && own_send_next && !(own_sent && own_wake));
      if (own_set) begin
        own_wake <= pm_fsm_next == PM_ST_WITHDRAW;
      end
    end
  end

  assign own_ctl = own_wake ? LCTL_PM_WAKE : LCTL_PM_REQ;
  assign own_state = own_wake ? PM_ACTIVE : pm_target;

  assign pm_flit_send = answer_send || own_send;
  assign pm_flit_ctl = answer_send ? answer_ctl_q : own_ctl;
  assign pm_flit_state = answer_send ? answer_state_q : own_state;
  assign answer_sent = pm_flit_sent && answer_send;
  assign own_sent = pm_flit_sent && !answer_send;

  // LOW POWER PERIOD
  // phy_wake comes only once the PHY has entered, so a committed end that
  // sees it before its own acknowledgement is in the same exit as its peer.
  // It is treated as entered, so that the receive time-out does not run
  // through an exit in which neither transmitter sends.
  assign pm_early_exit = pm_fsm == PM_ST_COMMIT && phy_wake;
  assign pm_down_start = pm_entry || pm_early_exit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pm_down <= 1'b0;
    end else if (pm_down_start) begin
      pm_down <= 1'b1;
    end else if (pm_fsm == PM_ST_WAKE && ack_ok) begin
      pm_down <= 1'b0;
    end
  end

  assign pm_low = pm_down_start || pm_down;

  assign pm_tx_on = pm_fsm == PM_ST_ACTIVE || pm_fsm == PM_ST_REQUEST ||
      pm_fsm == PM_ST_WITHDRAW || pm_fsm == PM_ST_COMMIT;
  assign pm_seq_stop = pm_fsm == PM_ST_REQUEST || pm_fsm == PM_ST_COMMIT;
  assign pm_entry = pm_fsm == PM_ST_COMMIT && pm_fsm_next == PM_ST_LOW;
  assign phy_pm_req = pm_req_q;
  assign pm_state = pm_fsm == PM_ST_LOW ? pm_target : PM_ACTIVE;

  // ---------------------------------------------------------------------------
  // PHY OUTPUT
  // ---------------------------------------------------------------------------
  // Nothing is chosen or numbered while the lanes are off, so no sequenced
  // flit is lost to the output mask after reset or during an exit.
  assign tx_enable = enable && pm_tx_on && lane_on;

  // The transmitter learns of the PHY's entry a cycle after phy_pm_ack, so
  // the flit already in its output register is masked here. The PHY carries
  // flits while it is active and during entry, up to its acknowledgement.
  // A fall of phy_link_up, or a fatal error found by the receiver, stops the
  // flit in the output register at once.
  assign lane_on = phy_pm_req == PM_ACTIVE ? phy_pm_ack : !phy_pm_ack;
  assign wire_on = lane_on && phy_link_up && !fatal;
  assign phy_tx_valid = tx_valid && wire_on;

  // The link sends a flit in every slot while it is up and active.
  assign count_slot = phy_tx_valid;
  assign count_data_first = tx_data_first && wire_on;
  assign count_replayed = tx_replayed && wire_on;

endmodule
