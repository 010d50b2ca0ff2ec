// Link receiver: CRC check, sequence tracking, replay requests and VC queues.
module sfx_link_rx
  import sfx_pkg::*;
#(
    parameter int SOCKETS = 2
) (
    input logic       clk,
    input logic       rst_n,
    input logic       enable,       // link up, not fatal, not isolated
    input logic [7:0] replay_limit,

    input logic  phy_rx_valid,
    input flit_t phy_rx_flit,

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

    sfx_link_ctl_if.rx ctl,

    // POWER HANDSHAKE
    input  logic      pm_low,    // from the entry into standby or sleep to the end of the exit
    output logic      pm_valid,  // handshake flit with a good CRC
    output link_ctl_e pm_ctl,
    output pm_state_e pm_state,
    output logic      seq_seen,  // sequenced flit with a good CRC

    output logic crc_error,
    output logic replay_limit_hit,  // a replay awaited past the limit
    output logic receive_timeout,   // no good flit for (replay_limit + 2) x 128 cycles
    output logic busy
);

  // ---------------------------------------------------------------------------
  // CONSTANTS AND TYPES
  // ---------------------------------------------------------------------------
  localparam int HDR_VCS = 3;
  localparam int REPLAY_TIMEOUT = 2 * REPLAY_DEPTH;
  localparam int TIMER_W = $clog2(REPLAY_TIMEOUT + 1);
  localparam int REQUEST_COUNT_W = 9;  // counts up to a limit of 255 plus one
  localparam int SILENCE_W = 16;  // (255 + 2) x 128 cycles
  localparam int SILENCE_SHIFT = $clog2(REPLAY_TIMEOUT);
  localparam int SILENCE_LIMIT_W = SILENCE_W - SILENCE_SHIFT;
  localparam int REQ_CAPACITY = link_req_credits(SOCKETS);
  localparam int SNP_CAPACITY = link_snp_credits(SOCKETS);
  localparam int RSP_CAPACITY = LINK_RSP_CREDITS;

  // ---------------------------------------------------------------------------
  // DECLARATIONS
  // ---------------------------------------------------------------------------
  logic in_valid;
  flit_t in_flit;
  logic [CRC_W-1:0] in_crc;
  logic in_good;
  logic in_bad;
  logic in_sequenced;
  logic [SEQ_W-1:0] in_distance;  // ahead of the expected sequence number
  logic in_order;
  logic out_of_order;

  logic [SEQ_W-1:0] expected;
  logic replay_pending;
  logic replay_send;
  logic [TIMER_W-1:0] replay_timer;
  logic replay_timeout;
  logic [REQUEST_COUNT_W-1:0] request_count;  // requests sent since the last good flit
  logic [SILENCE_W-1:0] silence_count;  // cycles since the last good flit
  logic [SILENCE_LIMIT_W-1:0] silence_limit;  // in replay time-outs

  logic accept_valid;
  flit_kind_e accept_kind;
  logic [FLIT_PAYLOAD_W-1:0] accept_payload;
  data_tag_t accept_tag;
  logic peer_ack_valid;
  logic [SEQ_W-1:0] peer_ack;
  logic peer_replay_valid;
  logic [SEQ_W-1:0] peer_replay_seq;
  logic peer_credit_valid;
  vc_e peer_credit_vc;
  logic [CREDIT_COUNT_W-1:0] peer_credit_count;

  flit_hdr_t accept_hdr[HDRS_PER_FLIT];
  logic [HDRS_PER_FLIT-1:0] queue_write[HDR_VCS];
  logic [HDRS_PER_FLIT-1:0][LINK_MSG_W-1:0] queue_data;
  logic [HDR_VCS-1:0] queue_out_valid;
  logic [LINK_MSG_W-1:0] queue_out_data[HDR_VCS];
  logic [HDR_VCS-1:0] queue_out_ready;
  logic [$clog2(2**$clog2(REQ_CAPACITY)+1)-1:0] req_occupancy;
  logic [$clog2(2**$clog2(SNP_CAPACITY)+1)-1:0] snp_occupancy;
  logic [$clog2(2**$clog2(RSP_CAPACITY)+1)-1:0] rsp_occupancy;

  // ---------------------------------------------------------------------------
  // INPUT REGISTER
  // ---------------------------------------------------------------------------
  // The enable of the arrival cycle qualifies the beat, so noise that arrives
  // while phy_link_up is still low is not taken once the link comes up.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= phy_rx_valid && enable;
    end
  end

  always_ff @(posedge clk) begin
    in_flit <= phy_rx_flit;
  end

  // ---------------------------------------------------------------------------
  // CHECK
  // ---------------------------------------------------------------------------
  sfx_link_crc16 u_crc (
      .message({in_flit.trailer[CRC_MSG_W-FLIT_PAYLOAD_W-1:0], in_flit.payload}),
      .crc    (in_crc)
  );

  assign in_good = in_valid && enable && in_crc == in_flit.trailer.crc;
  assign in_bad = in_valid && enable && in_crc != in_flit.trailer.crc;
  assign in_sequenced = in_flit.trailer.kind == FLIT_CONTROL || in_flit.trailer.kind == FLIT_DATA;
  // A sequence number behind the expected one is a duplicate from a replay
  // that overlapped flits already in flight. It is dropped without a replay
  // request, because requesting again would resend the same window forever.
  assign in_distance = in_flit.trailer.seq - expected;
  assign in_order = in_good && in_sequenced && in_distance == '0;
  assign out_of_order = in_good && in_sequenced && in_distance != '0 &&
      in_distance < SEQ_W'(REPLAY_DEPTH);

  // ---------------------------------------------------------------------------
  // SEQUENCE AND REPLAY REQUEST
  // ---------------------------------------------------------------------------
  // After a drop one request is sent, then none until the expected flit
  // arrives or the time-out passes, so one error costs one replay. Both
  // replay buffers are empty when the PHY enters a low power state, so a
  // request still awaited then followed a dropped idle or link flit. It is
  // cleared, and flits that still arrive until the exit ends request nothing,
  // because they were sent before the entry.
  assign replay_timeout = replay_pending && replay_timer == TIMER_W'(REPLAY_TIMEOUT - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected       <= '0;
      replay_pending <= 1'b0;
      replay_send    <= 1'b0;
      replay_timer   <= '0;
    end else begin
      if (in_order) begin
        expected <= expected + SEQ_W'(1);
      end

      if (in_order || pm_low) begin
        replay_pending <= 1'b0;
        replay_send    <= 1'b0;
        replay_timer   <= '0;
      end else if (replay_pending) begin
        if (replay_timeout) begin
          replay_send  <= !replay_limit_hit;
          replay_timer <= '0;
        end else begin
          if (ctl.replay_sent) begin
            replay_send <= 1'b0;
          end
          replay_timer <= replay_timer + TIMER_W'(1);
        end
      end else if (in_bad || out_of_order) begin
        replay_pending <= 1'b1;
        replay_send    <= 1'b1;
        replay_timer   <= '0;
      end
    end
  end

  // AWAITED REPLAY LIMIT
  // A peer that has gone fatal sends nothing, and a receiver with nothing
  // unacknowledged of its own would otherwise request forever. Any good flit
  // shows that the peer still runs, so only requests sent since the last one
  // are counted.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_count <= '0;
    end else if (in_good || !replay_pending) begin
      request_count <= '0;
    end else if (ctl.replay_sent && request_count != '1) begin
      request_count <= request_count + REQUEST_COUNT_W'(1);
    end
  end

  assign replay_limit_hit = replay_timeout && !in_good && !pm_low &&
      request_count > REQUEST_COUNT_W'(replay_limit);

  // RECEIVE TIME-OUT
  // A peer whose flits are all lost whole leaves no bad or out-of-order flit,
  // so no replay is awaited and the limit above never starts. The count runs
  // only while the peer must send in every slot, and stays at zero from the
  // entry into standby or sleep to the end of the exit.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      silence_limit <= '1;
    end else begin
      silence_limit <= SILENCE_LIMIT_W'(replay_limit) + SILENCE_LIMIT_W'(2);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !enable || pm_low || in_good) begin
      silence_count <= '0;
    end else if (silence_count != '1) begin
      silence_count <= silence_count + SILENCE_W'(1);
    end
  end

  assign receive_timeout = silence_count[SILENCE_W-1:SILENCE_SHIFT] >= silence_limit;

  assign ctl.ack = expected - SEQ_W'(1);
  assign ctl.replay_send = replay_send;

  // ---------------------------------------------------------------------------
  // ACCEPT REGISTER
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_valid      <= 1'b0;
      accept_kind       <= FLIT_IDLE;
      peer_ack_valid    <= 1'b0;
      peer_ack          <= '1;
      peer_replay_valid <= 1'b0;
      peer_replay_seq   <= '0;
      peer_credit_valid <= 1'b0;
      peer_credit_vc    <= VC_REQ;
      peer_credit_count <= '0;
      pm_valid          <= 1'b0;
      pm_ctl            <= LCTL_REPLAY_REQ;
      pm_state          <= PM_ACTIVE;
      seq_seen          <= 1'b0;
      crc_error         <= 1'b0;
    end else begin
      accept_valid <= in_order;
      accept_kind <= in_flit.trailer.kind;
      peer_ack_valid <= in_good;
      peer_ack <= in_flit.trailer.ack;
      peer_replay_valid <= in_good && in_flit.trailer.kind == FLIT_LINK &&
          in_flit.trailer.kind_field[2:0] == LCTL_REPLAY_REQ;
      peer_replay_seq <= in_flit.payload[SEQ_W-1:0];
      peer_credit_valid <= in_order && in_flit.trailer.credit_count != '0;
      peer_credit_vc <= in_flit.trailer.credit_vc;
      peer_credit_count <= in_flit.trailer.credit_count;
      pm_valid <= in_good && in_flit.trailer.kind == FLIT_LINK &&
          in_flit.trailer.kind_field[2:0] != LCTL_REPLAY_REQ;
      pm_ctl <= link_ctl_e'(in_flit.trailer.kind_field[2:0]);
      pm_state <= pm_state_e'(in_flit.payload[1:0]);
      seq_seen <= in_good && in_sequenced;
      crc_error <= in_bad;
    end
  end

  always_ff @(posedge clk) begin
    accept_payload <= in_flit.payload;
    accept_tag     <= data_tag_t'(in_flit.trailer.kind_field);
  end

  assign ctl.peer_ack_valid    = peer_ack_valid;
  assign ctl.peer_ack          = peer_ack;
  assign ctl.peer_replay_valid = peer_replay_valid;
  assign ctl.peer_replay_seq   = peer_replay_seq;
  assign ctl.peer_credit_valid = peer_credit_valid;
  assign ctl.peer_credit_vc    = peer_credit_vc;
  assign ctl.peer_credit_count = peer_credit_count;

  // ---------------------------------------------------------------------------
  // DATA FLITS
  // ---------------------------------------------------------------------------
  // The consumer never blocks, so the DAT slot is free as soon as it leaves.
  assign rx_dat_valid          = accept_valid && accept_kind == FLIT_DATA;

  always_comb begin
    rx_dat      = '0;
    rx_dat.tag  = accept_tag.tag;
    rx_dat.beat = accept_tag.beat;
    rx_dat.meta = accept_tag.meta;
    rx_dat.data = accept_payload;
  end

  assign ctl.owe_dat = rx_dat_valid;

  // ---------------------------------------------------------------------------
  // HEADER UNPACKING
  // ---------------------------------------------------------------------------
  always_comb begin
    link_msg_t msg;
    for (int s = 0; s < HDRS_PER_FLIT; s++) begin
      accept_hdr[s] = flit_hdr_t'(accept_payload[s*HDR_W+:HDR_W]);
      msg = '0;
      msg.vc = accept_hdr[s].vc;
      msg.op = accept_hdr[s].op;
      msg.addr = accept_hdr[s].addr;
      msg.src_tag = accept_hdr[s].src_tag;
      msg.dst_tag = accept_hdr[s].dst_tag;
      msg.state = accept_hdr[s].state;
      msg.poison = accept_hdr[s].poison;
      queue_data[s] = msg;
    end
    for (int v = 0; v < HDR_VCS; v++) begin
      for (int s = 0; s < HDRS_PER_FLIT; s++) begin
        queue_write[v][s] = accept_valid && accept_kind == FLIT_CONTROL &&
            accept_hdr[s].valid && accept_hdr[s].vc == vc_e'(v);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RECEIVE QUEUES
  // ---------------------------------------------------------------------------
  sfx_link_rxq #(
      .WIDTH   (LINK_MSG_W),
      .CAPACITY(REQ_CAPACITY)
  ) u_req_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(queue_write[VC_REQ]),
      .write_data (queue_data),
      .out_valid  (queue_out_valid[VC_REQ]),
      .out_data   (queue_out_data[VC_REQ]),
      .out_ready  (queue_out_ready[VC_REQ]),
      .occupancy  (req_occupancy)
  );

  sfx_link_rxq #(
      .WIDTH   (LINK_MSG_W),
      .CAPACITY(SNP_CAPACITY)
  ) u_snp_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(queue_write[VC_SNP]),
      .write_data (queue_data),
      .out_valid  (queue_out_valid[VC_SNP]),
      .out_data   (queue_out_data[VC_SNP]),
      .out_ready  (queue_out_ready[VC_SNP]),
      .occupancy  (snp_occupancy)
  );

  sfx_link_rxq #(
      .WIDTH   (LINK_MSG_W),
      .CAPACITY(RSP_CAPACITY)
  ) u_rsp_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(queue_write[VC_RSP]),
      .write_data (queue_data),
      .out_valid  (queue_out_valid[VC_RSP]),
      .out_data   (queue_out_data[VC_RSP]),
      .out_ready  (queue_out_ready[VC_RSP]),
      .occupancy  (rsp_occupancy)
  );

  // RSP has no ready: the units always accept, so the queue drains one a cycle.
  assign rx_req_valid = queue_out_valid[VC_REQ];
  assign rx_req = link_msg_t'(queue_out_data[VC_REQ]);
  assign queue_out_ready[VC_REQ] = rx_req_ready;
  assign rx_snp_valid = queue_out_valid[VC_SNP];
  assign rx_snp = link_msg_t'(queue_out_data[VC_SNP]);
  assign queue_out_ready[VC_SNP] = rx_snp_ready;
  assign rx_rsp_valid = queue_out_valid[VC_RSP];
  assign rx_rsp = link_msg_t'(queue_out_data[VC_RSP]);
  assign queue_out_ready[VC_RSP] = 1'b1;
  assign ctl.owe_rsp = rx_rsp_valid;

  assign busy = accept_valid || req_occupancy != '0 || snp_occupancy != '0 || rsp_occupancy != '0;

endmodule
