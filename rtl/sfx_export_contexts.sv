// Contexts of the export snoop engine: their events and next state.
module sfx_export_contexts
  import sfx_pkg::*;
  import sfx_export_pkg::*;
#(
    parameter  int SOCKETS         = 2,
    parameter  int FOREIGN_ENTRIES = sfx_pkg::XSNP_ENTRIES,
    parameter  int EVICT_INDEX_W   = 5,
    localparam int CONTEXTS        = IN_ENTRIES + FOREIGN_ENTRIES
) (
    input logic clk,
    input logic rst_n,
    input socket_t socket_id,
    input logic isolated,
    input logic filter_ready,
    input presence_t remote_down,  // holders behind a link that went down
    input logic [CONTEXTS-1:0] want_evict,

    // ACCEPTANCE
    input logic accept_valid,
    input logic [CTX_W-1:0] accept_index,
    /* verilator lint_off UNUSEDSIGNAL */
    input fab_snp_t accept_snoop,  // requester fields unused
    /* verilator lint_on UNUSEDSIGNAL */

    // FILTER PORT
    input logic filter_grant,
    input logic filter_write,
    input logic filter_lookup,
    input logic [CTX_W-1:0] filter_index,
    input logic rsp_mine,
    input logic [CTX_W-1:0] rsp_ctx,
    input presence_t rsp_holders,
    input logic rsp_evict_match,
    input logic [EVICT_INDEX_W-1:0] rsp_evict_index,
    input logic filter_hit,
    input logic filter_reserved,
    input logic filter_evicting,
    input logic [FILTER_WAY_W-1:0] filter_way,
    /* verilator lint_off UNUSEDSIGNAL */
    input filter_entry_t filter_entry,  // owner fields only
    /* verilator lint_on UNUSEDSIGNAL */

    // EVICTION SERVICE
    input ctx_sel_t evict_sel,
    input logic     evict_take,

    // LINK PORT
    input logic                            snoop_grant,
    input logic             [   CTX_W-1:0] snoop_index,
    input logic             [SOCKET_W-1:0] snoop_remote,
    input logic                            link_rsp_valid,
    input logic             [   CTX_W-1:0] link_rsp_index,
    /* verilator lint_off UNUSEDSIGNAL */
    input link_msg_t                       link_rsp,         // op and socket only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            link_dat_valid,
    input logic             [   CTX_W-1:0] link_dat_index,
    /* verilator lint_off UNUSEDSIGNAL */
    input link_dat_t                       link_dat,         // socket, beat and meta only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            self_data_valid,
    input logic             [   CTX_W-1:0] self_data_index,
    /* verilator lint_off UNUSEDSIGNAL */
    input self_snoop_data_t                self_data,        // socket and meta only
    /* verilator lint_on UNUSEDSIGNAL */

    // ANSWER PORT
    input logic             answer_grant,
    input logic [CTX_W-1:0] answer_index,
    input logic             data_grant,
    input logic [CTX_W-1:0] data_index,
    input logic             done_valid,
    input logic [CTX_W-1:0] done_index,
    input logic             report_grant,
    input logic [CTX_W-1:0] report_index,

    output ctx_t ctx_q[CONTEXTS],
    output logic [FOREIGN_ENTRIES-1:0] foreign_freed
);

  ctx_t ctx_d[CONTEXTS];

  function automatic logic [CONTEXTS-1:0] decode(logic valid, logic [CTX_W-1:0] index);
    return valid ? CONTEXTS'(1) << index : '0;
  endfunction

  function automatic logic [SOCKET_W-1:0] remote_index(socket_t s, socket_t self);
    return SOCKET_W'((s - self - 1'b1) & SOCKET_W'(SOCKETS - 1));
  endfunction

  // ---------------------------------------------------------------------------
  // EVENTS
  // ---------------------------------------------------------------------------
  // Each event names one context. It is decoded once from its index, and what
  // it writes is worked out once from that context's fields.
  logic [CONTEXTS-1:0] accept_hit;
  logic [CONTEXTS-1:0] lookup_hit;
  logic [CONTEXTS-1:0] write_hit;
  logic [CONTEXTS-1:0] rsp_hit;
  logic [CONTEXTS-1:0] evict_hit;
  logic [CONTEXTS-1:0] snoop_hit;
  logic [CONTEXTS-1:0] link_rsp_hit;
  logic [CONTEXTS-1:0] link_dat_hit;
  logic [CONTEXTS-1:0] self_data_hit;
  logic [CONTEXTS-1:0] answer_hit;
  logic [CONTEXTS-1:0] data_hit;
  logic [CONTEXTS-1:0] done_hit;
  logic [CONTEXTS-1:0] report_hit;

  assign accept_hit    = decode(accept_valid, accept_index);
  assign lookup_hit    = decode(filter_grant && !filter_write, filter_index);
  assign write_hit     = decode(filter_grant && filter_write, filter_index);
  assign rsp_hit       = decode(rsp_mine, rsp_ctx);
  assign evict_hit     = decode(evict_sel[CTX_W], evict_sel[CTX_W-1:0]);
  assign snoop_hit     = decode(snoop_grant, snoop_index);
  assign link_rsp_hit  = decode(link_rsp_valid, link_rsp_index);
  assign link_dat_hit  = decode(link_dat_valid, link_dat_index);
  assign self_data_hit = decode(self_data_valid, self_data_index);
  assign answer_hit    = decode(answer_grant, answer_index);
  assign data_hit      = decode(data_grant, data_index);
  assign done_hit      = decode(done_valid, done_index);
  assign report_hit    = decode(report_grant, report_index);

  // filter response
  // both are read field by field
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t rsp_old;
  ctx_t rsp_new;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rsp_self;

  assign rsp_old  = ctx_q[rsp_ctx];
  assign rsp_self = rsp_ctx < CTX_W'(IN_ENTRIES);

  always_comb begin
    rsp_new             = rsp_old;
    rsp_new.pinned      = filter_hit || filter_reserved;
    rsp_new.way         = filter_way;
    rsp_new.owner_valid = filter_hit && filter_entry.owner_valid;
    rsp_new.owner       = filter_hit ? filter_entry.owner : '0;
    // The eviction already invalidated every holder, so the lookup after
    // the answer only keeps a way for the line. An eviction of the line
    // can still hold its dirty data after the reserving line's write
    // replaced the tag, so a miss looks for it too.
    if (rsp_old.lookup_after) begin
      rsp_new.state   = (filter_hit || filter_reserved) ? CX_REPORT : CX_RETRY;
      rsp_new.backoff = '1;
    end else if ((filter_evicting || !filter_hit) && rsp_evict_match && !rsp_old.evict_done) begin
      rsp_new.state       = CX_EVICT_WAIT;
      rsp_new.evict_index = ENTRY_W'(rsp_evict_index);
    end else if (rsp_self && !filter_hit && !filter_reserved) begin
      rsp_new.state   = CX_RETRY;
      rsp_new.backoff = '1;
    end else begin
      // A socket behind a lost link counts as holding nothing, so a lookup
      // after the loss neither snoops it nor keeps it in the entry.
      rsp_new.left = rsp_holders & ~remote_down;
      if (rsp_old.op == FSNP_INV) begin
        rsp_new.send_mask = rsp_holders & ~remote_down;
      end else if (filter_hit && filter_entry.owner_valid) begin
        rsp_new.send_mask = (presence_t'(1) << filter_entry.owner) & ~remote_down;
      end else begin
        rsp_new.send_mask = '0;
      end
      if (rsp_new.send_mask != '0) begin
        rsp_new.state = CX_SNOOP;
      end else begin
        rsp_new.state = (!rsp_self && rsp_new.pinned) ? CX_WRITE : CX_ANSWER;
      end
    end
  end

  // snoop progress: the holder that each event names, and the holders it clears
  presence_t snoop_bit;
  logic      rsp_poison;
  presence_t rsp_from;
  presence_t rsp_clear;
  logic      dat_last;
  logic      dat_poison;
  presence_t dat_from;
  presence_t dat_clear;
  logic      self_poison;
  presence_t self_from;
  presence_t self_clear;

  always_comb begin
    snoop_bit = presence_t'(1) << snoop_remote;

    rsp_poison = link_rsp.op == OP_W'(LRSP_SNP_POISON);
    rsp_from = presence_t'(1) << remote_index(link_rsp.socket, socket_id);
    rsp_clear = (link_rsp.op == OP_W'(LRSP_SNP_I)) ? rsp_from : '0;

    dat_last = link_dat.beat;
    dat_poison = link_dat.meta == DMETA_POISON;
    dat_from = presence_t'(1) << remote_index(link_dat.socket, socket_id);
    dat_clear = (link_dat.meta == DMETA_SNP_I) ? dat_from : '0;

    self_poison = self_data.meta == DMETA_POISON;
    self_from = presence_t'(1) << remote_index(self_data.socket, socket_id);
    self_clear = '0;
    if (self_data.meta == DMETA_SNP_I && ctx_q[self_data_index].op == FSNP_SHARED) begin
      self_clear[ctx_q[self_data_index].owner] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // CONTEXT UPDATE
  // ---------------------------------------------------------------------------
  logic [CONTEXTS-1:0] accept_load;  // snoop fields of a new snoop
  logic [CONTEXTS-1:0] rsp_load;  // hit entry fields of a filter response

  // Fields that one event writes are loaded in the flops below, so the
  // next-state logic of every context carries its control state only.
  always_comb begin
    foreign_freed = '0;
    accept_load   = '0;
    rsp_load      = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      logic self;
      logic finish;
      self = c < IN_ENTRIES;
      ctx_d[c] = ctx_q[c];
      ctx_d[c].evict_seen = want_evict[c];
      finish = 1'b0;

      unique case (ctx_q[c].state)
        CX_FREE: begin
          if (accept_hit[c]) begin
            accept_load[c]        = 1'b1;
            ctx_d[c].force_miss   = !filter_ready;
            ctx_d[c].poison       = isolated;
            ctx_d[c].pinned       = 1'b0;
            ctx_d[c].send_mask    = '0;
            ctx_d[c].sent_mask    = '0;
            ctx_d[c].owed         = '0;
            ctx_d[c].left         = '0;
            ctx_d[c].data         = 1'b0;
            ctx_d[c].beat0        = 1'b0;
            ctx_d[c].evict_done   = 1'b0;
            ctx_d[c].evict_data   = 1'b0;
            ctx_d[c].checked      = 1'b0;
            ctx_d[c].lookup_after = 1'b0;
            ctx_d[c].backoff      = '0;
            ctx_d[c].state        = (!filter_ready || isolated) ? CX_ANSWER : CX_FILTER;
          end
        end

        CX_FILTER: begin
          if (lookup_hit[c]) begin
            ctx_d[c].state   = CX_FILTER_WAIT;
            ctx_d[c].checked = self && !filter_lookup;
          end
        end

        CX_RETRY: begin
          ctx_d[c].backoff = ctx_q[c].backoff - 1'b1;
          if (ctx_q[c].backoff == '0) begin
            ctx_d[c].state = CX_FILTER;
          end
        end

        CX_FILTER_WAIT: begin
          if (rsp_hit[c]) begin
            rsp_load[c]        = 1'b1;
            ctx_d[c].state     = rsp_new.state;
            ctx_d[c].pinned    = rsp_new.pinned;
            ctx_d[c].left      = rsp_new.left;
            ctx_d[c].send_mask = rsp_new.send_mask;
            ctx_d[c].backoff   = rsp_new.backoff;
          end
        end

        CX_EVICT_WAIT: begin
          if (evict_hit[c]) begin
            ctx_d[c].evict_done   = 1'b1;
            ctx_d[c].evict_data   = evict_take;
            ctx_d[c].left         = '0;
            // The lent eviction entry frees only after the answer, so an
            // unpinned self-snoop answers before it looks its line up again.
            ctx_d[c].lookup_after = self && !ctx_q[c].pinned;
            ctx_d[c].state        = CX_ANSWER;
          end
        end

        CX_SNOOP: begin
          if (snoop_hit[c]) begin
            ctx_d[c].send_mask = ctx_d[c].send_mask & ~snoop_bit;
            ctx_d[c].sent_mask = ctx_d[c].sent_mask | snoop_bit;
            ctx_d[c].owed      = ctx_d[c].owed | snoop_bit;
          end
          if (link_rsp_hit[c]) begin
            ctx_d[c].owed = ctx_d[c].owed & ~rsp_from;
            ctx_d[c].left = ctx_d[c].left & ~rsp_clear;
            if (rsp_poison) begin
              ctx_d[c].poison = 1'b1;
            end
          end
          if (link_dat_hit[c]) begin
            ctx_d[c].beat0 = 1'b1;
            if (dat_last) begin
              ctx_d[c].owed = ctx_d[c].owed & ~dat_from;
              ctx_d[c].data = 1'b1;
              if (dat_poison) begin
                ctx_d[c].poison = 1'b1;
              end else begin
                ctx_d[c].left = ctx_d[c].left & ~dat_clear;
              end
            end
          end
          if (self_data_hit[c]) begin
            ctx_d[c].owed = ctx_d[c].owed & ~self_from;
            ctx_d[c].data = 1'b1;
            if (self_poison) begin
              ctx_d[c].poison = 1'b1;
            end else begin
              ctx_d[c].left = ctx_d[c].left & ~self_clear;
            end
          end
          // Holders behind a link that went down answer poisoned, each on its
          // own, and the live holders are still waited for. A snoop to such a
          // holder is withdrawn, and the link port drops it if already taken.
          for (int j = 0; j < PRESENCE_W; j++) begin
            if (remote_down[j] && (ctx_q[c].send_mask[j] || ctx_d[c].owed[j])) begin
              ctx_d[c].send_mask[j] = 1'b0;
              ctx_d[c].owed[j] = 1'b0;
              ctx_d[c].poison = 1'b1;
            end
          end
          if (ctx_d[c].send_mask == '0 && ctx_d[c].owed == '0) begin
            if (ctx_q[c].op == FSNP_INV) begin
              ctx_d[c].left = '0;
            end
            ctx_d[c].state = (!self && ctx_q[c].pinned) ? CX_WRITE : CX_ANSWER;
          end
        end

        CX_WRITE: begin
          if (write_hit[c]) begin
            ctx_d[c].state = CX_ANSWER;
          end
        end

        CX_ANSWER: begin
          if (ctx_q[c].evict_data || (!self && ctx_q[c].data && !ctx_q[c].poison &&
                                       !ctx_q[c].force_miss)) begin
            ctx_d[c].state = CX_ANSWER_DATA;
          end else if (self && ctx_q[c].data && !ctx_q[c].poison) begin
            ctx_d[c].state = CX_REPORT;
          end else if (answer_hit[c]) begin
            ctx_d[c].state = !self ? CX_FREE : ctx_q[c].lookup_after ? CX_FILTER : CX_REPORT;
            finish = !self;
          end
        end

        CX_ANSWER_DATA: begin
          if (data_hit[c]) begin
            ctx_d[c].state = CX_ANSWER_BUSY;
          end
        end

        CX_ANSWER_BUSY: begin
          if (done_hit[c]) begin
            ctx_d[c].state = !self ? CX_FREE : ctx_q[c].lookup_after ? CX_FILTER : CX_REPORT;
            finish = !self;
          end
        end

        CX_REPORT: begin
          if (report_hit[c]) begin
            ctx_d[c].state = CX_FREE;
          end
        end

        default: ctx_d[c].state = CX_FREE;
      endcase

      if (finish) begin
        foreign_freed[c-IN_ENTRIES] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      if (!rst_n) begin
        ctx_q[c].state <= CX_FREE;
        ctx_q[c].owed  <= '0;
      end else begin
        ctx_q[c] <= ctx_d[c];
        if (accept_load[c]) begin
          ctx_q[c].op          <= accept_snoop.op;
          ctx_q[c].addr        <= accept_snoop.addr;
          ctx_q[c].home_node   <= accept_snoop.home_node;
          ctx_q[c].home_tag    <= accept_snoop.home_tag;
          ctx_q[c].way         <= '0;
          ctx_q[c].owner_valid <= 1'b0;
          ctx_q[c].owner       <= '0;
          ctx_q[c].evict_index <= '0;
        end
        if (rsp_load[c]) begin
          ctx_q[c].way         <= rsp_new.way;
          ctx_q[c].owner_valid <= rsp_new.owner_valid;
          ctx_q[c].owner       <= rsp_new.owner;
          ctx_q[c].evict_index <= rsp_new.evict_index;
        end
      end
    end
  end

endmodule
