// Link switch: unit messages to links by socket, link messages to units by kind.
module sfx_link_switch
  import sfx_pkg::*;
#(
    parameter  int SOCKETS = 2,
    localparam int LINKS   = SOCKETS - 1
) (
    input logic    clk,
    input logic    rst_n,
    input socket_t socket_id,

    // UNITS TO LINKS
    sfx_stream_if.dst ot_req,
    sfx_stream_if.dst xs_snp,
    sfx_stream_if.dst ot_rsp,
    sfx_stream_if.dst it_rsp,
    sfx_stream_if.dst ot_dat,
    sfx_stream_if.dst it_dat,

    // LINKS TO UNITS
    sfx_stream_if.src it_req_in,
    sfx_stream_if.src it_snp_in,
    sfx_stream_if.src ot_rsp_in,
    sfx_stream_if.src it_rsp_in,
    sfx_stream_if.src xs_rsp_in,
    sfx_stream_if.src ot_dat_in,
    sfx_stream_if.src it_dat_in,
    sfx_stream_if.src xs_dat_in,

    input logic [MAX_SOCKETS-1:0] req_credit_return,  // by source socket
    input logic [MAX_SOCKETS-1:0] snp_credit_return,

    // LINKS
    output logic      [LINKS-1:0] tx_req_valid,
    output link_msg_t             tx_req                [LINKS],
    input  logic      [LINKS-1:0] tx_req_ready,
    output logic      [LINKS-1:0] tx_snp_valid,
    output link_msg_t             tx_snp                [LINKS],
    input  logic      [LINKS-1:0] tx_snp_ready,
    output logic      [LINKS-1:0] tx_rsp_valid,
    output link_msg_t             tx_rsp                [LINKS],
    input  logic      [LINKS-1:0] tx_rsp_ready,
    output logic      [LINKS-1:0] tx_dat_valid,
    output link_dat_t             tx_dat                [LINKS],
    input  logic      [LINKS-1:0] tx_dat_ready,
    input  logic      [LINKS-1:0] rx_req_valid,
    input  link_msg_t             rx_req                [LINKS],
    output logic      [LINKS-1:0] rx_req_ready,
    input  logic      [LINKS-1:0] rx_snp_valid,
    input  link_msg_t             rx_snp                [LINKS],
    output logic      [LINKS-1:0] rx_snp_ready,
    input  logic      [LINKS-1:0] rx_rsp_valid,
    input  link_msg_t             rx_rsp                [LINKS],
    output logic      [LINKS-1:0] rx_rsp_ready,
    input  logic      [LINKS-1:0] rx_dat_valid,
    input  link_dat_t             rx_dat                [LINKS],
    output logic      [LINKS-1:0] rx_dat_ready,
    output logic      [LINKS-1:0] link_req_credit_return,
    output logic      [LINKS-1:0] link_snp_credit_return
);

  // ---------------------------------------------------------------------------
  // SOCKET AND LINK NUMBERS
  // ---------------------------------------------------------------------------
  // Socket counts are powers of two, so the modulo is a mask.
  localparam socket_t SOCKET_MASK = socket_t'(SOCKETS - 1);
  localparam int SOURCES = 2;  // units that send RSP and DAT

  if (SOCKETS != 2 && SOCKETS != 4) begin : g_bad_sockets
    $error("sfx_link_switch: SOCKETS must be 2 or 4");
  end

  function automatic socket_t link_of(socket_t dest, socket_t self);
    return (dest - self - socket_t'(1)) & SOCKET_MASK;
  endfunction

  function automatic socket_t socket_of(socket_t link, socket_t self);
    return (self + socket_t'(1) + link) & SOCKET_MASK;
  endfunction

  // ---------------------------------------------------------------------------
  // REQ AND SNP TO LINKS
  // ---------------------------------------------------------------------------
  socket_t req_link;
  socket_t snp_link;

  assign req_link = link_of(ot_req.data.socket, socket_id);
  assign snp_link = link_of(xs_snp.data.socket, socket_id);

  always_comb begin
    ot_req.ready = 1'b0;
    xs_snp.ready = 1'b0;
    for (int l = 0; l < LINKS; l++) begin
      tx_req_valid[l] = ot_req.valid && req_link == socket_t'(l);
      tx_req[l]       = ot_req.data;
      tx_snp_valid[l] = xs_snp.valid && snp_link == socket_t'(l);
      tx_snp[l]       = xs_snp.data;
      if (req_link == socket_t'(l)) begin
        ot_req.ready = tx_req_ready[l];
      end
      if (snp_link == socket_t'(l)) begin
        xs_snp.ready = tx_snp_ready[l];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RSP AND DAT TO LINKS
  // ---------------------------------------------------------------------------
  // Source 0 is the outbound tracker, source 1 the inbound tracker. A grant is
  // held while its message waits, and a DAT grant is held from the first flit
  // of a line to the second, so the two flits reach the link together.
  logic [SOURCES-1:0] rsp_want[LINKS];
  logic [SOURCES-1:0] dat_want[LINKS];
  logic [LINKS-1:0] rsp_grant;  // source that owns link l
  logic [LINKS-1:0] dat_grant;
  logic [LINKS-1:0] rsp_priority;
  logic [LINKS-1:0] dat_priority;
  logic [LINKS-1:0] rsp_hold;
  logic [LINKS-1:0] rsp_hold_source;
  logic [LINKS-1:0] dat_hold;
  logic [LINKS-1:0] dat_hold_source;
  logic [LINKS-1:0] rsp_accept;
  logic [LINKS-1:0] dat_accept;
  link_msg_t rsp_source[SOURCES];
  link_dat_t dat_source[SOURCES];
  logic [SOURCES-1:0] rsp_source_valid;
  logic [SOURCES-1:0] dat_source_valid;

  assign rsp_source[0] = ot_rsp.data;
  assign rsp_source[1] = it_rsp.data;
  assign rsp_source_valid = {it_rsp.valid, ot_rsp.valid};
  assign dat_source[0] = ot_dat.data;
  assign dat_source[1] = it_dat.data;
  assign dat_source_valid = {it_dat.valid, ot_dat.valid};

  always_comb begin
    for (int l = 0; l < LINKS; l++) begin
      for (int s = 0; s < SOURCES; s++) begin
        rsp_want[l][s] = rsp_source_valid[s] &&
            link_of(rsp_source[s].socket, socket_id) == socket_t'(l);
        dat_want[l][s] = dat_source_valid[s] &&
            link_of(dat_source[s].socket, socket_id) == socket_t'(l);
      end

      if (rsp_hold[l]) begin
        rsp_grant[l] = rsp_hold_source[l];
      end else if (rsp_want[l][rsp_priority[l]]) begin
        rsp_grant[l] = rsp_priority[l];
      end else begin
        rsp_grant[l] = !rsp_priority[l];
      end

      if (dat_hold[l]) begin
        dat_grant[l] = dat_hold_source[l];
      end else if (dat_want[l][dat_priority[l]]) begin
        dat_grant[l] = dat_priority[l];
      end else begin
        dat_grant[l] = !dat_priority[l];
      end

      tx_rsp_valid[l] = rsp_want[l][rsp_grant[l]];
      tx_rsp[l]       = rsp_source[rsp_grant[l]];
      tx_dat_valid[l] = dat_want[l][dat_grant[l]];
      tx_dat[l]       = dat_source[dat_grant[l]];
      rsp_accept[l]   = tx_rsp_valid[l] && tx_rsp_ready[l];
      dat_accept[l]   = tx_dat_valid[l] && tx_dat_ready[l];
    end
  end

  always_comb begin
    ot_rsp.ready = 1'b0;
    it_rsp.ready = 1'b0;
    ot_dat.ready = 1'b0;
    it_dat.ready = 1'b0;
    for (int l = 0; l < LINKS; l++) begin
      if (rsp_accept[l]) begin
        ot_rsp.ready = ot_rsp.ready || rsp_grant[l] == 1'b0;
        it_rsp.ready = it_rsp.ready || rsp_grant[l] == 1'b1;
      end
      if (dat_accept[l]) begin
        ot_dat.ready = ot_dat.ready || dat_grant[l] == 1'b0;
        it_dat.ready = it_dat.ready || dat_grant[l] == 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_priority    <= '0;
      dat_priority    <= '0;
      rsp_hold        <= '0;
      rsp_hold_source <= '0;
      dat_hold        <= '0;
      dat_hold_source <= '0;
    end else begin
      for (int l = 0; l < LINKS; l++) begin
        rsp_hold[l]        <= tx_rsp_valid[l] && !tx_rsp_ready[l];
        rsp_hold_source[l] <= rsp_grant[l];
        if (rsp_accept[l]) begin
          rsp_priority[l] <= !rsp_grant[l];
        end

        dat_hold_source[l] <= dat_grant[l];
        if (dat_accept[l]) begin
          dat_hold[l] <= !tx_dat[l].beat;
          dat_priority[l] <= !dat_grant[l];
        end else begin
          dat_hold[l] <= dat_hold[l] || tx_dat_valid[l];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REQ AND SNP FROM LINKS
  // ---------------------------------------------------------------------------
  // Links are taken in rotating order, one message a cycle, and the choice is
  // held while the inbound tracker is not ready.
  localparam int LINK_W = (LINKS > 1) ? $clog2(LINKS) : 1;

  logic [LINK_W-1:0] req_pick;
  logic [LINK_W-1:0] snp_pick;
  logic [LINK_W-1:0] req_next;
  logic [LINK_W-1:0] snp_next;
  logic req_hold;
  logic snp_hold;
  logic [LINK_W-1:0] req_hold_link;
  logic [LINK_W-1:0] snp_hold_link;

  function automatic logic [LINK_W-1:0] rotate_pick(logic [LINKS-1:0] valid,
                                                    logic [LINK_W-1:0] start);
    logic [LINK_W-1:0] pick;
    int l;
    pick = start;
    for (int k = LINKS - 1; k >= 0; k--) begin
      l = int'(start) + k;
      if (l >= LINKS) begin
        l = l - LINKS;
      end
      if (valid[l]) begin
        pick = LINK_W'(l);
      end
    end
    return pick;
  endfunction

  function automatic logic [LINK_W-1:0] after(logic [LINK_W-1:0] link);
    return (int'(link) == LINKS - 1) ? '0 : link + LINK_W'(1);
  endfunction

  link_msg_t req_in;
  link_msg_t snp_in;

  always_comb begin
    req_pick = req_hold ? req_hold_link : rotate_pick(rx_req_valid, req_next);
    snp_pick = snp_hold ? snp_hold_link : rotate_pick(rx_snp_valid, snp_next);

    req_in = rx_req[req_pick];
    req_in.socket = socket_of(socket_t'(req_pick), socket_id);
    snp_in = rx_snp[snp_pick];
    snp_in.socket = socket_of(socket_t'(snp_pick), socket_id);

    for (int l = 0; l < LINKS; l++) begin
      rx_req_ready[l] = it_req_in.ready && req_pick == LINK_W'(l);
      rx_snp_ready[l] = it_snp_in.ready && snp_pick == LINK_W'(l);
    end
  end

  assign it_req_in.valid = rx_req_valid[req_pick];
  assign it_req_in.data  = req_in;
  assign it_snp_in.valid = rx_snp_valid[snp_pick];
  assign it_snp_in.data  = snp_in;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_next      <= '0;
      snp_next      <= '0;
      req_hold      <= 1'b0;
      snp_hold      <= 1'b0;
      req_hold_link <= '0;
      snp_hold_link <= '0;
    end else begin
      req_hold      <= it_req_in.valid && !it_req_in.ready;
      req_hold_link <= req_pick;
      snp_hold      <= it_snp_in.valid && !it_snp_in.ready;
      snp_hold_link <= snp_pick;
      if (it_req_in.valid && it_req_in.ready) begin
        req_next <= after(req_pick);
      end
      if (it_snp_in.valid && it_snp_in.ready) begin
        snp_next <= after(snp_pick);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RSP AND DAT FROM LINKS
  // ---------------------------------------------------------------------------
  // Each unit takes one RSP and one DAT message a cycle. When several links
  // hold messages for one unit, the links are served in rotating order and
  // the others wait in their links' hold queues. With one link the unit is
  // always ready and every message passes in its own cycle.
  localparam int UNITS = 3;
  localparam int UNIT_W = 2;
  localparam logic [UNIT_W-1:0] UNIT_OT = 2'd0;
  localparam logic [UNIT_W-1:0] UNIT_IT = 2'd1;
  localparam logic [UNIT_W-1:0] UNIT_XS = 2'd2;

  logic [UNIT_W-1:0] rsp_unit[LINKS];  // destination unit of each link's message
  logic [UNIT_W-1:0] dat_unit[LINKS];
  logic [LINKS-1:0] rsp_wait[UNITS];  // links with a message for the unit
  logic [LINKS-1:0] dat_wait[UNITS];
  logic [LINK_W-1:0] rsp_pick[UNITS];
  logic [LINK_W-1:0] dat_pick[UNITS];
  logic [LINK_W-1:0] rsp_next[UNITS];
  logic [LINK_W-1:0] dat_next[UNITS];
  logic [UNITS-1:0] rsp_out_valid;
  link_msg_t rsp_out[UNITS];
  logic [UNITS-1:0] rsp_out_ready;
  logic [UNITS-1:0] dat_out_valid;
  link_dat_t dat_out[UNITS];
  logic [UNITS-1:0] dat_out_ready;

  always_comb begin
    for (int l = 0; l < LINKS; l++) begin
      case (link_rsp_op_e'(rx_rsp[l].op))
        LRSP_COMP_ACK, LRSP_WB_CANCEL: rsp_unit[l] = UNIT_IT;
        LRSP_SNP_I, LRSP_SNP_S, LRSP_SNP_POISON: rsp_unit[l] = UNIT_XS;
        default: rsp_unit[l] = UNIT_OT;
      endcase
      case (rx_dat[l].tag.space)
        TAG_OUT: dat_unit[l] = UNIT_OT;
        TAG_IN:  dat_unit[l] = UNIT_IT;
        default: dat_unit[l] = UNIT_XS;
      endcase
    end

    for (int u = 0; u < UNITS; u++) begin
      for (int l = 0; l < LINKS; l++) begin
        rsp_wait[u][l] = rx_rsp_valid[l] && rsp_unit[l] == UNIT_W'(u);
        dat_wait[u][l] = rx_dat_valid[l] && dat_unit[l] == UNIT_W'(u);
      end
      rsp_pick[u] = rotate_pick(rsp_wait[u], rsp_next[u]);
      dat_pick[u] = rotate_pick(dat_wait[u], dat_next[u]);

      rsp_out_valid[u] = rsp_wait[u] != '0;
      rsp_out[u] = rx_rsp[rsp_pick[u]];
      rsp_out[u].socket = socket_of(socket_t'(rsp_pick[u]), socket_id);
      dat_out_valid[u] = dat_wait[u] != '0;
      dat_out[u] = rx_dat[dat_pick[u]];
      dat_out[u].socket = socket_of(socket_t'(dat_pick[u]), socket_id);
    end

    for (int l = 0; l < LINKS; l++) begin
      rx_rsp_ready[l] = 1'b0;
      rx_dat_ready[l] = 1'b0;
      for (int u = 0; u < UNITS; u++) begin
        if (rsp_wait[u][l] && rsp_pick[u] == LINK_W'(l) && rsp_out_ready[u]) begin
          rx_rsp_ready[l] = 1'b1;
        end
        if (dat_wait[u][l] && dat_pick[u] == LINK_W'(l) && dat_out_ready[u]) begin
          rx_dat_ready[l] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int u = 0; u < UNITS; u++) begin
        rsp_next[u] <= '0;
        dat_next[u] <= '0;
      end
    end else begin
      for (int u = 0; u < UNITS; u++) begin
        if (rsp_out_valid[u] && rsp_out_ready[u]) begin
          rsp_next[u] <= after(rsp_pick[u]);
        end
        if (dat_out_valid[u] && dat_out_ready[u]) begin
          dat_next[u] <= after(dat_pick[u]);
        end
      end
    end
  end

  assign ot_rsp_in.valid = rsp_out_valid[UNIT_OT];
  assign ot_rsp_in.data  = rsp_out[UNIT_OT];
  assign it_rsp_in.valid = rsp_out_valid[UNIT_IT];
  assign it_rsp_in.data  = rsp_out[UNIT_IT];
  assign xs_rsp_in.valid = rsp_out_valid[UNIT_XS];
  assign xs_rsp_in.data  = rsp_out[UNIT_XS];
  assign ot_dat_in.valid = dat_out_valid[UNIT_OT];
  assign ot_dat_in.data  = dat_out[UNIT_OT];
  assign it_dat_in.valid = dat_out_valid[UNIT_IT];
  assign it_dat_in.data  = dat_out[UNIT_IT];
  assign xs_dat_in.valid = dat_out_valid[UNIT_XS];
  assign xs_dat_in.data  = dat_out[UNIT_XS];
  assign rsp_out_ready   = {xs_rsp_in.ready, it_rsp_in.ready, ot_rsp_in.ready};
  assign dat_out_ready   = {xs_dat_in.ready, it_dat_in.ready, ot_dat_in.ready};

  // ---------------------------------------------------------------------------
  // CREDIT RETURNS
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int l = 0; l < LINKS; l++) begin
      link_req_credit_return[l] = req_credit_return[socket_of(socket_t'(l), socket_id)];
      link_snp_credit_return[l] = snp_credit_return[socket_of(socket_t'(l), socket_id)];
    end
  end

endmodule
