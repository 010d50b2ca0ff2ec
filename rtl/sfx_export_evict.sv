// Eviction entries: back-invalidation of filter victims and their writeback.
module sfx_export_evict
  import sfx_pkg::*;
#(
    parameter int SOCKETS = 2,
    parameter int EVICTION_ENTRIES = sfx_pkg::EVICT_ENTRIES,
    localparam int EVICT_INDEX_W = $clog2(EVICTION_ENTRIES)
) (
    input logic clk,
    input logic rst_n,
    input socket_t socket_id,
    input logic [MAX_SOCKETS-1:0] socket_usable,

    // CREATION FROM A LOOKUP RESPONSE
    input  logic                                 create_valid,
    input  line_addr_t                           create_addr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  filter_entry_t                        create_entry,     // presence only
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                 create_reserved,  // lookup of an owed line
    input  logic          [   EVICT_INDEX_W-1:0] reserved_index,
    output logic                                 free_found,
    output logic          [   EVICT_INDEX_W-1:0] free_index,
    output logic          [EVICTION_ENTRIES-1:0] free_vec,

    // FREE ENTRIES BY WHAT THEY OWE
    input logic [EVICTION_ENTRIES-1:0] reserved,  // kept for a lookup in flight
    output logic [EVICTION_ENTRIES-1:0] free_clear,  // free, owing nothing
    output logic [EVICTION_ENTRIES-1:0] free_owing,  // free, owing a WbCancel
    output logic [EVICTION_ENTRIES-1:0] owing,
    output line_addr_t owed_line[EVICTION_ENTRIES],

    // LINE SEARCH
    output logic [EVICTION_ENTRIES-1:0] active,
    output line_addr_t addr[EVICTION_ENTRIES],
    output logic [EVICTION_ENTRIES-1:0] answered,  // all holders answered
    output logic [EVICTION_ENTRIES-1:0] lendable,  // dirty data not yet written back
    output logic [EVICTION_ENTRIES-1:0] lent,  // data already taken by a snoop
    output logic [EVICTION_ENTRIES-1:0] snooping,  // still collecting answers
    output presence_t owed[EVICTION_ENTRIES],  // holders whose answer is still due

    // A WAITING HOME-AGENT SNOOP
    input logic                     take_valid,
    input logic [EVICT_INDEX_W-1:0] take_index,
    input logic                     lend_done_valid,
    input logic [EVICT_INDEX_W-1:0] lend_done_index,

    // BACK-INVALIDATION SNOOPS AND ANSWERS
    output logic      snoop_valid,
    input  logic      snoop_ready,
    output link_msg_t snoop,
    input  logic      rsp_valid,    // already decoded to this pool
    /* verilator lint_off UNUSEDSIGNAL */
    input  link_msg_t rsp,          // socket and destination tag only
    output logic      rsp_ok,
    input  logic      data_valid,
    input  link_dat_t data,         // socket, tag, beat and meta only
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      data_ok,

    // WRITEBACK
    output logic                         wb_req_valid,
    input  logic                         wb_req_ready,
    output fab_req_t                     wb_req,
    input  logic                         go_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  fab_rsp_t                     go,              // op, source and tag only
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         go_ok,
    output logic                         job_valid,
    input  logic                         job_ready,
    output logic     [EVICT_INDEX_W-1:0] job_index,
    output fab_dat_t                     job_header,
    input  logic                         job_done_valid,
    input  logic     [EVICT_INDEX_W-1:0] job_done_index,

    output logic                     release_valid,
    output logic [EVICT_INDEX_W-1:0] release_index
);

  typedef enum logic [3:0] {
    EV_FREE,
    EV_SNOOP,
    EV_WB_REQ,
    EV_GO_WAIT,
    EV_WB_DATA,
    EV_WB_BUSY,
    EV_CANCEL,
    EV_CANCEL_BUSY,
    EV_LEND,
    EV_DONE
  } evict_state_e;

  typedef struct packed {
    evict_state_e state;
    line_addr_t addr;
    presence_t send_mask;
    presence_t owed;  // holders whose answer is still due
    logic beat0;
    logic dirty;
    logic taken;  // data lent to a waiting snoop, nothing is written back
    logic lend_open;  // the snoop still reads the buffer
    logic req_offered;  // WbReq offered and not yet taken by the port
    node_t home_node;
  } evict_entry_t;

  evict_entry_t entry_q[EVICTION_ENTRIES];
  evict_entry_t entry_d[EVICTION_ENTRIES];

  function automatic socket_t holder_socket(logic [SOCKET_W-1:0] remote, socket_t self);
    return socket_t'((self + remote + 1'b1) & SOCKET_W'(SOCKETS - 1));
  endfunction

  function automatic logic [SOCKET_W-1:0] remote_index(socket_t s, socket_t self);
    return SOCKET_W'((s - self - 1'b1) & SOCKET_W'(SOCKETS - 1));
  endfunction

  // An entry whose data was lent while its WbReq waits at the home frees
  // before WbGo and keeps only the WbCancel it owes. That WbGo can wait for a
  // proxy read of the line, whose self-snoop can need an eviction entry for its
  // lookup, so such an entry takes only the victim of a lookup of its owed
  // line. A victim of another line would hold its dirty data until the cancel
  // and could take the last entry that the proxy read needs. A new eviction
  // in the entry sends no WbReq until the cancel is out, because both would
  // carry the same tag.
  logic       [EVICTION_ENTRIES-1:0] owed_q;
  logic       [EVICTION_ENTRIES-1:0] owed_go_q;
  logic       [EVICTION_ENTRIES-1:0] owed_busy_q;
  line_addr_t                        owed_addr_q     [EVICTION_ENTRIES];
  node_t                             owed_home_q     [EVICTION_ENTRIES];
  logic       [EVICTION_ENTRIES-1:0] owed_free;
  logic       [EVICTION_ENTRIES-1:0] owed_job;

  // ---------------------------------------------------------------------------
  // SELECTION
  // ---------------------------------------------------------------------------
  logic                              snoop_found;
  logic       [   EVICT_INDEX_W-1:0] snoop_index;
  logic       [        SOCKET_W-1:0] snoop_remote;
  logic                              req_found;
  logic       [   EVICT_INDEX_W-1:0] req_index;
  logic                              req_load;
  logic       [EVICTION_ENTRIES-1:0] req_held;
  logic                              req_out_valid_q;
  logic       [   EVICT_INDEX_W-1:0] req_out_index_q;
  fab_req_t                          req_out_q;
  logic                              job_found;
  logic                              done_found;
  logic       [   EVICT_INDEX_W-1:0] done_index;

  // The ports rotate, so that no entry waits forever under backpressure. A
  // port that offered and was not taken starts at the same entry next cycle,
  // so its output holds until accepted.
  logic       [   EVICT_INDEX_W-1:0] snoop_pointer_q;
  logic       [   EVICT_INDEX_W-1:0] req_pointer_q;
  logic       [   EVICT_INDEX_W-1:0] job_pointer_q;

  logic       [EVICTION_ENTRIES-1:0] snoop_want;
  logic       [EVICTION_ENTRIES-1:0] req_want;
  logic       [EVICTION_ENTRIES-1:0] job_want;

  function automatic logic [EVICT_INDEX_W:0] lowest_entry(logic [EVICTION_ENTRIES-1:0] vec);
    logic [EVICT_INDEX_W:0] result;
    result = '0;
    for (int v = EVICTION_ENTRIES - 1; v >= 0; v--) begin
      if (vec[v]) begin
        result = {1'b1, EVICT_INDEX_W'(v)};
      end
    end
    return result;
  endfunction

  function automatic logic [EVICT_INDEX_W:0] rotate_entry(logic [EVICTION_ENTRIES-1:0] vec,
                                                          logic [EVICT_INDEX_W-1:0] pointer);
    logic [EVICTION_ENTRIES-1:0] upper;
    upper = vec & ~((EVICTION_ENTRIES'(1) << pointer) - 1'b1);
    return (|upper) ? lowest_entry(upper) : lowest_entry(vec);
  endfunction

  logic                     clear_found;
  logic [EVICT_INDEX_W-1:0] clear_index;

  always_comb begin
    clear_found = 1'b0;
    clear_index = '0;
    done_found  = 1'b0;
    done_index  = '0;
    for (int v = EVICTION_ENTRIES - 1; v >= 0; v--) begin
      free_vec[v] = entry_q[v].state == EV_FREE;
      free_clear[v] = entry_q[v].state == EV_FREE && !owed_q[v] && !reserved[v];
      free_owing[v] = entry_q[v].state == EV_FREE && owed_q[v] && !reserved[v];
      owing[v] = owed_q[v];
      owed_line[v] = owed_addr_q[v];
      active[v] = entry_q[v].state != EV_FREE;
      addr[v] = entry_q[v].addr;
      answered[v] = entry_q[v].state != EV_FREE && entry_q[v].state != EV_SNOOP;
      lent[v] = entry_q[v].taken;
      snooping[v] = entry_q[v].state == EV_SNOOP;
      owed[v] = entry_q[v].owed;
      lendable[v] = entry_q[v].dirty && !entry_q[v].taken &&
                    (entry_q[v].state == EV_WB_REQ || entry_q[v].state == EV_GO_WAIT);
      snoop_want[v] = entry_q[v].state == EV_SNOOP && |entry_q[v].send_mask;
      req_held[v] = req_out_valid_q && req_out_index_q == EVICT_INDEX_W'(v);
      req_want[v] = entry_q[v].state == EV_WB_REQ &&
                    (!entry_q[v].taken || entry_q[v].req_offered) && !owed_q[v] && !req_held[v];
      job_want[v] = entry_q[v].state == EV_WB_DATA || entry_q[v].state == EV_CANCEL || owed_job[v];
      if (free_clear[v]) begin
        clear_found = 1'b1;
        clear_index = EVICT_INDEX_W'(v);
      end
      if (entry_q[v].state == EV_DONE) begin
        done_found = 1'b1;
        done_index = EVICT_INDEX_W'(v);
      end
    end
  end

  // A victim of a lookup of an owed line goes to the entry kept for it, every
  // other victim to the lowest entry that owes nothing.
  assign free_found                 = create_reserved || clear_found;
  assign free_index                 = create_reserved ? reserved_index : clear_index;

  assign {snoop_found, snoop_index} = rotate_entry(snoop_want, snoop_pointer_q);
  assign {req_found, req_index}     = rotate_entry(req_want, req_pointer_q);
  assign {job_found, job_index}     = rotate_entry(job_want, job_pointer_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snoop_pointer_q <= '0;
      req_pointer_q   <= '0;
      job_pointer_q   <= '0;
    end else begin
      if (snoop_valid) begin
        snoop_pointer_q <= snoop_ready ? snoop_index + 1'b1 : snoop_index;
      end
      if (req_found && req_load) begin
        req_pointer_q <= req_index + 1'b1;
      end
      if (job_valid) begin
        job_pointer_q <= job_ready ? job_index + 1'b1 : job_index;
      end
    end
  end

  always_comb begin
    snoop_remote = '0;
    for (int j = PRESENCE_W - 1; j >= 0; j--) begin
      if (entry_q[snoop_index].send_mask[j]) begin
        snoop_remote = SOCKET_W'(j);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PORTS
  // ---------------------------------------------------------------------------
  // the tag space was decoded before the pool, only the index is read here
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t rsp_tag;
  tag_t data_tag;
  tag_t go_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SOCKET_W-1:0] rsp_remote;
  logic [SOCKET_W-1:0] data_remote;

  always_comb begin
    snoop_valid   = snoop_found;
    snoop.socket  = holder_socket(snoop_remote, socket_id);
    snoop.vc      = VC_SNP;
    snoop.op      = OP_W'(LSNP_INV);
    snoop.addr    = entry_q[snoop_index].addr;
    snoop.src_tag = '{space: TAG_EVICT, index: ENTRY_W'(snoop_index)};
    snoop.dst_tag = '0;
    snoop.state   = '0;
    snoop.poison  = 1'b0;
  end

  assign rsp_tag = rsp.dst_tag;
  assign data_tag = data.tag;
  assign go_tag = tag_t'(go.tag);
  assign rsp_remote = remote_index(rsp.socket, socket_id);
  assign data_remote = remote_index(data.socket, socket_id);

  // an answer is taken only from a holder that still owes it
  assign rsp_ok   = rsp_valid && entry_q[rsp_tag.index[EVICT_INDEX_W-1:0]].state == EV_SNOOP &&
                    entry_q[rsp_tag.index[EVICT_INDEX_W-1:0]].owed[rsp_remote];
  assign data_ok  = data_valid && entry_q[data_tag.index[EVICT_INDEX_W-1:0]].state == EV_SNOOP &&
                    entry_q[data_tag.index[EVICT_INDEX_W-1:0]].owed[data_remote] &&
                    data.beat == entry_q[data_tag.index[EVICT_INDEX_W-1:0]].beat0;
  assign go_ok    = go_valid && go.op == FRSP_WB_GO &&
                    (entry_q[go_tag.index[EVICT_INDEX_W-1:0]].state == EV_GO_WAIT ||
                     (owed_q[go_tag.index[EVICT_INDEX_W-1:0]] &&
                      !owed_go_q[go_tag.index[EVICT_INDEX_W-1:0]]));

  // The WbReq is picked into an output register. An entry counts as offered
  // from its pick, so a take after the pick still sends the request.
  assign req_load = !req_out_valid_q || wb_req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_out_valid_q <= 1'b0;
    end else if (req_load) begin
      req_out_valid_q <= req_found;
    end
  end

  always_ff @(posedge clk) begin
    if (req_load) begin
      req_out_index_q      <= req_index;
      req_out_q.op         <= FREQ_WB;
      req_out_q.addr       <= entry_q[req_index].addr;
      req_out_q.src        <= NODE_BRIDGE;
      req_out_q.txn        <= '{space: TAG_EVICT, index: ENTRY_W'(req_index)};
      req_out_q.self_snoop <= 1'b0;
    end
  end

  assign wb_req_valid = req_out_valid_q;
  assign wb_req       = req_out_q;

  always_comb begin
    job_valid       = job_found;
    job_header      = '0;
    job_header.op   = (entry_q[job_index].state == EV_CANCEL) ? FDAT_WB_CANCEL : FDAT_WB_DATA;
    job_header.dst  = entry_q[job_index].home_node;
    job_header.src  = NODE_BRIDGE;
    job_header.tag  = HOME_TAG_W'({TAG_EVICT, ENTRY_W'(job_index)});
    job_header.addr = entry_q[job_index].addr;
    if (owed_job[job_index]) begin
      job_header.op   = FDAT_WB_CANCEL;
      job_header.dst  = owed_home_q[job_index];
      job_header.addr = owed_addr_q[job_index];
    end
  end

  // ---------------------------------------------------------------------------
  // OWED CANCELS
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int v = 0; v < EVICTION_ENTRIES; v++) begin
      owed_job[v] = owed_go_q[v] && !owed_busy_q[v];
      owed_free[v] = entry_q[v].state == EV_GO_WAIT && entry_q[v].taken &&
                     !entry_q[v].lend_open &&
                     !(go_ok && go_tag.index[EVICT_INDEX_W-1:0] == EVICT_INDEX_W'(v));
    end
  end

  always_ff @(posedge clk) begin
    for (int v = 0; v < EVICTION_ENTRIES; v++) begin
      if (!rst_n) begin
        owed_q[v]      <= 1'b0;
        owed_go_q[v]   <= 1'b0;
        owed_busy_q[v] <= 1'b0;
      end else if (owed_free[v]) begin
        owed_q[v]      <= 1'b1;
        owed_addr_q[v] <= entry_q[v].addr;
      end else if (owed_q[v]) begin
        if (go_ok && go_tag.index[EVICT_INDEX_W-1:0] == EVICT_INDEX_W'(v)) begin
          owed_go_q[v]   <= 1'b1;
          owed_home_q[v] <= go.src;
        end
        if (job_valid && job_ready && job_index == EVICT_INDEX_W'(v) && owed_job[v]) begin
          owed_busy_q[v] <= 1'b1;
        end
        if (job_done_valid && job_done_index == EVICT_INDEX_W'(v) && owed_busy_q[v]) begin
          owed_q[v]      <= 1'b0;
          owed_go_q[v]   <= 1'b0;
          owed_busy_q[v] <= 1'b0;
        end
      end
    end
  end

  assign release_valid = done_found;
  assign release_index = done_index;

  // ---------------------------------------------------------------------------
  // ENTRY UPDATE
  // ---------------------------------------------------------------------------
  // the line address and home are loaded in the flops, not in the next state
  logic [EVICTION_ENTRIES-1:0] create_load;
  logic [EVICTION_ENTRIES-1:0] go_load;

  always_comb begin
    create_load = '0;
    go_load     = '0;
    for (int v = 0; v < EVICTION_ENTRIES; v++) begin
      entry_d[v] = entry_q[v];

      unique case (entry_q[v].state)
        EV_FREE: begin
          if (create_valid && free_index == EVICT_INDEX_W'(v)) begin
            create_load[v]         = 1'b1;
            entry_d[v].state       = EV_SNOOP;
            entry_d[v].send_mask   = create_entry.presence;
            entry_d[v].owed        = '0;
            entry_d[v].beat0       = 1'b0;
            entry_d[v].dirty       = 1'b0;
            entry_d[v].taken       = 1'b0;
            entry_d[v].lend_open   = 1'b0;
            entry_d[v].req_offered = 1'b0;
          end
        end

        EV_SNOOP: begin
          if (snoop_valid && snoop_ready && snoop_index == EVICT_INDEX_W'(v)) begin
            entry_d[v].send_mask[snoop_remote] = 1'b0;
            entry_d[v].owed[snoop_remote]      = 1'b1;
          end
          if (rsp_ok && rsp_tag.index[EVICT_INDEX_W-1:0] == EVICT_INDEX_W'(v)) begin
            entry_d[v].owed[rsp_remote] = 1'b0;
          end
          if (data_ok && data_tag.index[EVICT_INDEX_W-1:0] == EVICT_INDEX_W'(v)) begin
            entry_d[v].beat0 = 1'b1;
            if (data.beat) begin
              entry_d[v].owed[data_remote] = 1'b0;
              entry_d[v].dirty = data.meta != DMETA_POISON;
            end
          end
          // a holder behind a link that went down is not waited for, the others still are
          for (int j = 0; j < PRESENCE_W; j++) begin
            if (!socket_usable[holder_socket(SOCKET_W'(j), socket_id)]) begin
              entry_d[v].send_mask[j] = 1'b0;
              entry_d[v].owed[j] = 1'b0;
            end
          end
          if (entry_d[v].send_mask == '0 && entry_d[v].owed == '0) begin
            entry_d[v].state = entry_d[v].dirty ? EV_WB_REQ : EV_DONE;
          end
        end

        // A WbReq picked into the output register stays offered after a take,
        // because a request on the port must not change. Its WbGo is then
        // answered by WbCancel.
        EV_WB_REQ: begin
          entry_d[v].req_offered = (req_found && req_load && req_index == EVICT_INDEX_W'(v)) ||
              (req_held[v] && !wb_req_ready);
          if (req_held[v] && wb_req_ready) begin
            entry_d[v].state = EV_GO_WAIT;
          end else if (entry_q[v].taken && !entry_q[v].req_offered) begin
            entry_d[v].state = EV_LEND;
          end
        end

        EV_GO_WAIT: begin
          if (go_ok && go_tag.index[EVICT_INDEX_W-1:0] == EVICT_INDEX_W'(v)) begin
            go_load[v] = 1'b1;
            entry_d[v].state = entry_q[v].taken ? EV_CANCEL : EV_WB_DATA;
          end else if (owed_free[v]) begin
            entry_d[v].state = EV_DONE;
          end
        end

        EV_WB_DATA, EV_CANCEL: begin
          if (job_ready && job_index == EVICT_INDEX_W'(v) && !owed_job[v]) begin
            entry_d[v].state = (entry_q[v].state == EV_CANCEL) ? EV_CANCEL_BUSY : EV_WB_BUSY;
          end
        end

        EV_WB_BUSY, EV_CANCEL_BUSY: begin
          if (job_done_valid && job_done_index == EVICT_INDEX_W'(v) && !owed_busy_q[v]) begin
            entry_d[v].state = (entry_q[v].state == EV_CANCEL_BUSY) ? EV_LEND : EV_DONE;
          end
        end

        EV_LEND: begin
          if (!entry_q[v].lend_open) begin
            entry_d[v].state = EV_DONE;
          end
        end

        EV_DONE: begin
          if (done_index == EVICT_INDEX_W'(v)) begin
            entry_d[v].state = EV_FREE;
          end
        end

        default: entry_d[v].state = EV_FREE;
      endcase

      if (take_valid && take_index == EVICT_INDEX_W'(v)) begin
        entry_d[v].taken     = 1'b1;
        entry_d[v].lend_open = 1'b1;
      end
      if (lend_done_valid && lend_done_index == EVICT_INDEX_W'(v)) begin
        entry_d[v].lend_open = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int v = 0; v < EVICTION_ENTRIES; v++) begin
      if (!rst_n) begin
        entry_q[v].state <= EV_FREE;
        entry_q[v].owed  <= '0;
      end else begin
        entry_q[v] <= entry_d[v];
        if (create_load[v]) begin
          entry_q[v].addr      <= create_addr;
          entry_q[v].home_node <= '0;
        end
        if (go_load[v]) begin
          entry_q[v].home_node <= go.src;
        end
      end
    end
  end

endmodule
