// Export snoop engine: home-agent snoops of exported lines and back-invalidations.
module sfx_export_snoop
  import sfx_pkg::*;
  import sfx_export_pkg::*;
#(
    parameter  int SOCKETS          = 2,
    parameter  int FOREIGN_ENTRIES  = sfx_pkg::XSNP_ENTRIES,
    parameter  int EVICTION_ENTRIES = sfx_pkg::EVICT_ENTRIES,
    localparam int LINKS            = SOCKETS - 1,
    localparam int ERR_EVENTS       = 5                        // one per error condition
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
    output err_event_t err[ERR_EVENTS]
);

  localparam int CONTEXTS = IN_ENTRIES + FOREIGN_ENTRIES;
  localparam int XSNP_INDEX_W = (FOREIGN_ENTRIES > 1) ? $clog2(FOREIGN_ENTRIES) : 1;
  localparam int EVICT_INDEX_W = $clog2(EVICTION_ENTRIES);
  localparam int BANK_INDEX_W = (XSNP_INDEX_W > EVICT_INDEX_W) ? XSNP_INDEX_W : EVICT_INDEX_W;
  localparam int LINE_INDEX_W = BANK_INDEX_W + 1;  // {foreign, index} in the data buffer

  // The filter has a pin slot per foreign snoop entry, the eviction pointers
  // wrap at a power of two and the data buffer (two beats per line, a line
  // per entry of either pool) must be 64 or 128 rows, the RAM macro depths.
  if (FOREIGN_ENTRIES < 1 || FOREIGN_ENTRIES > PIN_SLOTS - PIN_XSNP_BASE ||
      EVICTION_ENTRIES < 2 || EVICTION_ENTRIES != 2 ** EVICT_INDEX_W ||
      !(LINE_INDEX_W inside {5, 6})) begin : g_bad_size
    $error(
        "sfx_export_snoop: unsupported sizes FOREIGN_ENTRIES %0d, EVICTION_ENTRIES %0d",
        FOREIGN_ENTRIES,
        EVICTION_ENTRIES
    );
  end

  ctx_t ctx_q[CONTEXTS];
  ctx_t ctx_d[CONTEXTS];

  // the parts below see the contexts and their own side of each port
  sfx_export_ctx_if #(.CONTEXTS(CONTEXTS)) ctx_view ();
  sfx_export_filter_side_if #(.EVICTION_ENTRIES(EVICTION_ENTRIES)) filter_side ();
  sfx_export_link_side_if link_side ();
  sfx_export_answer_side_if #(
      .EVICTION_ENTRIES(EVICTION_ENTRIES),
      .LINE_INDEX_W(LINE_INDEX_W)
  ) answer_side ();

  assign ctx_view.ctx = ctx_q;

  function automatic ctx_sel_t lowest(logic [CONTEXTS-1:0] vec);
    ctx_sel_t result;
    result = '0;
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      if (vec[c]) begin
        result = {1'b1, CTX_W'(c)};
      end
    end
    return result;
  endfunction

  // The ports rotate among the contexts, so that no snoop waits forever.
  function automatic ctx_sel_t rotate(logic [CONTEXTS-1:0] vec, logic [CTX_W-1:0] pointer);
    logic [CONTEXTS-1:0] upper;
    upper = vec & ~((CONTEXTS'(1) << pointer) - 1'b1);
    return (|upper) ? lowest(upper) : lowest(vec);
  endfunction

  function automatic logic [CONTEXTS-1:0] decode(logic valid, logic [CTX_W-1:0] index);
    return valid ? CONTEXTS'(1) << index : '0;
  endfunction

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

  // holders behind a link that went down
  presence_t remote_down;

  always_comb begin
    for (int j = 0; j < PRESENCE_W; j++) begin
      remote_down[j] = !socket_usable[holder_socket(SOCKET_W'(j), cfg.socket_id)];
    end
  end

  // ---------------------------------------------------------------------------
  // EVICTIONS AND DATA
  // ---------------------------------------------------------------------------
  logic                              evict_create;
  // the free flag is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              evict_free_found;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [   EVICT_INDEX_W-1:0] evict_free_index;
  logic       [EVICTION_ENTRIES-1:0] evict_free_vec;
  logic       [EVICTION_ENTRIES-1:0] evict_active;
  line_addr_t                        evict_addr                      [EVICTION_ENTRIES];
  logic       [EVICTION_ENTRIES-1:0] evict_answered;
  logic       [EVICTION_ENTRIES-1:0] evict_lendable;
  logic       [EVICTION_ENTRIES-1:0] evict_lent;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [EVICTION_ENTRIES-1:0] evict_snooping;
  presence_t                         evict_owed                      [EVICTION_ENTRIES];
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              take_valid;
  logic       [   EVICT_INDEX_W-1:0] take_index;
  logic                              lend_done_valid;
  logic       [   EVICT_INDEX_W-1:0] lend_done_index;
  logic                              evict_snoop_valid;
  logic                              evict_snoop_ready;
  link_msg_t                         evict_snoop;
  logic                              evict_rsp_valid;
  logic                              evict_rsp_ok;
  logic                              evict_data_valid;
  logic                              evict_data_ok;
  logic                              evict_go_ok;
  logic                              evict_job_valid;
  logic                              evict_job_ready;
  logic       [   EVICT_INDEX_W-1:0] evict_job_index;
  fab_dat_t                          evict_job_header;
  logic                              evict_job_done;
  logic                              evict_release_valid;
  logic       [   EVICT_INDEX_W-1:0] evict_release_index;

  logic                              job_valid;
  logic                              job_ready;
  logic       [    LINE_INDEX_W-1:0] job_line;
  logic       [             CTX_W:0] job_owner;  // {eviction, index}
  fab_dat_t                          job_header;
  logic                              done_valid;
  logic       [             CTX_W:0] done_owner;

  tag_t                              link_dat_tag;

  assign fab_rsp_in.ready = 1'b1;
  assign link_dat_tag     = link_dat_in.data.tag;
  assign evict_rsp_valid  = link_rsp_in.valid && link_rsp_in.data.dst_tag.space == TAG_EVICT;
  assign evict_data_valid = link_dat_in.valid && link_dat_tag.space == TAG_EVICT;

  sfx_export_evict #(
      .SOCKETS         (SOCKETS),
      .EVICTION_ENTRIES(EVICTION_ENTRIES)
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
      .lent           (evict_lent),
      .snooping       (evict_snooping),
      .owed           (evict_owed),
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

  assign foreign_data_ok = link_side.dat_valid;
  assign buffer_write = evict_data_ok || foreign_data_ok;
  assign buffer_line = {link_dat_tag.space == TAG_SNP, link_dat_tag.index[BANK_INDEX_W-1:0]};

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
  logic [EVICTION_ENTRIES-1:0] evict_released;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CONTEXTS-1:0] ctx_busy;
  logic [CONTEXTS-1:0] ctx_pinned;
  logic [CONTEXTS-1:0] ctx_evict_wait;
  line_addr_t ctx_addr[CONTEXTS];
  logic [EVICT_INDEX_W-1:0] ctx_evict_index[CONTEXTS];
  logic [CONTEXTS-1:0] ctx_snooping;
  presence_t ctx_owed[CONTEXTS];
  presence_t ctx_sent[CONTEXTS];
  presence_t ctx_send[CONTEXTS];
  /* verilator lint_on UNUSEDSIGNAL */

  // An eviction entry keeps its line until it is free again, so a waiter needs
  // no address compare. Once its eviction has answered or freed, a waiter
  // stays ready until it is served, even if the entry is taken again.
  assign evict_released = ~evict_active | evict_answered;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      is_free[c] = ctx_q[c].state == CX_FREE;
      ctx_busy[c] = ctx_q[c].state != CX_FREE;
      // a foreign snoop's pin ends with its filter write, before its answer
      ctx_pinned[c] = ctx_q[c].pinned &&
                      (c < IN_ENTRIES || !(ctx_q[c].state inside {CX_ANSWER, CX_ANSWER_DATA,
                                                                   CX_ANSWER_BUSY}));
      ctx_evict_wait[c] = ctx_q[c].state == CX_EVICT_WAIT;
      ctx_addr[c] = ctx_q[c].addr;
      ctx_evict_index[c] = ctx_q[c].evict_index[EVICT_INDEX_W-1:0];
      ctx_snooping[c] = ctx_q[c].state == CX_SNOOP;
      ctx_owed[c] = ctx_q[c].owed;
      ctx_sent[c] = ctx_q[c].sent_mask;
      ctx_send[c] = ctx_q[c].send_mask;
      want_lookup[c] = ctx_q[c].state == CX_FILTER;
      want_write[c] = ctx_q[c].state == CX_WRITE;
      want_snoop[c] = ctx_q[c].state == CX_SNOOP && |ctx_q[c].send_mask;
      want_answer[c] = ctx_q[c].state == CX_ANSWER && !(ctx_q[c].evict_data) &&
                       !(ctx_q[c].data && !ctx_q[c].poison && !ctx_q[c].force_miss);
      want_data[c] = ctx_q[c].state == CX_ANSWER_DATA;
      want_report[c] = ctx_q[c].state == CX_REPORT;
      want_evict[c] = ctx_q[c].state == CX_EVICT_WAIT &&
                      (ctx_q[c].evict_seen || evict_released[ctx_evict_index[c]]);
    end
  end

  logic [CONTEXTS-1:0] filter_held;
  ctx_sel_t answer_sel;
  ctx_sel_t data_sel;
  ctx_sel_t report_sel;
  ctx_sel_t evict_pick;
  ctx_sel_t evict_sel;  // served this cycle, picked in the last one
  ctx_sel_t foreign_free_sel;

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

  // the context of the request held at the filter port is left out
  assign filter_held = decode(filter_side.sel[CTX_W], filter_side.sel[CTX_W-1:0]);
  assign filter_side.lookup_sel = rotate(want_lookup & ~filter_held, pointer_q[PORT_FILTER]);
  assign filter_side.write_sel = rotate(want_write & ~filter_held, pointer_q[PORT_FILTER]);
  assign link_side.snoop_sel = rotate(want_snoop, pointer_q[PORT_SNOOP]);
  assign answer_sel = rotate(want_answer, pointer_q[PORT_ANSWER]);
  assign data_sel = rotate(want_data, pointer_q[PORT_DATA]);
  assign report_sel = rotate(want_report, pointer_q[PORT_REPORT]);
  assign evict_pick = lowest(want_evict & ~decode(evict_sel[CTX_W], evict_sel[CTX_W-1:0]));
  assign foreign_free_sel = lowest(is_free & {{FOREIGN_ENTRIES{1'b1}}, {IN_ENTRIES{1'b0}}});

  // A waiter is picked one cycle before it is served, which keeps the pick
  // out of the eviction take and the context update. It stays in its waiting
  // state until served, so the next pick leaves it out.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evict_sel <= '0;
    end else begin
      evict_sel <= evict_pick;
    end
  end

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
  // PORTS
  // ---------------------------------------------------------------------------
  // filter port
  logic                          filter_accept;
  logic                          filter_write;
  logic                          filter_lookup;
  logic      [        CTX_W-1:0] filter_sel;
  logic                          rsp_mine;
  logic      [        CTX_W-1:0] rsp_ctx;
  presence_t                     rsp_holders;
  logic                          rsp_evict_match;
  logic      [EVICT_INDEX_W-1:0] rsp_evict_index;

  assign filter_side.evict_free   = evict_free_vec;
  assign filter_side.evict_active = evict_active;
  assign filter_side.evict_lent   = evict_lent;
  assign filter_side.evict_addr   = evict_addr;
  assign filter_accept            = filter_side.accept;
  assign filter_write             = filter_side.write;
  assign filter_lookup            = filter_side.lookup;
  assign filter_sel               = filter_side.sel[CTX_W-1:0];
  assign rsp_mine                 = filter_side.rsp_mine;
  assign rsp_ctx                  = filter_side.rsp_ctx;
  assign rsp_holders              = filter_side.rsp_holders;
  assign rsp_evict_match          = filter_side.rsp_evict_match;
  assign rsp_evict_index          = filter_side.rsp_evict_index;
  assign evict_create             = filter_side.evict_create;

  sfx_export_filter_port #(
      .FOREIGN_ENTRIES (FOREIGN_ENTRIES),
      .EVICTION_ENTRIES(EVICTION_ENTRIES)
  ) u_filter_port (
      .clk   (clk),
      .rst_n (rst_n),
      .ctx   (ctx_view.reader),
      .side  (filter_side.port),
      .filter(filter)
  );

  // link port
  logic                ctx_snoop;
  logic [   CTX_W-1:0] snoop_index;
  logic [SOCKET_W-1:0] snoop_remote;
  logic                rsp_ctx_valid;
  logic [   CTX_W-1:0] rsp_ctx_index;
  logic                dat_ctx_valid;
  logic [   CTX_W-1:0] dat_ctx_index;
  logic                self_data_valid;
  logic [   CTX_W-1:0] self_data_index;

  assign link_side.evict_snoop_valid = evict_snoop_valid;
  assign link_side.evict_snoop       = evict_snoop;
  assign evict_snoop_ready           = link_side.evict_snoop_ready;
  assign ctx_snoop                   = link_side.snoop_valid;
  assign snoop_index                 = link_side.snoop_index;
  assign snoop_remote                = link_side.snoop_remote;
  assign rsp_ctx_valid               = link_side.rsp_valid;
  assign rsp_ctx_index               = link_side.rsp_index;
  assign dat_ctx_valid               = link_side.dat_valid;
  assign dat_ctx_index               = link_side.dat_index;
  assign self_data_valid             = link_side.self_data_valid;
  assign self_data_index             = link_side.self_data_index;

  sfx_export_link_port #(
      .SOCKETS        (SOCKETS),
      .FOREIGN_ENTRIES(FOREIGN_ENTRIES)
  ) u_link_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .socket_id      (cfg.socket_id),
      .ctx            (ctx_view.reader),
      .side           (link_side.port),
      .link_snp       (link_snp),
      .link_rsp_in    (link_rsp_in),
      .link_dat_in    (link_dat_in),
      .self_snoop_data(self_snoop_data)
  );

  // answer port
  logic evict_take;

  assign answer_side.answer_sel       = answer_sel;
  assign answer_side.data_sel         = data_sel;
  assign answer_side.report_sel       = report_sel;
  assign answer_side.evict_sel        = evict_sel;
  assign answer_side.evict_job_valid  = evict_job_valid;
  assign answer_side.evict_job_index  = evict_job_index;
  assign answer_side.evict_job_header = evict_job_header;
  assign answer_side.evict_active     = evict_active;
  assign answer_side.evict_lendable   = evict_lendable;
  assign answer_side.evict_addr       = evict_addr;
  assign answer_side.job_ready        = job_ready;
  assign answer_side.done_valid       = done_valid;
  assign answer_side.done_owner       = done_owner;
  assign evict_take                   = answer_side.evict_take;
  assign evict_job_ready              = answer_side.evict_job_ready;
  assign lend_done_valid              = answer_side.lend_done_valid;
  assign lend_done_index              = answer_side.lend_done_index;
  assign job_valid                    = answer_side.job_valid;
  assign job_line                     = answer_side.job_line;
  assign job_owner                    = answer_side.job_owner;
  assign job_header                   = answer_side.job_header;
  assign take_valid                   = evict_take;
  assign take_index                   = ctx_evict_index[evict_sel[CTX_W-1:0]];

  sfx_export_answer #(
      .EVICTION_ENTRIES(EVICTION_ENTRIES),
      .LINE_INDEX_W(LINE_INDEX_W)
  ) u_answer (
      .ctx            (ctx_view.reader),
      .side           (answer_side.port),
      .fab_rsp_out    (fab_rsp_out),
      .self_snoop_done(self_snoop_done)
  );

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

  assign accept_hit    = decode(accept, accept_ctx[CTX_W-1:0]);
  assign lookup_hit    = decode(filter_accept && !filter_write, filter_sel);
  assign write_hit     = decode(filter_accept && filter_write, filter_sel);
  assign rsp_hit       = decode(rsp_mine, rsp_ctx);
  assign evict_hit     = decode(evict_sel[CTX_W], evict_sel[CTX_W-1:0]);
  assign snoop_hit     = decode(ctx_snoop && link_snp.ready, snoop_index);
  assign link_rsp_hit  = decode(rsp_ctx_valid, rsp_ctx_index);
  assign link_dat_hit  = decode(dat_ctx_valid, dat_ctx_index);
  assign self_data_hit = decode(self_data_valid, self_data_index);
  assign answer_hit    = decode(granted[PORT_ANSWER], answer_sel[CTX_W-1:0]);
  assign data_hit      = decode(granted[PORT_DATA], data_sel[CTX_W-1:0]);
  assign done_hit      = decode(done_valid && !done_owner[CTX_W], done_owner[CTX_W-1:0]);
  assign report_hit    = decode(granted[PORT_REPORT], report_sel[CTX_W-1:0]);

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
    rsp_new.pinned      = filter.rsp_hit || filter.rsp_reserved;
    rsp_new.way         = filter.rsp_way;
    rsp_new.owner_valid = filter.rsp_hit && filter.rsp_entry.owner_valid;
    rsp_new.owner       = filter.rsp_hit ? filter.rsp_entry.owner : '0;
    // The eviction already invalidated every holder, so the lookup after
    // the answer only keeps a way for the line. An eviction of the line
    // can still hold its dirty data after the reserving line's write
    // replaced the tag, so a miss looks for it too.
    if (rsp_old.lookup_after) begin
      rsp_new.state   = (filter.rsp_hit || filter.rsp_reserved) ? CX_REPORT : CX_RETRY;
      rsp_new.backoff = '1;
    end else if ((filter.rsp_evicting || !filter.rsp_hit) && rsp_evict_match &&
                 !rsp_old.evict_done) begin
      rsp_new.state       = CX_EVICT_WAIT;
      rsp_new.evict_index = ENTRY_W'(rsp_evict_index);
    end else if (rsp_self && !filter.rsp_hit && !filter.rsp_reserved) begin
      rsp_new.state   = CX_RETRY;
      rsp_new.backoff = '1;
    end else begin
      // A socket behind a lost link counts as holding nothing, so a lookup
      // after the loss neither snoops it nor keeps it in the entry.
      rsp_new.left = rsp_holders & ~remote_down;
      if (rsp_old.op == FSNP_INV) begin
        rsp_new.send_mask = rsp_holders & ~remote_down;
      end else if (filter.rsp_hit && filter.rsp_entry.owner_valid) begin
        rsp_new.send_mask = (presence_t'(1) << filter.rsp_entry.owner) & ~remote_down;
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

    rsp_poison = link_rsp_in.data.op == OP_W'(LRSP_SNP_POISON);
    rsp_from = presence_t'(1) << remote_index(link_rsp_in.data.socket, cfg.socket_id);
    rsp_clear = (link_rsp_in.data.op == OP_W'(LRSP_SNP_I)) ? rsp_from : '0;

    dat_last = link_dat_in.data.beat;
    dat_poison = link_dat_in.data.meta == DMETA_POISON;
    dat_from = presence_t'(1) << remote_index(link_dat_in.data.socket, cfg.socket_id);
    dat_clear = (link_dat_in.data.meta == DMETA_SNP_I) ? dat_from : '0;

    self_poison = self_snoop_data.data.meta == DMETA_POISON;
    self_from = presence_t'(1) << remote_index(self_snoop_data.data.socket, cfg.socket_id);
    self_clear = '0;
    if (self_snoop_data.data.meta == DMETA_SNP_I && ctx_q[self_data_index].op == FSNP_SHARED) begin
      self_clear[ctx_q[self_data_index].owner] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // CONTEXT UPDATE
  // ---------------------------------------------------------------------------
  logic [FOREIGN_ENTRIES-1:0] foreign_freed;
  logic [       CONTEXTS-1:0] accept_load;  // snoop fields of a new snoop
  logic [       CONTEXTS-1:0] rsp_load;  // hit entry fields of a filter response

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
            ctx_d[c].poison       = cfg.isolated;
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
            ctx_d[c].state        = (!filter_ready || cfg.isolated) ? CX_ANSWER : CX_FILTER;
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
          // holder is withdrawn from the link port even while stalled.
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
          ctx_q[c].op          <= fab_snp_in.data.op;
          ctx_q[c].addr        <= fab_snp_in.data.addr;
          ctx_q[c].home_node   <= fab_snp_in.data.home_node;
          ctx_q[c].home_tag    <= fab_snp_in.data.home_tag;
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

  // ---------------------------------------------------------------------------
  // SEARCH RESPONDER
  // ---------------------------------------------------------------------------
  logic       [FOREIGN_ENTRIES-1:0] foreign_busy;
  line_addr_t                       foreign_addr [FOREIGN_ENTRIES];

  for (genvar j = 0; j < FOREIGN_ENTRIES; j++) begin : g_foreign
    assign foreign_busy[j] = ctx_q[IN_ENTRIES+j].state != CX_FREE;
    assign foreign_addr[j] = ctx_q[IN_ENTRIES+j].addr;
  end

  sfx_export_search #(
      .FOREIGN_ENTRIES (FOREIGN_ENTRIES),
      .EVICTION_ENTRIES(EVICTION_ENTRIES)
  ) u_search (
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
    for (int e = 0; e < ERR_EVENTS; e++) begin
      err[e]        = '0;
      err[e].code   = ERR_NO_ENTRY;
      err[e].source = SRC_EXPORT;
    end

    // unmatched link response
    err[0].valid = link_rsp_in.valid && !rsp_ctx_valid && !evict_rsp_ok;
    err[0].addr  = link_rsp_in.data.addr;

    // unmatched link data
    err[1].valid = link_dat_in.valid && !dat_ctx_valid && !evict_data_ok;

    // unmatched self-snoop data
    err[2].valid = self_snoop_data.valid && !self_data_valid;

    // unmatched fabric response
    err[3].valid = fab_rsp_in.valid && !evict_go_ok && !cfg.isolated;
    err[3].addr  = fab_rsp_in.data.addr;

    // self-snoop with no matching entry
    err[4].valid = accept && fab_snp_in.data.self_snoop && !accept_self_ok;
    err[4].addr  = fab_snp_in.data.addr;
  end

endmodule
