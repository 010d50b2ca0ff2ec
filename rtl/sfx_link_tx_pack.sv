// Link transmitter packer: VC queues and the headers and data of the next new flit.
module sfx_link_tx_pack
  import sfx_pkg::*;
  import sfx_link_tx_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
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

    sfx_link_tx_if.pack tx,

    output logic busy
);

  // ---------------------------------------------------------------------------
  // CONSTANTS AND DECLARATIONS
  // ---------------------------------------------------------------------------
  localparam int HDR_HEADS = HDRS_PER_FLIT;
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int TOTAL_W = 4;  // sum of three counts of up to 3
  localparam int BI_TIMER_W = 8;

  typedef logic [LINK_CREDIT_W-1:0] credit_t;

  logic [HDR_VCS-1:0] hdr_valid;  // offered by the link switch
  logic [HDR_VCS-1:0] hq_push_valid;
  link_msg_t hq_push_data[HDR_VCS];
  logic [HDR_VCS-1:0] hq_push_ready;
  logic [TAKE_W-1:0] hq_pop[HDR_VCS];
  logic [QUEUE_COUNT_W-1:0] hq_count[HDR_VCS];
  logic [HDR_HEADS-1:0][LINK_MSG_W-1:0] hq_head[HDR_VCS];

  logic dq_pop;
  logic [QUEUE_COUNT_W-1:0] dq_count;
  logic [0:0][LINK_DAT_W-1:0] dq_head;

  logic [1:0] hdr_rr;  // VC that fills the first header slots next
  logic [BI_TIMER_W-1:0] bi_timer;

  logic [TAKE_W-1:0] avail[HDR_VCS];
  logic [TAKE_W-1:0] take[HDR_VCS];
  logic [TAKE_W-1:0] slot_base[HDR_VCS];
  logic [TOTAL_W-1:0] avail_total;
  logic snp_all_bi;  // every available SNP header is a back-invalidation
  logic bi_wait;
  flit_hdr_t slot_hdr[HDRS_PER_FLIT];
  logic snp_head_bi;
  logic bi_expired;
  logic [FLIT_PAYLOAD_W-1:0] ctrl_payload;

  logic queues_empty;
  logic [HDR_VCS-1:0] bypass_hdr;  // offered headers that may leave at once
  logic bypass_snp_bi;
  logic bypass_start;  // a bypass header may start a control flit
  logic [HDR_VCS-1:0] bypass_take;
  flit_hdr_t bypass_slot[HDRS_PER_FLIT];

  // ---------------------------------------------------------------------------
  // HEADER AND DATA QUEUES
  // ---------------------------------------------------------------------------
  // A header that leaves through the bypass in its arrival cycle is not
  // written to its queue.
  assign hdr_valid = {tx_rsp_valid, tx_snp_valid, tx_req_valid};
  assign hq_push_valid = hdr_valid & ~bypass_take;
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
  // HEADER PACKING
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int v = 0; v < HDR_VCS; v++) begin
      avail[v] = TAKE_W'(HDR_HEADS);
      if (hq_count[v] < QUEUE_COUNT_W'(avail[v])) begin
        avail[v] = TAKE_W'(hq_count[v]);
      end
      if (tx.credit[v] < credit_t'(avail[v])) begin
        avail[v] = TAKE_W'(tx.credit[v]);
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

  // BYPASS
  // With all three header queues empty, the headers offered in this cycle
  // can form the control flit themselves, each VC in its own slot. The packed
  // slots are then all empty, so the two are merged with an OR. A
  // back-invalidation alone still waits in its queue.
  always_comb begin
    queues_empty = 1'b1;
    for (int v = 0; v < HDR_VCS; v++) begin
      if (hq_count[v] != '0) begin
        queues_empty = 1'b0;
      end
    end
  end

  always_comb begin
    for (int v = 0; v < HDR_VCS; v++) begin
      bypass_hdr[v] = queues_empty && hdr_valid[v] && tx.credit[v] != '0;
    end
  end

  assign bypass_snp_bi = is_back_invalidation(tx_snp);
  assign bypass_start = tx.room_one &&
      (bypass_hdr[VC_REQ] || bypass_hdr[VC_RSP] || (bypass_hdr[VC_SNP] && !bypass_snp_bi));

  always_comb begin
    for (int v = 0; v < HDR_VCS; v++) begin
      bypass_take[v] = tx.send_ctrl && bypass_start && bypass_hdr[v];
    end
  end

  always_comb begin
    for (int v = 0; v < HDR_VCS; v++) begin
      bypass_slot[v] = '0;
      if (bypass_hdr[v]) begin
        bypass_slot[v] = header_of(hq_push_data[v], vc_e'(v));
      end
    end
  end

  assign tx.ctrl_ready = bypass_start || (avail_total != '0 && tx.room_one &&
      (avail_total >= TOTAL_W'(HDR_HEADS) || !bi_wait || bi_expired));
  assign tx.data_ready = dq_count >= QUEUE_COUNT_W'(BEATS_PER_LINE) &&
      tx.credit[VC_DAT] >= credit_t'(BEATS_PER_LINE) && tx.room_two;

  // ---------------------------------------------------------------------------
  // POPS AND FLIT CONTENT
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int v = 0; v < HDR_VCS; v++) begin
      hq_pop[v] = tx.send_ctrl ? take[v] : '0;
      tx.hdr_pop[v] = hq_pop[v] | TAKE_W'(bypass_take[v]);
    end
  end

  assign dq_pop = tx.send_beat1 || tx.send_data;
  assign tx.dat_pop = dq_pop;
  assign tx.data_field = data_field_of(dq_head[0]);
  assign tx.data_payload = data_payload_of(dq_head[0]);

  always_comb begin
    ctrl_payload = '0;
    for (int s = 0; s < HDRS_PER_FLIT; s++) begin
      ctrl_payload[s*HDR_W+:HDR_W] = slot_hdr[s] | bypass_slot[s];
    end
  end

  assign tx.ctrl_payload = ctrl_payload;

  // ---------------------------------------------------------------------------
  // ROTATION AND BACK-INVALIDATION TIMER
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hdr_rr   <= '0;
      bi_timer <= '0;
    end else begin
      if (tx.send_ctrl) begin
        hdr_rr <= (hdr_rr == 2'd2) ? 2'd0 : hdr_rr + 2'd1;
      end

      if (!snp_head_bi || (tx.send_ctrl && take[VC_SNP] != '0)) begin
        bi_timer <= '0;
      end else if (bi_timer != '1) begin
        bi_timer <= bi_timer + BI_TIMER_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // BUSY
  // ---------------------------------------------------------------------------
  always_comb begin
    busy = dq_count != '0;
    for (int v = 0; v < HDR_VCS; v++) begin
      if (hq_count[v] != '0) begin
        busy = 1'b1;
      end
    end
  end

endmodule
