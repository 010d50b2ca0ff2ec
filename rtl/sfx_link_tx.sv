// Link transmitter: VC queues, credits, header packing, replay and flit output.
module sfx_link_tx
  import sfx_pkg::*;
#(
    parameter int SOCKETS = 2,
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

    output logic replay_limit_hit,
    output logic busy
);

  // ---------------------------------------------------------------------------
  // CONSTANTS AND TYPES
  // ---------------------------------------------------------------------------
  localparam int HDR_VCS = 3;  // VC_REQ, VC_SNP, VC_RSP share control flits
  localparam int HDR_HEADS = HDRS_PER_FLIT;
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int TAKE_W = 2;
  localparam int TOTAL_W = 4;  // sum of three counts of up to 3
  localparam int SLOT_W = $clog2(REPLAY_DEPTH);
  localparam int REPLAY_COUNT_W = 9;  // counts up to a limit of 255 plus one
  localparam int ACK_TIMER_W = $clog2(ACK_TIMEOUT + 1);
  localparam int BI_TIMER_W = 8;
  localparam logic [CREDIT_COUNT_W-1:0] CREDIT_COUNT_MAX = '1;

  typedef logic [LINK_CREDIT_W-1:0] credit_t;

  localparam credit_t FULL_REQ = credit_t'(link_req_credits(SOCKETS));
  localparam credit_t FULL_SNP = credit_t'(link_snp_credits(SOCKETS));
  localparam credit_t FULL_RSP = credit_t'(LINK_RSP_CREDITS);
  localparam credit_t FULL_DAT = credit_t'(LINK_DAT_CREDITS);

  // flit fields kept for a resend, which rebuilds ack and crc
  typedef struct packed {
    logic is_data;
    vc_e credit_vc;
    logic [CREDIT_COUNT_W-1:0] credit_count;
    logic [KIND_FIELD_W-1:0] kind_field;
    logic [FLIT_PAYLOAD_W-1:0] payload;
  } replay_entry_t;

  localparam int REPLAY_W = $bits(replay_entry_t);

  // ---------------------------------------------------------------------------
  // DECLARATIONS
  // ---------------------------------------------------------------------------
  credit_t full_credit[VCS];
  credit_t credit[VCS];  // peer receive slots we may use
  credit_t owed[VCS];  // own receive slots not yet returned to the peer
  credit_t credit_used[VCS];
  credit_t credit_gain[VCS];
  credit_t owed_gain[VCS];
  credit_t owed_left[VCS];
  credit_t owed_offer[VCS];
  credit_t owed_kept[VCS];
  credit_t owed_next[VCS];
  credit_t credit_next[VCS];

  logic [HDR_VCS-1:0] hq_push_valid;
  link_msg_t hq_push_data[HDR_VCS];
  logic [HDR_VCS-1:0] hq_push_ready;
  logic [TAKE_W-1:0] hq_pop[HDR_VCS];
  logic [QUEUE_COUNT_W-1:0] hq_count[HDR_VCS];
  logic [HDR_HEADS-1:0][LINK_MSG_W-1:0] hq_head[HDR_VCS];

  logic dq_pop;
  logic [QUEUE_COUNT_W-1:0] dq_count;
  logic [0:0][LINK_DAT_W-1:0] dq_head;

  logic [SEQ_W-1:0] next_seq;
  logic [SEQ_W-1:0] acked_seq;  // last sequence number the peer acknowledged
  logic [SEQ_W-1:0] window_used;
  logic room_one;
  logic room_two;
  logic ack_advance;
  logic ack_moved;  // the oldest unacknowledged flit changes

  logic replay_active;
  logic [SEQ_W-1:0] replay_ptr;
  logic replay_request;
  logic replay_start;
  logic [SEQ_W-1:0] replay_start_seq;
  logic [REPLAY_COUNT_W-1:0] replay_count;  // replays from the oldest unacknowledged flit
  logic replay_over;
  logic [ACK_TIMER_W-1:0] ack_timer;
  logic ack_timeout;

  logic beat1_due;
  logic control_turn;  // a control flit waited through the last line
  logic [1:0] hdr_rr;  // VC that fills the first header slots next
  logic [1:0] credit_rr;
  logic [BI_TIMER_W-1:0] bi_timer;

  // packing
  logic [TAKE_W-1:0] avail[HDR_VCS];
  logic [TAKE_W-1:0] take[HDR_VCS];
  logic [TAKE_W-1:0] slot_base[HDR_VCS];
  logic [TOTAL_W-1:0] avail_total;
  logic snp_all_bi;  // every available SNP header is a back-invalidation
  logic bi_wait;
  flit_hdr_t slot_hdr[HDRS_PER_FLIT];
  logic snp_head_bi;
  logic bi_expired;
  logic ctrl_ok;
  logic data_ok;
  logic credit_ok;

  // flit choice
  logic send_beat1;
  logic send_replay;
  logic send_link;
  logic send_data;
  logic send_ctrl;
  logic send_credit;
  logic send_new;  // new sequenced flit

  logic [VCS-1:0] credit_eligible;
  vc_e credit_pick;
  logic [CREDIT_COUNT_W-1:0] credit_pick_count;
  logic credit_pick_valid;

  replay_entry_t new_entry;
  replay_entry_t replay_rdata;
  logic [REPLAY_W-1:0] replay_rdata_raw;

  // stage between the choice and the output register
  logic stage_valid;
  logic stage_replay;
  flit_kind_e stage_kind;
  logic [SEQ_W-1:0] stage_seq;
  replay_entry_t stage_entry;
  replay_entry_t stage_entry_next;
  replay_entry_t out_entry;
  flit_t out_flit;
  logic [CRC_W-1:0] out_crc;

  // ---------------------------------------------------------------------------
  // HEADER AND DATA QUEUES
  // ---------------------------------------------------------------------------
  assign hq_push_valid = {tx_rsp_valid, tx_snp_valid, tx_req_valid};
  assign hq_push_data[VC_REQ] = tx_req;
  assign hq_push_data[VC_SNP] = tx_snp;
  assign hq_push_data[VC_RSP] = tx_rsp;
  assign tx_req_ready = hq_push_ready[VC_REQ];
  assign tx_snp_ready = hq_push_ready[VC_SNP];
  assign tx_rsp_ready = hq_push_ready[VC_RSP];

  for (genvar v = 0; v < HDR_VCS; v++) begin : g_hdr_queue
    sfx_link_txq #(
        .WIDTH(LINK_MSG_W),
        .DEPTH(QUEUE_DEPTH),
        .POPS (HDR_HEADS)
    ) u_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(hq_push_valid[v]),
        .push_data (hq_push_data[v]),
        .push_ready(hq_push_ready[v]),
        .pop_count (hq_pop[v]),
        .count     (hq_count[v]),
        .head      (hq_head[v])
    );
  end

  sfx_link_txq #(
      .WIDTH(LINK_DAT_W),
      .DEPTH(QUEUE_DEPTH),
      .POPS (1)
  ) u_dat_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(tx_dat_valid),
      .push_data (tx_dat),
      .push_ready(tx_dat_ready),
      .pop_count (dq_pop),
      .count     (dq_count),
      .head      (dq_head)
  );

  // The socket field of a message only routes it to this link, and a
  // function reads one field of a queue word.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [KIND_FIELD_W-1:0] data_field_of(link_dat_t dat);
    data_tag_t field;
    field.meta = dat.meta;
    field.beat = dat.beat;
    field.tag  = dat.tag;
    return field;
  endfunction

  function automatic beat_t data_payload_of(link_dat_t dat);
    return dat.data;
  endfunction

  function automatic logic is_back_invalidation(link_msg_t msg);
    return msg.src_tag.space == TAG_EVICT;
  endfunction

  function automatic flit_hdr_t header_of(link_msg_t msg, vc_e vc);
    flit_hdr_t hdr;
    hdr         = '0;
    hdr.valid   = 1'b1;
    hdr.vc      = vc;
    hdr.op      = msg.op;
    hdr.addr    = msg.addr;
    hdr.src_tag = msg.src_tag;
    hdr.dst_tag = msg.dst_tag;
    hdr.state   = msg.state;
    hdr.poison  = msg.poison;
    return hdr;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // REPLAY WINDOW
  // ---------------------------------------------------------------------------
  assign window_used = next_seq - acked_seq - SEQ_W'(1);
  assign room_one = window_used < SEQ_W'(REPLAY_DEPTH);
  assign room_two = window_used < SEQ_W'(REPLAY_DEPTH - 1);

  assign ack_advance = ctl.peer_ack_valid && (ctl.peer_ack - acked_seq) <= window_used;
  assign ack_moved = ack_advance && ctl.peer_ack != acked_seq;

  // A request for next_seq names nothing unsent and is ignored.
  assign replay_request = ctl.peer_replay_valid &&
      (ctl.peer_replay_seq - acked_seq - SEQ_W'(1)) < window_used;

  // ---------------------------------------------------------------------------
  // ACK TIME-OUT
  // ---------------------------------------------------------------------------
  // A lost flit with nothing sequenced behind it leaves the receiver no gap to
  // see, so the transmitter resends from the oldest flit when no ack has come
  // back for ACK_TIMEOUT cycles. The timer is held during a replay, because
  // every replay starts with the oldest flit.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_timer <= '0;
    end else if (window_used == '0 || ack_moved || replay_active || replay_start) begin
      ack_timer <= '0;
    end else if (enable) begin
      ack_timer <= ack_timer + ACK_TIMER_W'(1);
    end
  end

  assign ack_timeout = ack_timer == ACK_TIMER_W'(ACK_TIMEOUT);

  // A request flit carries the ack just below the number it names, so every
  // replay starts at the oldest unacknowledged flit and one count serves.
  assign replay_start = replay_request || ack_timeout;
  assign replay_start_seq = replay_request ? ctl.peer_replay_seq : acked_seq + SEQ_W'(1);

  // ---------------------------------------------------------------------------
  // HEADER PACKING
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int v = 0; v < HDR_VCS; v++) begin
      avail[v] = TAKE_W'(HDR_HEADS);
      if (hq_count[v] < QUEUE_COUNT_W'(avail[v])) begin
        avail[v] = TAKE_W'(hq_count[v]);
      end
      if (credit[v] < credit_t'(avail[v])) begin
        avail[v] = TAKE_W'(credit[v]);
      end
    end
  end

  // The VC at hdr_rr fills the first slots, the next VCs the rest.
  always_comb begin
    logic [TAKE_W-1:0] free;
    int v;
    free = TAKE_W'(HDR_HEADS);
    for (int v0 = 0; v0 < HDR_VCS; v0++) begin
      take[v0] = '0;
      slot_base[v0] = '0;
    end
    for (int k = 0; k < HDR_VCS; k++) begin
      v = int'(hdr_rr) + k;
      if (v >= HDR_VCS) begin
        v = v - HDR_VCS;
      end
      slot_base[v] = TAKE_W'(HDR_HEADS) - free;
      take[v] = (avail[v] < free) ? avail[v] : free;
      free = free - take[v];
    end
  end

  always_comb begin
    for (int s = 0; s < HDRS_PER_FLIT; s++) begin
      slot_hdr[s] = '0;
      for (int v = 0; v < HDR_VCS; v++) begin
        if (TAKE_W'(s) >= slot_base[v] && TAKE_W'(s) < slot_base[v] + take[v]) begin
          slot_hdr[s] = header_of(hq_head[v][TAKE_W'(s)-slot_base[v]], vc_e'(v));
        end
      end
    end
  end

  // Back-invalidation snoops ride in any control flit, but on their own they
  // wait for a full flit or for the time-out. The decision uses the available
  // counts rather than the slot assignment, which shortens the path. A flit
  // that is not full takes every available header.
  always_comb begin
    avail_total = '0;
    for (int v = 0; v < HDR_VCS; v++) begin
      avail_total = avail_total + TOTAL_W'(avail[v]);
    end
    snp_all_bi = 1'b1;
    for (int k = 0; k < HDR_HEADS; k++) begin
      if (TAKE_W'(k) < avail[VC_SNP] && !is_back_invalidation(hq_head[VC_SNP][k])) begin
        snp_all_bi = 1'b0;
      end
    end
  end

  assign bi_wait = avail[VC_REQ] == '0 && avail[VC_RSP] == '0 && snp_all_bi;
  assign snp_head_bi = hq_count[VC_SNP] != '0 && is_back_invalidation(hq_head[VC_SNP][0]);
  assign bi_expired = bi_timer >= bi_pack_timeout;

  assign ctrl_ok = avail_total != '0 && room_one &&
      (avail_total >= TOTAL_W'(HDR_HEADS) || !bi_wait || bi_expired);
  assign data_ok = dq_count >= QUEUE_COUNT_W'(BEATS_PER_LINE) &&
      credit[VC_DAT] >= credit_t'(BEATS_PER_LINE) && room_two;

  // ---------------------------------------------------------------------------
  // CREDIT RETURN CHOICE
  // ---------------------------------------------------------------------------
  // REQ credits stand for inbound entries, which are not usable before the
  // filter reset sweep ends.
  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      credit_eligible[v] = owed[v] != '0 && (v != int'(VC_REQ) || filter_ready);
    end
  end

  // Each VC's offer is formed in parallel with the pick, which then selects it.
  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      if (owed[v] > credit_t'(CREDIT_COUNT_MAX)) begin
        owed_offer[v] = credit_t'(CREDIT_COUNT_MAX);
      end else begin
        owed_offer[v] = owed[v];
      end
    end
  end

  always_comb begin
    logic [1:0] v;
    credit_pick = VC_REQ;
    credit_pick_valid = 1'b0;
    for (int k = VCS - 1; k >= 0; k--) begin
      v = credit_rr + 2'(k);
      if (credit_eligible[v]) begin
        credit_pick = vc_e'(v);
        credit_pick_valid = 1'b1;
      end
    end
    credit_pick_count = credit_pick_valid ? CREDIT_COUNT_W'(owed_offer[credit_pick]) : '0;
  end

  assign credit_ok   = credit_pick_valid && room_one;

  // ---------------------------------------------------------------------------
  // FLIT CHOICE
  // ---------------------------------------------------------------------------
  // The second data flit of a line goes first, so a replay or a link flit
  // never splits a line on the wire. Between lines data and control
  // alternate when both are ready, to avoid starving headers.
  assign replay_over = replay_count > REPLAY_COUNT_W'(replay_limit);

  always_comb begin
    send_beat1 = 1'b0;
    send_replay = 1'b0;
    send_link = 1'b0;
    send_data = 1'b0;
    send_ctrl = 1'b0;
    send_credit = 1'b0;
    replay_limit_hit = 1'b0;
    if (enable) begin
      if (beat1_due) begin
        send_beat1 = 1'b1;
      end else if (replay_active) begin
        if (replay_over) begin
          replay_limit_hit = 1'b1;
        end else begin
          send_replay = 1'b1;
        end
      end else if (ctl.replay_send || pm_send) begin
        send_link = 1'b1;
      end else if (!seq_stop) begin
        if (data_ok && (!ctrl_ok || !control_turn)) begin
          send_data = 1'b1;
        end else if (ctrl_ok) begin
          send_ctrl = 1'b1;
        end else if (credit_ok) begin
          send_credit = 1'b1;
        end
      end
    end
  end

  assign send_new = send_beat1 || send_data || send_ctrl || send_credit;
  assign dq_pop = send_beat1 || send_data;
  assign ctl.replay_sent = send_link && ctl.replay_send;
  assign pm_sent = send_link && !ctl.replay_send;
  assign seq_sent = send_new || send_replay;

  always_comb begin
    for (int v = 0; v < HDR_VCS; v++) begin
      hq_pop[v] = send_ctrl ? take[v] : '0;
    end
  end

  // NEW FLIT CONTENT
  always_comb begin
    new_entry = '0;
    new_entry.credit_vc = credit_pick;
    new_entry.credit_count = credit_pick_count;
    if (send_beat1 || send_data) begin
      new_entry.is_data = 1'b1;
      new_entry.kind_field = data_field_of(dq_head[0]);
      new_entry.payload = data_payload_of(dq_head[0]);
    end else if (send_ctrl) begin
      for (int s = 0; s < HDRS_PER_FLIT; s++) begin
        new_entry.payload[s*HDR_W+:HDR_W] = slot_hdr[s];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CREDIT COUNTERS
  // ---------------------------------------------------------------------------
  assign full_credit[VC_REQ] = FULL_REQ;
  assign full_credit[VC_SNP] = FULL_SNP;
  assign full_credit[VC_RSP] = FULL_RSP;
  assign full_credit[VC_DAT] = FULL_DAT;

  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      credit_used[v] = '0;
      credit_gain[v] = '0;
      if (v < HDR_VCS) begin
        credit_used[v] = credit_t'(hq_pop[v]);
      end
      if (ctl.peer_credit_valid && ctl.peer_credit_vc == vc_e'(v)) begin
        credit_gain[v] = credit_t'(ctl.peer_credit_count);
      end
    end
    credit_used[VC_DAT] = credit_t'(dq_pop);
    owed_gain[VC_REQ]   = credit_t'(req_credit_return);
    owed_gain[VC_SNP]   = credit_t'(snp_credit_return);
    owed_gain[VC_RSP]   = credit_t'(ctl.owe_rsp);
    owed_gain[VC_DAT]   = credit_t'(ctl.owe_dat);
  end

  // The sums that do not depend on the flit choice are formed first, so the
  // late choice only drives the final select.
  always_comb begin
    credit_t credit_kept;
    credit_t credit_less [HDR_HEADS+1];
    for (int v = 0; v < VCS; v++) begin
      credit_kept = credit[v] + credit_gain[v];
      for (int k = 0; k <= HDR_HEADS; k++) begin
        credit_less[k] = credit_kept - credit_t'(k);
      end
      credit_next[v] = credit_less[credit_used[v][TAKE_W-1:0]];
      owed_kept[v]   = owed[v] + owed_gain[v];
      owed_left[v]   = owed_kept[v] - owed_offer[v];
      owed_next[v]   = owed_kept[v];
      if (send_new && credit_pick_valid && credit_pick == vc_e'(v)) begin
        owed_next[v] = owed_left[v];
      end
    end
  end

  // The receive slots of this side are owed to the peer from reset on.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int v = 0; v < VCS; v++) begin
        credit[v] <= '0;
        owed[v]   <= full_credit[v];
      end
    end else begin
      for (int v = 0; v < VCS; v++) begin
        credit[v] <= credit_next[v];
        owed[v]   <= owed_next[v];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE, REPLAY AND ARBITRATION STATE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_seq      <= '0;
      acked_seq     <= '1;
      replay_active <= 1'b0;
      replay_ptr    <= '0;
      beat1_due     <= 1'b0;
      control_turn  <= 1'b0;
      hdr_rr        <= '0;
      credit_rr     <= '0;
      bi_timer      <= '0;
    end else begin
      if (send_new) begin
        next_seq <= next_seq + SEQ_W'(1);
      end

      if (ack_advance) begin
        acked_seq <= ctl.peer_ack;
      end

      if (replay_start) begin
        replay_active <= 1'b1;
        replay_ptr    <= replay_start_seq;
      end else if (send_replay) begin
        replay_ptr <= replay_ptr + SEQ_W'(1);
        if (replay_ptr + SEQ_W'(1) == next_seq) begin
          replay_active <= 1'b0;
        end
      end

      beat1_due <= send_data;

      if (send_data && ctrl_ok) begin
        control_turn <= 1'b1;
      end else if (send_ctrl) begin
        control_turn <= 1'b0;
      end

      if (send_ctrl) begin
        hdr_rr <= (hdr_rr == 2'd2) ? 2'd0 : hdr_rr + 2'd1;
      end

      if (send_new && credit_pick_valid) begin
        credit_rr <= 2'(credit_pick) + 2'd1;
      end

      if (!snp_head_bi || (send_ctrl && take[VC_SNP] != '0)) begin
        bi_timer <= '0;
      end else if (bi_timer != '1) begin
        bi_timer <= bi_timer + BI_TIMER_W'(1);
      end
    end
  end

  // REPLAY COUNT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replay_count <= '0;
    end else if (replay_start) begin
      if (ack_moved) begin
        replay_count <= REPLAY_COUNT_W'(1);
      end else if (replay_count != '1) begin
        replay_count <= replay_count + REPLAY_COUNT_W'(1);
      end
    end else if (ack_moved) begin
      replay_count <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // REPLAY BUFFER
  // ---------------------------------------------------------------------------
  // The read is issued with the choice, so the data meets the stage register
  // and a replay streams one flit a cycle.
  sfx_ram_1r1w #(
      .DEPTH(REPLAY_DEPTH),
      .WIDTH(REPLAY_W)
  ) u_replay_ram (
      .clk  (clk),
      .wen  (send_new),
      .waddr(next_seq[SLOT_W-1:0]),
      .wdata(new_entry),
      .ren  (send_replay),
      .raddr(replay_ptr[SLOT_W-1:0]),
      .rdata(replay_rdata_raw)
  );

  assign replay_rdata = replay_entry_t'(replay_rdata_raw);

  // ---------------------------------------------------------------------------
  // STAGE REGISTER
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid  <= 1'b0;
      stage_replay <= 1'b0;
      stage_kind   <= FLIT_IDLE;
      stage_seq    <= '0;
    end else begin
      stage_valid  <= enable && !replay_limit_hit;
      stage_replay <= send_replay;
      stage_seq    <= send_replay ? replay_ptr : next_seq;
      if (send_new) begin
        stage_kind <= new_entry.is_data ? FLIT_DATA : FLIT_CONTROL;
      end else if (send_link) begin
        stage_kind <= FLIT_LINK;
      end else begin
        stage_kind <= FLIT_IDLE;
      end
    end
  end

  always_comb begin
    stage_entry_next = '0;
    if (send_new) begin
      stage_entry_next = new_entry;
    end else if (send_link && ctl.replay_send) begin
      stage_entry_next.kind_field = KIND_FIELD_W'(LCTL_REPLAY_REQ);
      stage_entry_next.payload = FLIT_PAYLOAD_W'(ctl.replay_seq);
    end else if (send_link) begin
      stage_entry_next.kind_field = KIND_FIELD_W'(pm_ctl);
      stage_entry_next.payload = FLIT_PAYLOAD_W'(pm_state);
    end
  end

  always_ff @(posedge clk) begin
    stage_entry <= stage_entry_next;
  end

  // ---------------------------------------------------------------------------
  // OUTPUT AND CRC
  // ---------------------------------------------------------------------------
  assign out_entry = stage_replay ? replay_rdata : stage_entry;

  always_comb begin
    out_flit = '0;
    out_flit.payload = out_entry.payload;
    out_flit.trailer.kind_field = out_entry.kind_field;
    out_flit.trailer.ack = ctl.ack;
    if (stage_replay) begin
      out_flit.trailer.kind = out_entry.is_data ? FLIT_DATA : FLIT_CONTROL;
    end else begin
      out_flit.trailer.kind = stage_kind;
    end
    if (out_flit.trailer.kind == FLIT_DATA || out_flit.trailer.kind == FLIT_CONTROL) begin
      out_flit.trailer.seq = stage_seq;
      out_flit.trailer.credit_vc = out_entry.credit_vc;
      out_flit.trailer.credit_count = out_entry.credit_count;
    end
  end

  sfx_link_crc16 u_crc (
      .message({out_flit.trailer[CRC_MSG_W-FLIT_PAYLOAD_W-1:0], out_flit.payload}),
      .crc    (out_crc)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phy_tx_valid <= 1'b0;
    end else begin
      phy_tx_valid <= stage_valid && enable && !replay_limit_hit;
    end
  end

  always_ff @(posedge clk) begin
    phy_tx_flit <= {out_crc, out_flit[FLIT_W-CRC_W-1:0]};
  end

  // ---------------------------------------------------------------------------
  // BUSY
  // ---------------------------------------------------------------------------
  always_comb begin
    busy = window_used != '0 || replay_active || dq_count != '0 || beat1_due;
    for (int v = 0; v < VCS; v++) begin
      if (owed[v] != '0 || credit[v] != full_credit[v]) begin
        busy = 1'b1;
      end
    end
    for (int v = 0; v < HDR_VCS; v++) begin
      if (hq_count[v] != '0) begin
        busy = 1'b1;
      end
    end
  end

endmodule
