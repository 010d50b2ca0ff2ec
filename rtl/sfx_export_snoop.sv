// Export snoop engine: home-agent snoops of exported lines and back-invalidations.
module sfx_export_snoop
  import sfx_pkg::*;
#(
    parameter  int SOCKETS = 2,
    localparam int LINKS   = SOCKETS - 1
) (
    input logic clk,
    input logic rst_n,
    sfx_cfg_if.user cfg,
    input logic [LINKS-1:0] link_usable,
    input logic filter_ready,

    sfx_stream_if.dst fab_snp_in,
    sfx_stream_if.dst fab_rsp_in,
    sfx_stream_if.src fab_req_out,
    sfx_stream_if.src fab_rsp_out,
    sfx_stream_if.src fab_dat_out,
    sfx_stream_if.src link_snp,
    sfx_stream_if.dst link_rsp_in,
    sfx_stream_if.dst link_dat_in,
    sfx_filter_if.client filter,
    sfx_search_if.responder search,
    sfx_stream_if.src self_snoop_done,
    sfx_stream_if.dst self_snoop_data,
    output err_event_t err
);

  // Contexts 0 to 63 are the self-snoops of the inbound entries with the same
  // index, contexts 64 to 79 the foreign snoop entries.
  localparam int CONTEXTS = IN_ENTRIES + XSNP_ENTRIES;
  localparam int CTX_W = $clog2(CONTEXTS);
  localparam int EVICT_INDEX_W = $clog2(EVICT_ENTRIES);
  localparam int LINE_INDEX_W = EVICT_INDEX_W + 1;  // {foreign, index} in the data buffer
  localparam int PENDING_W = 2;
  localparam int BACKOFF_W = 3;
  localparam int XSNP_INDEX_W = $clog2(XSNP_ENTRIES);
  localparam int LOOKUP_COUNT_W = 3;

  typedef enum logic [3:0] {
    CX_FREE,
    CX_FILTER,
    CX_FILTER_WAIT,
    CX_RETRY,  // every way of the set pinned
    CX_EVICT_WAIT,  // line under back-invalidation
    CX_SNOOP,
    CX_WRITE,
    CX_ANSWER,
    CX_ANSWER_DATA,
    CX_ANSWER_BUSY,
    CX_REPORT
  } ctx_state_e;

  typedef struct packed {
    ctx_state_e state;
    fab_snp_op_e op;
    line_addr_t addr;
    node_t home_node;
    home_tag_t home_tag;
    logic force_miss;  // filter not ready yet
    logic poison;
    logic pinned;
    logic [FILTER_WAY_W-1:0] way;
    filter_entry_t entry;
    presence_t send_mask;
    presence_t sent_mask;
    logic [PENDING_W-1:0] pending;
    presence_t left;  // holders left after the snoops
    logic data;
    logic beat0;
    logic evict_done;  // the eviction of the line was waited for
    logic evict_data;  // answer from the eviction buffer
    logic [EVICT_INDEX_W-1:0] evict_index;
    logic [BACKOFF_W-1:0] backoff;
  } ctx_t;

  ctx_t ctx_q[CONTEXTS];
  ctx_t ctx_d[CONTEXTS];

  // ---------------------------------------------------------------------------
  // SOCKETS
  // ---------------------------------------------------------------------------
  logic [MAX_SOCKETS-1:0] socket_usable;

  function automatic logic [SOCKET_W-1:0] remote_index(socket_t s, socket_t self);
    return SOCKET_W'((s - self - 1'b1) & SOCKET_W'(SOCKETS - 1));
  endfunction

  function automatic socket_t holder_socket(logic [SOCKET_W-1:0] remote, socket_t self);
    return socket_t'((self + remote + 1'b1) & SOCKET_W'(SOCKETS - 1));
  endfunction

  always_comb begin
    for (int s = 0; s < MAX_SOCKETS; s++) begin
      socket_usable[s] = 1'b0;
      for (int l = 0; l < LINKS; l++) begin
        if (s < SOCKETS && socket_t'(s) == holder_socket(SOCKET_W'(l), cfg.socket_id)) begin
          socket_usable[s] = link_usable[l] && !cfg.isolated;
        end
      end
    end
  end

  function automatic logic [CTX_W:0] lowest(logic [CONTEXTS-1:0] vec);
    logic [CTX_W:0] result;
    result = '0;
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      if (vec[c]) begin
        result = {1'b1, CTX_W'(c)};
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // EVICTIONS AND DATA
  // ---------------------------------------------------------------------------
  logic                           evict_create;
  // the free flag is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           evict_free_found;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [EVICT_INDEX_W-1:0] evict_free_index;
  logic       [EVICT_ENTRIES-1:0] evict_free_vec;
  logic       [EVICT_ENTRIES-1:0] evict_active;
  line_addr_t                     evict_addr                      [EVICT_ENTRIES];
  logic       [EVICT_ENTRIES-1:0] evict_answered;
  logic       [EVICT_ENTRIES-1:0] evict_lendable;
  logic                           take_valid;
  logic       [EVICT_INDEX_W-1:0] take_index;
  logic                           lend_done_valid;
  logic       [EVICT_INDEX_W-1:0] lend_done_index;
  logic                           evict_snoop_valid;
  logic                           evict_snoop_ready;
  link_msg_t                      evict_snoop;
  logic                           evict_rsp_valid;
  logic                           evict_rsp_ok;
  logic                           evict_data_valid;
  logic                           evict_data_ok;
  logic                           evict_go_ok;
  logic                           evict_job_valid;
  logic                           evict_job_ready;
  logic       [EVICT_INDEX_W-1:0] evict_job_index;
  fab_dat_t                       evict_job_header;
  logic                           evict_job_done;
  logic                           evict_release_valid;
  logic       [EVICT_INDEX_W-1:0] evict_release_index;

  logic                           job_valid;
  logic                           job_ready;
  logic       [ LINE_INDEX_W-1:0] job_line;
  logic       [          CTX_W:0] job_owner;  // {eviction, index}
  fab_dat_t                       job_header;
  logic                           done_valid;
  logic       [          CTX_W:0] done_owner;

  tag_t                           link_rsp_tag;
  tag_t                           link_dat_tag;

  assign link_rsp_in.ready = 1'b1;
  assign link_dat_in.ready = 1'b1;
  assign fab_rsp_in.ready  = 1'b1;
  assign link_rsp_tag      = link_rsp_in.data.dst_tag;
  assign link_dat_tag      = link_dat_in.data.tag;
  assign evict_rsp_valid   = link_rsp_in.valid && link_rsp_tag.space == TAG_EVICT;
  assign evict_data_valid  = link_dat_in.valid && link_dat_tag.space == TAG_EVICT;

  sfx_export_evict #(
      .SOCKETS(SOCKETS)
  ) u_evict (
      .clk            (clk),
      .rst_n          (rst_n),
      .socket_id      (cfg.socket_id),
      .socket_usable  (socket_usable),
      .create_valid   (evict_create),
      .create_addr    (filter.rsp_victim_addr),
      .create_entry   (filter.rsp_victim_entry),
      .free_found     (evict_free_found),
      .free_index     (evict_free_index),
      .free_vec       (evict_free_vec),
      .active         (evict_active),
      .addr           (evict_addr),
      .answered       (evict_answered),
      .lendable       (evict_lendable),
      .take_valid     (take_valid),
      .take_index     (take_index),
      .lend_done_valid(lend_done_valid),
      .lend_done_index(lend_done_index),
      .snoop_valid    (evict_snoop_valid),
      .snoop_ready    (evict_snoop_ready),
      .snoop          (evict_snoop),
      .rsp_valid      (evict_rsp_valid),
      .rsp            (link_rsp_in.data),
      .rsp_ok         (evict_rsp_ok),
      .data_valid     (evict_data_valid),
      .data           (link_dat_in.data),
      .data_ok        (evict_data_ok),
      .wb_req_valid   (fab_req_out.valid),
      .wb_req_ready   (fab_req_out.ready),
      .wb_req         (fab_req_out.data),
      .go_valid       (fab_rsp_in.valid),
      .go             (fab_rsp_in.data),
      .go_ok          (evict_go_ok),
      .job_valid      (evict_job_valid),
      .job_ready      (evict_job_ready),
      .job_index      (evict_job_index),
      .job_header     (evict_job_header),
      .job_done_valid (evict_job_done),
      .job_done_index (done_owner[EVICT_INDEX_W-1:0]),
      .release_valid  (evict_release_valid),
      .release_index  (evict_release_index)
  );

  // link data lands in the buffer of its foreign snoop or eviction
  logic                    buffer_write;
  logic [LINE_INDEX_W-1:0] buffer_line;
  logic                    foreign_data_ok;

  assign buffer_write = evict_data_ok || foreign_data_ok;
  assign buffer_line  = {link_dat_tag.space == TAG_SNP, link_dat_tag.index[EVICT_INDEX_W-1:0]};

  sfx_export_data #(
      .LINE_INDEX_W(LINE_INDEX_W),
      .OWNER_W     (CTX_W + 1)
  ) u_data (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(buffer_write),
      .write_line (buffer_line),
      .write_beat (link_dat_in.data.beat),
      .write_data (link_dat_in.data.data),
      .job_valid  (job_valid),
      .job_ready  (job_ready),
      .job_line   (job_line),
      .job_owner  (job_owner),
      .job_header (job_header),
      .done_valid (done_valid),
      .done_owner (done_owner),
      .fab_dat_out(fab_dat_out)
  );

  assign evict_job_done = done_valid && done_owner[CTX_W];

  // ---------------------------------------------------------------------------
  // STATE CLASSES
  // ---------------------------------------------------------------------------
  logic [CONTEXTS-1:0] is_free;
  logic [CONTEXTS-1:0] want_lookup;
  logic [CONTEXTS-1:0] want_write;
  logic [CONTEXTS-1:0] want_snoop;
  logic [CONTEXTS-1:0] want_answer;
  logic [CONTEXTS-1:0] want_data;
  logic [CONTEXTS-1:0] want_report;
  logic [CONTEXTS-1:0] want_evict;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CONTEXTS-1:0] ctx_busy;
  logic [CONTEXTS-1:0] ctx_pinned;
  logic [CONTEXTS-1:0] ctx_evict_wait;
  line_addr_t ctx_addr[CONTEXTS];
  logic [EVICT_INDEX_W-1:0] ctx_evict_index[CONTEXTS];
  /* verilator lint_on UNUSEDSIGNAL */
  logic lookup_room;  // an eviction entry is kept for every lookup in flight
  logic [LOOKUP_COUNT_W-1:0] lookups_q;
  logic [EVICT_INDEX_W:0] evict_free_count;

  always_comb begin
    evict_free_count = '0;
    for (int v = 0; v < EVICT_ENTRIES; v++) begin
      evict_free_count = evict_free_count + (EVICT_INDEX_W + 1)'(evict_free_vec[v]);
    end
  end

  assign lookup_room = evict_free_count > (EVICT_INDEX_W + 1)'(lookups_q);

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      logic self;
      self = c < IN_ENTRIES;
      is_free[c] = ctx_q[c].state == CX_FREE;
      ctx_busy[c] = ctx_q[c].state != CX_FREE;
      ctx_pinned[c] = ctx_q[c].pinned;
      ctx_evict_wait[c] = ctx_q[c].state == CX_EVICT_WAIT;
      ctx_addr[c] = ctx_q[c].addr;
      ctx_evict_index[c] = ctx_q[c].evict_index;
      want_lookup[c] = ctx_q[c].state == CX_FILTER && (!self || lookup_room);
      want_write[c] = ctx_q[c].state == CX_WRITE;
      want_snoop[c] = ctx_q[c].state == CX_SNOOP && |ctx_q[c].send_mask;
      want_answer[c] = ctx_q[c].state == CX_ANSWER && !(ctx_q[c].evict_data) &&
                       !(ctx_q[c].data && !ctx_q[c].poison && !ctx_q[c].force_miss);
      want_data[c] = ctx_q[c].state == CX_ANSWER_DATA;
      want_report[c] = ctx_q[c].state == CX_REPORT;
      want_evict[c]  = ctx_q[c].state == CX_EVICT_WAIT &&
                       (!evict_active[ctx_q[c].evict_index] ||
                        evict_addr[ctx_q[c].evict_index] != ctx_q[c].addr ||
                        evict_answered[ctx_q[c].evict_index]);
    end
  end

  logic [CTX_W:0] lookup_sel;
  logic [CTX_W:0] write_sel;
  logic [CTX_W:0] snoop_sel;
  logic [CTX_W:0] answer_sel;
  logic [CTX_W:0] data_sel;
  logic [CTX_W:0] report_sel;
  logic [CTX_W:0] evict_sel;
  logic [CTX_W:0] foreign_free_sel;

  // The ports rotate among the contexts, so that no snoop waits forever.
  function automatic logic [CTX_W:0] rotate(logic [CONTEXTS-1:0] vec, logic [CTX_W-1:0] pointer);
    logic [CONTEXTS-1:0] upper;
    upper = vec & ~((CONTEXTS'(1) << pointer) - 1'b1);
    return (|upper) ? lowest(upper) : lowest(vec);
  endfunction

  typedef enum int {
    PORT_FILTER,
    PORT_SNOOP,
    PORT_ANSWER,
    PORT_DATA,
    PORT_REPORT,
    PORTS
  } port_e;

  logic [CTX_W-1:0] pointer_q[PORTS];
  logic [PORTS-1:0] granted;
  logic [PORTS-1:0] stalled;  // offered on an output and not taken
  logic [CTX_W-1:0] granted_index[PORTS];

  assign lookup_sel       = rotate(want_lookup, pointer_q[PORT_FILTER]);
  assign write_sel        = rotate(want_write, pointer_q[PORT_FILTER]);
  assign snoop_sel        = rotate(want_snoop, pointer_q[PORT_SNOOP]);
  assign answer_sel       = rotate(want_answer, pointer_q[PORT_ANSWER]);
  assign data_sel         = rotate(want_data, pointer_q[PORT_DATA]);
  assign report_sel       = rotate(want_report, pointer_q[PORT_REPORT]);
  assign evict_sel        = lowest(want_evict);
  assign foreign_free_sel = lowest(is_free & {{XSNP_ENTRIES{1'b1}}, {IN_ENTRIES{1'b0}}});

  // ---------------------------------------------------------------------------
  // ACCEPTANCE
  // ---------------------------------------------------------------------------
  logic           accept;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CTX_W:0] accept_ctx;  // found flag of the foreign selection unused
  /* verilator lint_on UNUSEDSIGNAL */
  logic           accept_self_ok;

  assign accept_self_ok = fab_snp_in.data.req_txn.space == TAG_IN &&
                          ctx_q[CTX_W'(fab_snp_in.data.req_txn.index)].state == CX_FREE;
  assign fab_snp_in.ready = rst_n && (fab_snp_in.data.self_snoop ? 1'b1 : foreign_free_sel[CTX_W]);
  assign accept = fab_snp_in.valid && fab_snp_in.ready;
  assign accept_ctx = fab_snp_in.data.self_snoop ? {1'b1, CTX_W'(fab_snp_in.data.req_txn.index)} :
                      foreign_free_sel;

  // ---------------------------------------------------------------------------
  // FILTER PORT
  // ---------------------------------------------------------------------------
  logic           filter_write;
  logic [CTX_W:0] filter_sel;
  // a selected context is read field by field, so some bits stay unused
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t           filter_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           filter_accept;
  logic           filter_self;

  // A request that the filter did not take is offered again unchanged.
  logic           filter_stall_q;
  logic           filter_stall_write_q;
  logic [CTX_W:0] filter_stall_sel_q;

  assign filter_write = filter_stall_q ? filter_stall_write_q : write_sel[CTX_W];
  assign filter_sel   = filter_stall_q ? filter_stall_sel_q : filter_write ? write_sel : lookup_sel;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filter_stall_q <= 1'b0;
    end else begin
      filter_stall_q <= filter.req_valid && !filter.req_ready;
    end
  end

  always_ff @(posedge clk) begin
    filter_stall_write_q <= filter_write;
    filter_stall_sel_q   <= filter_sel;
  end

  assign filter_ctx  = ctx_q[filter_sel[CTX_W-1:0]];
  assign filter_self = filter_sel[CTX_W-1:0] < CTX_W'(IN_ENTRIES);

  function automatic logic [PIN_W-1:0] pin_of(logic [CTX_W-1:0] c);
    return (c < CTX_W'(IN_ENTRIES)) ? PIN_W'(PIN_IN_BASE) + PIN_W'(c) :
           PIN_W'(PIN_XSNP_BASE) + PIN_W'(c - CTX_W'(IN_ENTRIES));
  endfunction

  always_comb begin
    filter.req_valid = filter_sel[CTX_W];
    filter.req_op    = filter_write ? FOP_WRITE : (filter_self ? FOP_LOOKUP : FOP_CHECK);
    filter.req_addr  = filter_ctx.addr;
    filter.req_way   = filter_ctx.way;
    filter.req_pin   = pin_of(filter_sel[CTX_W-1:0]);
    filter.req_entry = filter_ctx.entry;
    filter.req_entry.tag = filter_ctx.addr[LINE_W-1:FILTER_SET_W];
    filter.req_entry.presence = filter_ctx.left;
    filter.req_entry.valid = |filter_ctx.left;
    filter.req_entry.nru = 1'b1;
    if (filter_ctx.sent_mask != '0) begin
      filter.req_entry.owner_valid = 1'b0;
    end
  end

  // no pin moves
  assign filter.move_valid  = 1'b0;
  assign filter.move_addr   = '0;
  assign filter.move_pin    = '0;
  assign filter.move_pin_to = '0;

  assign filter_accept = filter.req_valid && filter.req_ready;

  // responses
  logic                          rsp_mine;
  logic      [        CTX_W-1:0] rsp_ctx;
  logic                          rsp_self;
  logic                          rsp_evict_match;
  logic      [EVICT_INDEX_W-1:0] rsp_evict_index;
  presence_t                     rsp_holders;

  always_comb begin
    rsp_self = filter.rsp_pin < PIN_W'(PIN_ACK_BASE);
    rsp_mine = filter.rsp_valid && (rsp_self || filter.rsp_pin >= PIN_W'(PIN_XSNP_BASE));
    rsp_ctx  = rsp_self ? CTX_W'(filter.rsp_pin) :
               CTX_W'(IN_ENTRIES) + CTX_W'(filter.rsp_pin - PIN_W'(PIN_XSNP_BASE));
    rsp_evict_match = 1'b0;
    rsp_evict_index = '0;
    for (int v = EVICT_ENTRIES - 1; v >= 0; v--) begin
      if (evict_active[v] && evict_addr[v] == ctx_q[rsp_ctx].addr) begin
        rsp_evict_match = 1'b1;
        rsp_evict_index = EVICT_INDEX_W'(v);
      end
    end
  end

  assign evict_create = rsp_mine && rsp_self && filter.rsp_victim_valid;
  assign rsp_holders  = (filter.rsp_hit && filter.rsp_entry.valid) ? filter.rsp_entry.presence : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookups_q <= '0;
    end else begin
      lookups_q <= lookups_q + LOOKUP_COUNT_W'(filter_accept && !filter_write && filter_self) -
                   LOOKUP_COUNT_W'(rsp_mine && rsp_self);
    end
  end

  // ---------------------------------------------------------------------------
  // LINK SNOOPS
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t                snoop_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SOCKET_W-1:0] snoop_remote;
  logic                ctx_snoop;
  logic [   CTX_W-1:0] snoop_index;

  logic                evict_snoop_hold_q;  // a stalled back-invalidation keeps the port

  assign snoop_index = snoop_sel[CTX_W-1:0];
  assign snoop_ctx   = ctx_q[snoop_index];
  assign ctx_snoop   = snoop_sel[CTX_W] && !evict_snoop_hold_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evict_snoop_hold_q <= 1'b0;
    end else begin
      evict_snoop_hold_q <= !ctx_snoop && evict_snoop_valid && !link_snp.ready;
    end
  end

  always_comb begin
    snoop_remote = '0;
    for (int j = PRESENCE_W - 1; j >= 0; j--) begin
      if (snoop_ctx.send_mask[j]) begin
        snoop_remote = SOCKET_W'(j);
      end
    end
  end

  always_comb begin
    link_snp.valid = ctx_snoop || evict_snoop_valid;
    link_snp.data  = evict_snoop;
    if (ctx_snoop) begin
      link_snp.data.socket = holder_socket(snoop_remote, cfg.socket_id);
      link_snp.data.vc = VC_SNP;
      link_snp.data.op = (snoop_ctx.op == FSNP_INV) ? OP_W'(LSNP_INV) : OP_W'(LSNP_SHARED);
      link_snp.data.addr = snoop_ctx.addr;
      link_snp.data.src_tag = (snoop_index < CTX_W'(IN_ENTRIES)) ?
      '{space: TAG_IN, index: ENTRY_W'(snoop_index)}
      :
      '{space: TAG_SNP, index: ENTRY_W'(snoop_index - CTX_W'(IN_ENTRIES))};
      link_snp.data.dst_tag = '0;
      link_snp.data.state = '0;
      link_snp.data.poison = 1'b0;
    end
  end

  assign evict_snoop_ready = !ctx_snoop && link_snp.ready;

  // ---------------------------------------------------------------------------
  // RESPONSES FROM THE HOLDERS
  // ---------------------------------------------------------------------------
  logic             rsp_ctx_valid;
  logic [CTX_W-1:0] rsp_ctx_index;
  logic             dat_ctx_valid;
  logic [CTX_W-1:0] dat_ctx_index;
  logic             self_data_valid;
  logic [CTX_W-1:0] self_data_index;

  always_comb begin
    rsp_ctx_valid = 1'b0;
    rsp_ctx_index = '0;
    if (link_rsp_in.valid && link_rsp_tag.space == TAG_IN) begin
      rsp_ctx_valid = 1'b1;
      rsp_ctx_index = CTX_W'(link_rsp_tag.index);
    end else if (link_rsp_in.valid && link_rsp_tag.space == TAG_SNP &&
                 link_rsp_tag.index < ENTRY_W'(XSNP_ENTRIES)) begin
      rsp_ctx_valid = 1'b1;
      rsp_ctx_index = CTX_W'(IN_ENTRIES) + CTX_W'(link_rsp_tag.index);
    end
    rsp_ctx_valid = rsp_ctx_valid && ctx_q[rsp_ctx_index].state == CX_SNOOP &&
                    ctx_q[rsp_ctx_index].pending != '0 &&
                    (link_rsp_in.data.op == OP_W'(LRSP_SNP_I) ||
                     link_rsp_in.data.op == OP_W'(LRSP_SNP_S) ||
                     link_rsp_in.data.op == OP_W'(LRSP_SNP_POISON));

    dat_ctx_valid = link_dat_in.valid && link_dat_tag.space == TAG_SNP &&
                    link_dat_tag.index < ENTRY_W'(XSNP_ENTRIES);
    dat_ctx_index = CTX_W'(IN_ENTRIES) + CTX_W'(link_dat_tag.index);
    dat_ctx_valid = dat_ctx_valid && ctx_q[dat_ctx_index].state == CX_SNOOP &&
                    ctx_q[dat_ctx_index].pending != '0;

    self_data_index = CTX_W'(self_snoop_data.data.index);
    self_data_valid = self_snoop_data.valid && ctx_q[self_data_index].state == CX_SNOOP &&
                      ctx_q[self_data_index].pending != '0;
  end

  assign foreign_data_ok       = dat_ctx_valid;
  assign self_snoop_data.ready = 1'b1;

  // ---------------------------------------------------------------------------
  // ANSWERS
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t answer_ctx;
  ctx_t data_ctx;
  ctx_t report_ctx;
  ctx_t evict_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic evict_take;

  assign answer_ctx = ctx_q[answer_sel[CTX_W-1:0]];
  assign data_ctx   = ctx_q[data_sel[CTX_W-1:0]];
  assign report_ctx = ctx_q[report_sel[CTX_W-1:0]];
  assign evict_ctx  = ctx_q[evict_sel[CTX_W-1:0]];

  always_comb begin
    fab_rsp_out.valid     = answer_sel[CTX_W];
    fab_rsp_out.data.dst  = answer_ctx.home_node;
    fab_rsp_out.data.src  = NODE_BRIDGE;
    fab_rsp_out.data.tag  = answer_ctx.home_tag;
    fab_rsp_out.data.addr = answer_ctx.addr;
    if (answer_ctx.poison) begin
      fab_rsp_out.data.op = FRSP_SNP_POISON;
    end else if (!answer_ctx.force_miss && |answer_ctx.left) begin
      fab_rsp_out.data.op = FRSP_SNP_S;
    end else begin
      fab_rsp_out.data.op = FRSP_SNP_I;
    end
  end

  // context data ahead of eviction writebacks
  always_comb begin
    job_valid  = data_sel[CTX_W] || evict_job_valid;
    job_header = evict_job_header;
    job_line   = {1'b0, evict_job_index};
    job_owner  = {1'b1, CTX_W'(evict_job_index)};
    if (data_sel[CTX_W]) begin
      job_header = '0;
      job_header.op = FDAT_SNP_DATA;
      job_header.dst = data_ctx.home_node;
      job_header.src = NODE_BRIDGE;
      job_header.tag = data_ctx.home_tag;
      job_header.home_tag = data_ctx.home_tag;
      job_header.state = (|data_ctx.left) ? 2'(SNPST_S) : 2'(SNPST_I);
      job_header.addr = data_ctx.addr;
      job_owner = {1'b0, data_sel[CTX_W-1:0]};
      job_line            = data_ctx.evict_data ? {1'b0, data_ctx.evict_index} :
                            {1'b1, EVICT_INDEX_W'(data_sel[CTX_W-1:0] - CTX_W'(IN_ENTRIES))};
    end
  end

  assign evict_job_ready = !data_sel[CTX_W] && job_ready;
  assign lend_done_valid = done_valid && !done_owner[CTX_W] &&
                           ctx_q[done_owner[CTX_W-1:0]].evict_data;
  assign lend_done_index = ctx_q[done_owner[CTX_W-1:0]].evict_index;

  always_comb begin
    self_snoop_done.valid = report_sel[CTX_W];
    self_snoop_done.data.index = ENTRY_W'(report_sel[CTX_W-1:0]);
    self_snoop_done.data.pinned = report_ctx.pinned;
    self_snoop_done.data.way = report_ctx.way;
    self_snoop_done.data.presence = report_ctx.left;
    self_snoop_done.data.owner_valid      = report_ctx.entry.owner_valid && report_ctx.sent_mask == '0 &&
                                            |report_ctx.left;
    self_snoop_done.data.owner = report_ctx.entry.owner;
    self_snoop_done.data.forward_data     = report_ctx.data && !report_ctx.poison &&
                                            !report_ctx.evict_data;
    self_snoop_done.data.snoop_state = (|report_ctx.left) ? 2'(SNPST_S) : 2'(SNPST_I);
    self_snoop_done.data.home_node = report_ctx.home_node;
    self_snoop_done.data.home_tag = report_ctx.home_tag;
  end

  // a snoop waiting on an eviction borrows its dirty data
  assign evict_take = evict_sel[CTX_W] && evict_active[evict_ctx.evict_index] &&
                      evict_addr[evict_ctx.evict_index] == evict_ctx.addr &&
                      evict_lendable[evict_ctx.evict_index];
  assign take_valid = evict_take;
  assign take_index = evict_ctx.evict_index;

  // ---------------------------------------------------------------------------
  // ARBITRATION POINTERS
  // ---------------------------------------------------------------------------
  always_comb begin
    granted[PORT_FILTER]       = filter_accept;
    granted_index[PORT_FILTER] = filter_sel[CTX_W-1:0];
    granted[PORT_SNOOP]        = ctx_snoop && link_snp.ready;
    granted_index[PORT_SNOOP]  = snoop_index;
    granted[PORT_ANSWER]       = answer_sel[CTX_W] && fab_rsp_out.ready;
    granted_index[PORT_ANSWER] = answer_sel[CTX_W-1:0];
    granted[PORT_DATA]         = data_sel[CTX_W] && job_ready;
    granted_index[PORT_DATA]   = data_sel[CTX_W-1:0];
    granted[PORT_REPORT]       = report_sel[CTX_W] && self_snoop_done.ready;
    granted_index[PORT_REPORT] = report_sel[CTX_W-1:0];
    stalled                    = '0;
    stalled[PORT_SNOOP]        = ctx_snoop && !link_snp.ready;
    stalled[PORT_ANSWER]       = answer_sel[CTX_W] && !fab_rsp_out.ready;
    stalled[PORT_REPORT]       = report_sel[CTX_W] && !self_snoop_done.ready;
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (!rst_n) begin
        pointer_q[p] <= '0;
      end else if (granted[p]) begin
        pointer_q[p] <= (granted_index[p] == CTX_W'(CONTEXTS - 1)) ? '0 : granted_index[p] + 1'b1;
      end else if (stalled[p]) begin
        pointer_q[p] <= granted_index[p];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CONTEXT UPDATE
  // ---------------------------------------------------------------------------
  logic [XSNP_ENTRIES-1:0] foreign_freed;

  always_comb begin
    foreign_freed = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      logic self;
      logic [PENDING_W-1:0] pending;
      logic [CTX_W-1:0] index;
      logic finish;
      self = c < IN_ENTRIES;
      index = CTX_W'(c);
      ctx_d[c] = ctx_q[c];
      pending = ctx_q[c].pending;
      finish = 1'b0;

      unique case (ctx_q[c].state)
        CX_FREE: begin
          if (accept && accept_ctx[CTX_W-1:0] == index) begin
            ctx_d[c]            = '0;
            ctx_d[c].op         = fab_snp_in.data.op;
            ctx_d[c].addr       = fab_snp_in.data.addr;
            ctx_d[c].home_node  = fab_snp_in.data.home_node;
            ctx_d[c].home_tag   = fab_snp_in.data.home_tag;
            ctx_d[c].force_miss = !filter_ready;
            ctx_d[c].poison     = cfg.isolated;
            ctx_d[c].state      = (!filter_ready || cfg.isolated) ? CX_ANSWER : CX_FILTER;
          end
        end

        CX_FILTER: begin
          if (filter_accept && !filter_write && filter_sel[CTX_W-1:0] == index) begin
            ctx_d[c].state = CX_FILTER_WAIT;
          end
        end

        CX_RETRY: begin
          ctx_d[c].backoff = ctx_q[c].backoff - 1'b1;
          if (ctx_q[c].backoff == '0) begin
            ctx_d[c].state = CX_FILTER;
          end
        end

        CX_FILTER_WAIT: begin
          if (rsp_mine && rsp_ctx == index) begin
            ctx_d[c].pinned = filter.rsp_hit || filter.rsp_reserved;
            ctx_d[c].way    = filter.rsp_way;
            ctx_d[c].entry  = filter.rsp_hit ? filter.rsp_entry : '0;
            // An eviction of the line can still hold its dirty data after the
            // reserving line's write replaced the tag, so a miss looks for it too.
            if ((filter.rsp_evicting || !filter.rsp_hit) && rsp_evict_match &&
                !ctx_q[c].evict_done) begin
              ctx_d[c].state       = CX_EVICT_WAIT;
              ctx_d[c].evict_index = rsp_evict_index;
            end else if (self && !filter.rsp_hit && !filter.rsp_reserved) begin
              ctx_d[c].state   = CX_RETRY;
              ctx_d[c].backoff = '1;
            end else begin
              ctx_d[c].left = rsp_holders;
              if (ctx_q[c].op == FSNP_INV) begin
                ctx_d[c].send_mask = rsp_holders;
              end else if (filter.rsp_hit && filter.rsp_entry.owner_valid) begin
                ctx_d[c].send_mask = presence_t'(1) << filter.rsp_entry.owner;
              end else begin
                ctx_d[c].send_mask = '0;
              end
              if (ctx_d[c].send_mask != '0) begin
                ctx_d[c].state = CX_SNOOP;
              end else begin
                ctx_d[c].state = (!self && ctx_d[c].pinned) ? CX_WRITE : CX_ANSWER;
              end
            end
          end
        end

        CX_EVICT_WAIT: begin
          if (evict_sel[CTX_W] && evict_sel[CTX_W-1:0] == index) begin
            ctx_d[c].evict_done = 1'b1;
            ctx_d[c].evict_data = evict_take;
            ctx_d[c].left       = '0;
            if (self && !ctx_q[c].pinned) begin
              ctx_d[c].state   = CX_RETRY;
              ctx_d[c].backoff = '1;
            end else begin
              ctx_d[c].state = CX_ANSWER;
            end
          end
        end

        CX_SNOOP: begin
          if (ctx_snoop && snoop_index == index && link_snp.ready) begin
            ctx_d[c].send_mask[snoop_remote] = 1'b0;
            ctx_d[c].sent_mask[snoop_remote] = 1'b1;
            pending = pending + 1'b1;
          end
          if (rsp_ctx_valid && rsp_ctx_index == index) begin
            pending = pending - 1'b1;
            if (link_rsp_in.data.op == OP_W'(LRSP_SNP_I)) begin
              ctx_d[c].left[remote_index(link_rsp_in.data.socket, cfg.socket_id)] = 1'b0;
            end
            if (link_rsp_in.data.op == OP_W'(LRSP_SNP_POISON)) begin
              ctx_d[c].poison = 1'b1;
            end
          end
          if (dat_ctx_valid && dat_ctx_index == index) begin
            ctx_d[c].beat0 = 1'b1;
            if (link_dat_in.data.beat) begin
              pending = pending - 1'b1;
              ctx_d[c].data = 1'b1;
              if (link_dat_in.data.meta == DMETA_POISON) begin
                ctx_d[c].poison = 1'b1;
              end else if (link_dat_in.data.meta == DMETA_SNP_I) begin
                ctx_d[c].left[remote_index(link_dat_in.data.socket, cfg.socket_id)] = 1'b0;
              end
            end
          end
          if (self_data_valid && self_data_index == index) begin
            pending = pending - 1'b1;
            ctx_d[c].data = 1'b1;
            if (self_snoop_data.data.meta == DMETA_POISON) begin
              ctx_d[c].poison = 1'b1;
            end else if (self_snoop_data.data.meta == DMETA_SNP_I && ctx_q[c].op == FSNP_SHARED) begin
              ctx_d[c].left[ctx_q[c].entry.owner] = 1'b0;
            end
          end
          // Holders behind a link that went down answer poisoned. A snoop to such a
          // holder is withdrawn from the link port even while stalled.
          for (int j = 0; j < PRESENCE_W; j++) begin
            if (!socket_usable[holder_socket(
                    SOCKET_W'(j), cfg.socket_id
                )] && (ctx_q[c].send_mask[j] || (ctx_q[c].sent_mask[j] && pending != '0))) begin
              ctx_d[c].send_mask[j] = 1'b0;
              ctx_d[c].poison = 1'b1;
              pending = '0;
            end
          end
          ctx_d[c].pending = pending;
          if (ctx_d[c].send_mask == '0 && pending == '0) begin
            if (ctx_q[c].op == FSNP_INV) begin
              ctx_d[c].left = '0;
            end
            ctx_d[c].state = (!self && ctx_q[c].pinned) ? CX_WRITE : CX_ANSWER;
          end
        end

        CX_WRITE: begin
          if (filter_accept && filter_write && filter_sel[CTX_W-1:0] == index) begin
            ctx_d[c].state = CX_ANSWER;
          end
        end

        CX_ANSWER: begin
          if (ctx_q[c].evict_data || (!self && ctx_q[c].data && !ctx_q[c].poison &&
                                       !ctx_q[c].force_miss)) begin
            ctx_d[c].state = CX_ANSWER_DATA;
          end else if (self && ctx_q[c].data && !ctx_q[c].poison) begin
            ctx_d[c].state = CX_REPORT;
          end else if (answer_sel[CTX_W] && answer_sel[CTX_W-1:0] == index &&
                       fab_rsp_out.ready) begin
            ctx_d[c].state = self ? CX_REPORT : CX_FREE;
            finish = !self;
          end
        end

        CX_ANSWER_DATA: begin
          if (data_sel[CTX_W] && data_sel[CTX_W-1:0] == index && job_ready) begin
            ctx_d[c].state = CX_ANSWER_BUSY;
          end
        end

        CX_ANSWER_BUSY: begin
          if (done_valid && !done_owner[CTX_W] && done_owner[CTX_W-1:0] == index) begin
            ctx_d[c].state = self ? CX_REPORT : CX_FREE;
            finish = !self;
          end
        end

        CX_REPORT: begin
          if (report_sel[CTX_W-1:0] == index && self_snoop_done.ready) begin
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
      end else begin
        ctx_q[c] <= ctx_d[c];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SEARCH RESPONDER
  // ---------------------------------------------------------------------------
  logic       [XSNP_ENTRIES-1:0] foreign_busy;
  line_addr_t                    foreign_addr [XSNP_ENTRIES];

  for (genvar j = 0; j < XSNP_ENTRIES; j++) begin : g_foreign
    assign foreign_busy[j] = ctx_q[IN_ENTRIES+j].state != CX_FREE;
    assign foreign_addr[j] = ctx_q[IN_ENTRIES+j].addr;
  end

  sfx_export_search u_search (
      .clk                 (clk),
      .rst_n               (rst_n),
      .search              (search),
      .foreign_busy        (foreign_busy),
      .foreign_addr        (foreign_addr),
      .foreign_create      (accept && !fab_snp_in.data.self_snoop),
      .foreign_create_addr (fab_snp_in.data.addr),
      .foreign_create_index(XSNP_INDEX_W'(accept_ctx[CTX_W-1:0] - CTX_W'(IN_ENTRIES))),
      .foreign_freed       (foreign_freed),
      .evict_active        (evict_active),
      .evict_addr          (evict_addr),
      .evict_create        (evict_create),
      .evict_create_addr   (filter.rsp_victim_addr),
      .evict_create_index  (evict_free_index),
      .evict_release_valid (evict_release_valid),
      .evict_release_index (evict_release_index)
  );

  // ---------------------------------------------------------------------------
  // ERRORS
  // ---------------------------------------------------------------------------
  always_comb begin
    err        = '0;
    err.source = SRC_EXPORT;
    if (link_rsp_in.valid && !rsp_ctx_valid && !evict_rsp_ok) begin
      err.valid = 1'b1;
      err.code  = ERR_NO_ENTRY;
      err.addr  = link_rsp_in.data.addr;
    end else if (link_dat_in.valid && !dat_ctx_valid && !evict_data_ok) begin
      err.valid = 1'b1;
      err.code  = ERR_NO_ENTRY;
    end else if (self_snoop_data.valid && !self_data_valid) begin
      err.valid = 1'b1;
      err.code  = ERR_NO_ENTRY;
    end else if (fab_rsp_in.valid && !evict_go_ok && !cfg.isolated) begin
      err.valid = 1'b1;
      err.code  = ERR_NO_ENTRY;
      err.addr  = fab_rsp_in.data.addr;
    end else if (accept && fab_snp_in.data.self_snoop && !accept_self_ok) begin
      err.valid = 1'b1;
      err.code  = ERR_NO_ENTRY;
      err.addr  = fab_snp_in.data.addr;
    end
  end

endmodule
