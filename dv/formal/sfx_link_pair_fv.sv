// Two link ends back to back through a channel that loses and corrupts flits, for formal proofs.
module sfx_link_pair_fv
  import sfx_pkg::*;
#(
    parameter int PROOF = 0,  // PROOF_ORDER, PROOF_CREDIT, PROOF_LIMIT or PROOF_PROGRESS
    parameter bit ALLOW_DROP = 1'b1,  // the channel may lose whole flits
    parameter int PROGRESS_BOUND = 48,  // cycles without a delivery while the channel is quiet
    parameter bit SHORT_TIMEOUT = PROOF == 2,  // ack time-out of 4 cycles instead of the design's
    parameter bit REACH = 1'b0  // add the covers that measure the proof depths
) (
    input logic clk,
    input logic rst_n,

    input logic [VCS-1:0] offer,  // side A offers the next message of each VC
    input logic           evict_space,  // SNP message is a back-invalidation
    input logic [    1:0] take_ready,  // side B takes REQ, SNP
    input logic [    1:0] free_entry,  // side B frees a REQ, SNP entry

    input logic [1:0] drop,  // per direction, 0 is A to B
    input logic [1:0] corrupt,
    input logic       go_quiet,  // the channel makes no more errors

    input logic [      7:0] replay_limit,
    input logic [SEQ_W-1:0] watched_seq
);

  // ---------------------------------------------------------------------------
  // CONSTANTS
  // ---------------------------------------------------------------------------
  localparam int SOCKETS = 2;
  localparam int HDR_VCS = 3;
  localparam int NUM_W = 8;  // message number, far more than a proof can send
  localparam int GHOST_W = 16;
  localparam int AGE_W = 8;

  localparam int PROOF_ORDER = 0;
  localparam int PROOF_CREDIT = 1;
  localparam int PROOF_LIMIT = 2;
  localparam int PROOF_PROGRESS = 3;

  // The progress proof takes every message at once and frees every entry at
  // once, the others leave both to the solver.
  localparam bit FREE_CONSUMER = PROOF != PROOF_PROGRESS;

  // A short ack time-out lets several replays of one flit, and the duplicates
  // they cause, fit into the depth of a proof.
  localparam int ACK_TIMEOUT = SHORT_TIMEOUT ? 4 : 2 * (2 * PHY_LATENCY_MAX + 8);

  typedef logic [NUM_W-1:0] number_t;
  typedef logic [GHOST_W-1:0] ghost_t;

  function automatic ghost_t full_credit(int vc);
    case (vc)
      VC_REQ:  return ghost_t'(link_req_credits(SOCKETS));
      VC_SNP:  return ghost_t'(link_snp_credits(SOCKETS));
      VC_RSP:  return ghost_t'(LINK_RSP_CREDITS);
      default: return ghost_t'(LINK_DAT_CREDITS);
    endcase
  endfunction

  function automatic link_msg_t numbered_msg(vc_e vc, number_t number, logic evict);
    link_msg_t msg;
    msg = '0;
    msg.vc = vc;
    msg.addr = LINE_W'(number);
    msg.src_tag.space = evict ? TAG_EVICT : TAG_OUT;
    return msg;
  endfunction

  function automatic link_dat_t numbered_dat(number_t number);
    link_dat_t dat;
    dat = '0;
    dat.beat = number[0];
    dat.data = BEAT_W'(number);
    return dat;
  endfunction

  // ---------------------------------------------------------------------------
  // RESET AND CONFIGURATION
  // ---------------------------------------------------------------------------
  logic first_cycle = 1'b1;
  logic [7:0] limit_q;
  logic [SEQ_W-1:0] watched_q;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    limit_q     <= replay_limit;
    watched_q   <= watched_seq;
  end

  always @(posedge clk) begin
    assume (rst_n == !first_cycle);
    if (PROOF == PROOF_LIMIT) begin
      assume (replay_limit >= 8'd1 && replay_limit <= 8'd8);
    end else begin
      assume (replay_limit == 8'd8);
    end
    if (!first_cycle) begin
      assume (replay_limit == limit_q);
      assume (watched_seq == watched_q);
    end
  end

  // ---------------------------------------------------------------------------
  // LINK ENDS
  // ---------------------------------------------------------------------------
  sfx_link_ctl_if ctl_a ();
  sfx_link_ctl_if ctl_b ();

  logic      [VCS-1:0] tx_valid_a;
  logic      [VCS-1:0] tx_ready_a;
  number_t             sent           [VCS];
  link_msg_t           tx_msg_a       [HDR_VCS];
  link_dat_t           tx_dat_a;

  logic                phy_valid_ab;
  flit_t               phy_flit_ab;
  logic                phy_valid_ba;
  flit_t               phy_flit_ba;
  logic                rx_valid_ab;
  flit_t               rx_flit_ab;
  logic                rx_valid_ba;
  flit_t               rx_flit_ba;

  logic                rx_req_valid_b;
  link_msg_t           rx_req_b;
  logic                rx_req_ready_b;
  logic                rx_snp_valid_b;
  link_msg_t           rx_snp_b;
  logic                rx_snp_ready_b;
  logic                rx_rsp_valid_b;
  link_msg_t           rx_rsp_b;
  logic                rx_dat_valid_b;
  link_dat_t           rx_dat_b;
  logic                req_return_b;
  logic                snp_return_b;

  logic                limit_hit_a;
  logic                limit_hit_b;

  // Side B sends nothing but acks, credits and replay requests, so its
  // receive outputs and busy flags are left open. The power handshake is held
  // off, so both ends stay active.
  /* verilator lint_off PINCONNECTEMPTY */
  /* verilator lint_off UNUSEDSIGNAL */
  logic                unused_ready_b;

  assign tx_valid_a = offer;
  assign tx_msg_a[VC_REQ] = numbered_msg(VC_REQ, sent[VC_REQ], 1'b0);
  assign tx_msg_a[VC_SNP] = numbered_msg(VC_SNP, sent[VC_SNP], evict_space);
  assign tx_msg_a[VC_RSP] = numbered_msg(VC_RSP, sent[VC_RSP], 1'b0);
  assign tx_dat_a = numbered_dat(sent[VC_DAT]);

  sfx_link_tx #(
      .SOCKETS    (SOCKETS),
      .ACK_TIMEOUT(ACK_TIMEOUT)
  ) u_tx_a (
      .clk              (clk),
      .rst_n            (rst_n),
      .enable           (1'b1),
      .filter_ready     (1'b1),
      .replay_limit     (replay_limit),
      .bi_pack_timeout  (8'd2),
      .tx_req_valid     (tx_valid_a[VC_REQ]),
      .tx_req           (tx_msg_a[VC_REQ]),
      .tx_req_ready     (tx_ready_a[VC_REQ]),
      .tx_snp_valid     (tx_valid_a[VC_SNP]),
      .tx_snp           (tx_msg_a[VC_SNP]),
      .tx_snp_ready     (tx_ready_a[VC_SNP]),
      .tx_rsp_valid     (tx_valid_a[VC_RSP]),
      .tx_rsp           (tx_msg_a[VC_RSP]),
      .tx_rsp_ready     (tx_ready_a[VC_RSP]),
      .tx_dat_valid     (tx_valid_a[VC_DAT]),
      .tx_dat           (tx_dat_a),
      .tx_dat_ready     (tx_ready_a[VC_DAT]),
      .req_credit_return(1'b0),
      .snp_credit_return(1'b0),
      .ctl              (ctl_a.tx),
      .seq_stop         (1'b0),
      .pm_send          (1'b0),
      .pm_ctl           (LCTL_PM_REQ),
      .pm_state         (PM_ACTIVE),
      .pm_sent          (),
      .seq_sent         (),
      .phy_tx_valid     (phy_valid_ab),
      .phy_tx_flit      (phy_flit_ab),
      .sent_data_first  (),
      .sent_replayed    (),
      .replay_limit_hit (limit_hit_a),
      .busy             ()
  );

  sfx_link_rx #(
      .SOCKETS(SOCKETS)
  ) u_rx_a (
      .clk              (clk),
      .rst_n            (rst_n),
      .enable           (1'b1),
      .replay_limit     (replay_limit),
      .phy_rx_valid     (rx_valid_ba),
      .phy_rx_flit      (rx_flit_ba),
      .rx_req_valid     (),
      .rx_req           (),
      .rx_req_ready     (1'b1),
      .rx_snp_valid     (),
      .rx_snp           (),
      .rx_snp_ready     (1'b1),
      .rx_rsp_valid     (),
      .rx_rsp           (),
      .rx_dat_valid     (),
      .rx_dat           (),
      .ctl              (ctl_a.rx),
      .pm_low           (1'b0),
      .pm_valid         (),
      .pm_ctl           (),
      .pm_state         (),
      .seq_seen         (),
      .crc_error        (),
      .replay_limit_hit (),
      .receive_timeout  (),
      .busy             ()
  );

  sfx_link_tx #(
      .SOCKETS    (SOCKETS),
      .ACK_TIMEOUT(ACK_TIMEOUT)
  ) u_tx_b (
      .clk              (clk),
      .rst_n            (rst_n),
      .enable           (1'b1),
      .filter_ready     (1'b1),
      .replay_limit     (replay_limit),
      .bi_pack_timeout  (8'd2),
      .tx_req_valid     (1'b0),
      .tx_req           ('0),
      .tx_req_ready     (unused_ready_b),
      .tx_snp_valid     (1'b0),
      .tx_snp           ('0),
      .tx_snp_ready     (),
      .tx_rsp_valid     (1'b0),
      .tx_rsp           ('0),
      .tx_rsp_ready     (),
      .tx_dat_valid     (1'b0),
      .tx_dat           ('0),
      .tx_dat_ready     (),
      .req_credit_return(req_return_b),
      .snp_credit_return(snp_return_b),
      .ctl              (ctl_b.tx),
      .seq_stop         (1'b0),
      .pm_send          (1'b0),
      .pm_ctl           (LCTL_PM_REQ),
      .pm_state         (PM_ACTIVE),
      .pm_sent          (),
      .seq_sent         (),
      .phy_tx_valid     (phy_valid_ba),
      .phy_tx_flit      (phy_flit_ba),
      .sent_data_first  (),
      .sent_replayed    (),
      .replay_limit_hit (limit_hit_b),
      .busy             ()
  );

  sfx_link_rx #(
      .SOCKETS(SOCKETS)
  ) u_rx_b (
      .clk              (clk),
      .rst_n            (rst_n),
      .enable           (1'b1),
      .replay_limit     (replay_limit),
      .phy_rx_valid     (rx_valid_ab),
      .phy_rx_flit      (rx_flit_ab),
      .rx_req_valid     (rx_req_valid_b),
      .rx_req           (rx_req_b),
      .rx_req_ready     (rx_req_ready_b),
      .rx_snp_valid     (rx_snp_valid_b),
      .rx_snp           (rx_snp_b),
      .rx_snp_ready     (rx_snp_ready_b),
      .rx_rsp_valid     (rx_rsp_valid_b),
      .rx_rsp           (rx_rsp_b),
      .rx_dat_valid     (rx_dat_valid_b),
      .rx_dat           (rx_dat_b),
      .ctl              (ctl_b.rx),
      .pm_low           (1'b0),
      .pm_valid         (),
      .pm_ctl           (),
      .pm_state         (),
      .seq_seen         (),
      .crc_error        (),
      .replay_limit_hit (),
      .receive_timeout  (),
      .busy             ()
  );
  /* verilator lint_on PINCONNECTEMPTY */
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // CHANNEL
  // ---------------------------------------------------------------------------
  // A corrupted flit has bit 0 of its CRC flipped. Every single-bit error is
  // caught by CRC-16 and the receiver ignores the rest of a flit that fails the
  // check, so the position of the flip makes no difference. A burst that the
  // polynomial divides would pass the check and is outside the model.
  logic quiet;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet <= 1'b0;
    end else if (go_quiet) begin
      quiet <= 1'b1;
    end
  end

  assign rx_valid_ab = phy_valid_ab && !(ALLOW_DROP && drop[0] && !quiet);
  assign rx_valid_ba = phy_valid_ba && !(ALLOW_DROP && drop[1] && !quiet);
  localparam flit_t CRC_FLIP = flit_t'(FLIT_W'(1) << (FLIT_W - CRC_W));

  assign rx_flit_ab = phy_flit_ab ^ ((corrupt[0] && !quiet) ? CRC_FLIP : '0);
  assign rx_flit_ba = phy_flit_ba ^ ((corrupt[1] && !quiet) ? CRC_FLIP : '0);

  // ---------------------------------------------------------------------------
  // SENDER
  // ---------------------------------------------------------------------------
  // An offered message stays offered until it is taken, as every unit does.
  logic [VCS-1:0] stalled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stalled <= '0;
      for (int v = 0; v < VCS; v++) begin
        sent[v] <= '0;
      end
    end else begin
      stalled <= tx_valid_a & ~tx_ready_a;
      for (int v = 0; v < VCS; v++) begin
        if (tx_valid_a[v] && tx_ready_a[v]) begin
          sent[v] <= sent[v] + number_t'(1);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assume ((stalled & ~offer) == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // RECEIVER
  // ---------------------------------------------------------------------------
  number_t delivered[VCS];
  logic [VCS-1:0] deliver;
  number_t deliver_number[VCS];
  logic [VCS-1:0] deliver_shape_ok;
  number_t held_req;
  number_t held_snp;

  assign rx_req_ready_b = FREE_CONSUMER ? take_ready[0] : 1'b1;
  assign rx_snp_ready_b = FREE_CONSUMER ? take_ready[1] : 1'b1;
  assign req_return_b = held_req != '0 && (FREE_CONSUMER ? free_entry[0] : 1'b1);
  assign snp_return_b = held_snp != '0 && (FREE_CONSUMER ? free_entry[1] : 1'b1);

  assign deliver[VC_REQ] = rx_req_valid_b && rx_req_ready_b;
  assign deliver[VC_SNP] = rx_snp_valid_b && rx_snp_ready_b;
  assign deliver[VC_RSP] = rx_rsp_valid_b;
  assign deliver[VC_DAT] = rx_dat_valid_b;
  assign deliver_number[VC_REQ] = rx_req_b.addr[NUM_W-1:0];
  assign deliver_number[VC_SNP] = rx_snp_b.addr[NUM_W-1:0];
  assign deliver_number[VC_RSP] = rx_rsp_b.addr[NUM_W-1:0];
  assign deliver_number[VC_DAT] = rx_dat_b.data[NUM_W-1:0];
  assign deliver_shape_ok[VC_REQ] = rx_req_b.vc == VC_REQ && rx_req_b.addr[LINE_W-1:NUM_W] == '0;
  assign deliver_shape_ok[VC_SNP] = rx_snp_b.vc == VC_SNP && rx_snp_b.addr[LINE_W-1:NUM_W] == '0;
  assign deliver_shape_ok[VC_RSP] = rx_rsp_b.vc == VC_RSP && rx_rsp_b.addr[LINE_W-1:NUM_W] == '0;
  assign deliver_shape_ok[VC_DAT] = rx_dat_b.beat == rx_dat_b.data[0] &&
      rx_dat_b.data[BEAT_W-1:NUM_W] == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_req <= '0;
      held_snp <= '0;
      for (int v = 0; v < VCS; v++) begin
        delivered[v] <= '0;
      end
    end else begin
      held_req <= held_req + number_t'(deliver[VC_REQ]) - number_t'(req_return_b);
      held_snp <= held_snp + number_t'(deliver[VC_SNP]) - number_t'(snp_return_b);
      for (int v = 0; v < VCS; v++) begin
        if (deliver[v]) begin
          delivered[v] <= delivered[v] + number_t'(1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CREDIT BOOKKEEPING
  // ---------------------------------------------------------------------------
  // Credits are counted where a flit is first built (written into the replay
  // buffer), where side A should accept it, and where a receive slot is freed.
  // The two counters of the design are then compared against them.
  ghost_t created[VCS];  // headers and data flits A built per VC
  ghost_t returned[VCS];  // slots B freed per VC
  ghost_t credit_sent[VCS];  // credit returns B built
  ghost_t credit_taken[VCS];  // credit returns A should have counted
  ghost_t created_now[VCS];
  ghost_t returned_now[VCS];
  ghost_t credit_total[VCS];
  flit_hdr_t built_hdr[HDRS_PER_FLIT];

  always_comb begin
    for (int s = 0; s < HDRS_PER_FLIT; s++) begin
      built_hdr[s] = flit_hdr_t'(u_tx_a.new_entry.payload[s*HDR_W+:HDR_W]);
    end
    for (int v = 0; v < VCS; v++) begin
      created_now[v] = '0;
      if (u_tx_a.send_new) begin
        if (v == int'(VC_DAT)) begin
          created_now[v] = ghost_t'(u_tx_a.new_entry.is_data);
        end else if (!u_tx_a.new_entry.is_data) begin
          for (int s = 0; s < HDRS_PER_FLIT; s++) begin
            if (built_hdr[s].valid && built_hdr[s].vc == vc_e'(v)) begin
              created_now[v] = created_now[v] + ghost_t'(1);
            end
          end
        end
      end
    end
    returned_now[VC_REQ] = ghost_t'(req_return_b);
    returned_now[VC_SNP] = ghost_t'(snp_return_b);
    returned_now[VC_RSP] = ghost_t'(ctl_b.owe_rsp);
    returned_now[VC_DAT] = ghost_t'(ctl_b.owe_dat);
  end

  // Side A should take a flit when it arrives intact with the next sequence
  // number. This is followed here from the channel, with the receiver's two
  // register stages, rather than read from the receiver.
  logic seen_valid;
  logic [SEQ_W-1:0] seen_seq;
  logic seen_sequenced;
  vc_e seen_vc;
  logic [CREDIT_COUNT_W-1:0] seen_count;
  logic [SEQ_W-1:0] expected_a;
  logic take_valid;
  vc_e take_vc;
  logic [CREDIT_COUNT_W-1:0] take_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_valid <= 1'b0;
      take_valid <= 1'b0;
      expected_a <= '0;
    end else begin
      seen_valid <= rx_valid_ba && !(corrupt[1] && !quiet);
      take_valid <= seen_valid && seen_sequenced && seen_seq == expected_a && seen_count != '0;
      if (seen_valid && seen_sequenced && seen_seq == expected_a) begin
        expected_a <= expected_a + SEQ_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    seen_seq       <= rx_flit_ba.trailer.seq;
    seen_sequenced <= rx_flit_ba.trailer.kind == FLIT_CONTROL ||
        rx_flit_ba.trailer.kind == FLIT_DATA;
    seen_vc        <= rx_flit_ba.trailer.credit_vc;
    seen_count     <= rx_flit_ba.trailer.credit_count;
    take_vc        <= seen_vc;
    take_count     <= seen_count;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int v = 0; v < VCS; v++) begin
        created[v]      <= '0;
        returned[v]     <= '0;
        credit_sent[v]  <= '0;
        credit_taken[v] <= '0;
      end
    end else begin
      for (int v = 0; v < VCS; v++) begin
        created[v]  <= created[v] + created_now[v];
        returned[v] <= returned[v] + returned_now[v];
        if (u_tx_b.send_new && u_tx_b.new_entry.credit_vc == vc_e'(v)) begin
          credit_sent[v] <= credit_sent[v] + ghost_t'(u_tx_b.new_entry.credit_count);
        end
        if (take_valid && take_vc == vc_e'(v)) begin
          credit_taken[v] <= credit_taken[v] + ghost_t'(take_count);
        end
      end
    end
  end

  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      credit_total[v] = ghost_t'(u_tx_a.u_credit.credit[v]) +
          (credit_sent[v] - credit_taken[v]) + ghost_t'(u_tx_b.u_credit.owed[v]) +
          (created[v] - returned[v]);
    end
  end

  // ---------------------------------------------------------------------------
  // PROGRESS AND REPLAY MONITORS
  // ---------------------------------------------------------------------------
  logic [AGE_W-1:0] age[VCS];  // quiet cycles since the last delivery with messages pending
  logic [AGE_W-1:0] watched_starts;  // replays that began with the watched flit as the oldest
  logic pass_fresh;  // a replay has started and sent nothing yet
  logic watched_oldest;
  function automatic logic built_hdr_valid(flit_t flit);
    flit_hdr_t hdr;
    hdr = flit_hdr_t'(flit.payload[HDR_W-1:0]);
    return hdr.valid;
  endfunction

  logic lost_valid;  // a flit from A with a message was lost or corrupted
  logic [SEQ_W-1:0] lost_seq;
  logic recovered;  // B took that flit in order after all

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watched_starts <= '0;
      pass_fresh    <= 1'b0;
      lost_valid    <= 1'b0;
      lost_seq      <= '0;
      for (int v = 0; v < VCS; v++) begin
        age[v] <= '0;
      end
    end else begin
      for (int v = 0; v < VCS; v++) begin
        if (!quiet || deliver[v] || sent[v] == delivered[v]) begin
          age[v] <= '0;
        end else if (age[v] != '1) begin
          age[v] <= age[v] + AGE_W'(1);
        end
      end
      if (!lost_valid && phy_valid_ab && (rx_flit_ab != phy_flit_ab || !rx_valid_ab) &&
          (phy_flit_ab.trailer.kind == FLIT_DATA ||
           (phy_flit_ab.trailer.kind == FLIT_CONTROL && built_hdr_valid(phy_flit_ab)))) begin
        lost_valid <= 1'b1;
        lost_seq   <= phy_flit_ab.trailer.seq;
      end
      // A new flit with the watched number restarts the count, because
      // sequence numbers wrap after 128 flits. Flits resent only because an
      // older one was lost are not counted.
      if (u_tx_a.u_replay.replay_start) begin
        pass_fresh <= 1'b1;
      end else if (u_tx_a.send_replay) begin
        pass_fresh <= 1'b0;
      end
      if (u_tx_a.send_new && u_tx_a.u_replay.next_seq == watched_seq) begin
        watched_starts <= '0;
      end else if (u_tx_a.send_replay && pass_fresh && watched_oldest &&
                   u_tx_a.u_replay.replay_ptr == watched_seq) begin
        watched_starts <= watched_starts + AGE_W'(1);
      end
    end
  end

  assign watched_oldest = u_tx_a.u_replay.window_used != '0 &&
      u_tx_a.u_replay.acked_seq + SEQ_W'(1) == watched_seq;

  assign recovered = lost_valid && u_rx_b.in_order && u_rx_b.in_flit.trailer.seq == lost_seq;

  // The progress bound holds only within the replay limit.
  always @(posedge clk) begin
    if (PROOF == PROOF_PROGRESS) begin
      assume (!limit_hit_a && !limit_hit_b);
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  // The message counters stay far below their wrap in any proof depth, and a
  // sequence number is sent at most 127 times before it could repeat.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int v = 0; v < VCS; v++) begin
        if (PROOF == PROOF_ORDER && deliver[v]) begin
          assert (deliver_number[v] == delivered[v] && deliver_shape_ok[v]);
          assert (delivered[v] != sent[v]);
        end
        if (PROOF == PROOF_CREDIT) begin
          assert (credit_total[v] == full_credit(v));
          assert ((created[v] - returned[v]) <= full_credit(v));
        end
        if (PROOF == PROOF_PROGRESS) begin
          assert (age[v] <= AGE_W'(PROGRESS_BOUND));
        end
      end
      if (PROOF == PROOF_LIMIT) begin
        a_replay_limit : assert (watched_starts <= AGE_W'(limit_q));
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      c_limit_hit : cover (limit_hit_a);
      c_recovered : cover (recovered);
    end
  end

  // Steps at which the proof depths are measured, for the reach tasks only.
  always @(posedge clk) begin
    if (rst_n && REACH) begin
      c_out_of_order : cover (u_rx_b.out_of_order);
      c_duplicate : cover (u_rx_b.in_good && u_rx_b.in_sequenced &&
                           u_rx_b.in_distance >= SEQ_W'(REPLAY_DEPTH));
      c_replay_start : cover (u_tx_a.u_replay.replay_start);
      c_deliver_req : cover (deliver[VC_REQ]);
      c_deliver_dat : cover (deliver[VC_DAT]);
      c_quiet_delivery : cover (quiet && deliver[VC_DAT]);
    end
  end

endmodule
