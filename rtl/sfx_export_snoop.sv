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
    output logic [MAX_SOCKETS-1:0] answer_owed,  // a snoop or eviction waits on the socket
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

  // the parts below see the contexts and their own side of each port
  sfx_export_ctx_if #(.CONTEXTS(CONTEXTS)) ctx_view ();
  sfx_export_filter_side_if #(.EVICTION_ENTRIES(EVICTION_ENTRIES)) filter_side ();
  sfx_export_link_side_if link_side ();
  sfx_export_answer_side_if #(
      .EVICTION_ENTRIES(EVICTION_ENTRIES),
      .LINE_INDEX_W(LINE_INDEX_W)
  ) answer_side ();

  assign ctx_view.ctx = ctx_q;

  // ---------------------------------------------------------------------------
  // SOCKETS
  // ---------------------------------------------------------------------------
  logic [MAX_SOCKETS-1:0] socket_usable;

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
  // LINK DATA INPUT
  // ---------------------------------------------------------------------------
  // Holder data is registered on entry, which keeps the link input out of the
  // eviction entries, the data buffer and the error strobes.
  sfx_stream_if #(
      .T(link_dat_t)
  ) link_dat_q (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign link_dat_in.ready = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_dat_q.valid <= 1'b0;
    end else begin
      link_dat_q.valid <= link_dat_in.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (link_dat_in.valid) begin
      link_dat_q.data <= link_dat_in.data;
    end
  end

  // ---------------------------------------------------------------------------
  // EVICTIONS AND DATA
  // ---------------------------------------------------------------------------
  logic                              evict_create;
  logic       [   EVICT_INDEX_W-1:0] evict_free_index;
  // the free and owing flags are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              evict_free_found;
  logic       [EVICTION_ENTRIES-1:0] evict_free_vec;
  logic       [EVICTION_ENTRIES-1:0] evict_owing;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [EVICTION_ENTRIES-1:0] evict_free_clear;
  logic       [EVICTION_ENTRIES-1:0] evict_free_owing;
  line_addr_t                        evict_owed_line                 [EVICTION_ENTRIES];
  logic       [EVICTION_ENTRIES-1:0] evict_active;
  line_addr_t                        evict_addr                      [EVICTION_ENTRIES];
  logic       [EVICTION_ENTRIES-1:0] evict_answered;
  logic       [EVICTION_ENTRIES-1:0] evict_lendable;
  logic       [EVICTION_ENTRIES-1:0] evict_lent;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [EVICTION_ENTRIES-1:0] evict_snooping;
  /* verilator lint_on UNUSEDSIGNAL */
  presence_t                         evict_owed                      [EVICTION_ENTRIES];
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
  assign link_dat_tag     = link_dat_q.data.tag;
  assign evict_rsp_valid  = link_rsp_in.valid && link_rsp_in.data.dst_tag.space == TAG_EVICT;
  assign evict_data_valid = link_dat_q.valid && link_dat_tag.space == TAG_EVICT;

  sfx_export_evict #(
      .SOCKETS         (SOCKETS),
      .EVICTION_ENTRIES(EVICTION_ENTRIES)
  ) u_evict (
      .clk            (clk),
      .rst_n          (rst_n),
      .socket_id      (cfg.socket_id),
      .socket_usable  (socket_usable),
      .create_valid   (evict_create),
      .create_addr    (filter_side.victim_addr),
      .create_entry   (filter_side.victim_entry),
      .create_reserved(filter_side.create_reserved),
      .reserved_index (filter_side.create_reserved_index),
      .free_found     (evict_free_found),
      .free_index     (evict_free_index),
      .free_vec       (evict_free_vec),
      .reserved       (filter_side.evict_reserved),
      .free_clear     (evict_free_clear),
      .free_owing     (evict_free_owing),
      .owing          (evict_owing),
      .owed_line      (evict_owed_line),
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
      .data           (link_dat_q.data),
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
      .write_beat (link_dat_q.data.beat),
      .write_data (link_dat_q.data.data),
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
  // PICKS
  // ---------------------------------------------------------------------------
  logic     [CONTEXTS-1:0] want_evict;
  ctx_sel_t                answer_sel;  // offered this cycle
  ctx_sel_t                data_sel;
  ctx_sel_t                report_sel;  // offered this cycle
  ctx_sel_t                evict_sel;  // served this cycle, picked in the last one
  ctx_sel_t                foreign_free_sel;
  logic                    answer_grant;
  logic                    data_grant;
  logic                    report_grant;

  assign answer_sel = answer_side.answer_sel;
  assign report_sel = answer_side.report_sel;

  sfx_export_picks #(
      .FOREIGN_ENTRIES (FOREIGN_ENTRIES),
      .EVICTION_ENTRIES(EVICTION_ENTRIES)
  ) u_picks (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctx             (ctx_view.reader),
      .evict_active    (evict_active),
      .evict_answered  (evict_answered),
      .filter_held     (filter_side.sel),
      .filter_grant    (filter_side.accept),
      .filter_index    (filter_side.sel[CTX_W-1:0]),
      .lookup_sel      (filter_side.lookup_sel),
      .write_sel       (filter_side.write_sel),
      .snoop_grant     (link_side.snoop_valid),
      .snoop_index     (link_side.snoop_index),
      .snoop_sel       (link_side.snoop_sel),
      .answer_sel      (answer_sel),
      .answer_ready    (fab_rsp_out.ready),
      .answer_pick     (answer_side.answer_pick),
      .answer_grant    (answer_grant),
      .data_ready      (job_ready),
      .data_sel        (data_sel),
      .data_grant      (data_grant),
      .report_sel      (report_sel),
      .report_ready    (self_snoop_done.ready),
      .report_pick     (answer_side.report_pick),
      .report_grant    (report_grant),
      .want_evict      (want_evict),
      .evict_sel       (evict_sel),
      .foreign_free_sel(foreign_free_sel)
  );

  // ---------------------------------------------------------------------------
  // CHECKER VIEWS
  // ---------------------------------------------------------------------------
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

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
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
  logic           accept_fresh;  // goes to the filter port at once

  assign accept_self_ok = fab_snp_in.data.req_txn.space == TAG_IN &&
                          ctx_q[CTX_W'(fab_snp_in.data.req_txn.index)].state == CX_FREE;
  assign fab_snp_in.ready = rst_n && (fab_snp_in.data.self_snoop ? 1'b1 : foreign_free_sel[CTX_W]);
  assign accept = fab_snp_in.valid && fab_snp_in.ready;
  assign accept_fresh = accept && filter_ready && !cfg.isolated &&
                        (!fab_snp_in.data.self_snoop || accept_self_ok);
  assign accept_ctx = fab_snp_in.data.self_snoop ? {1'b1, CTX_W'(fab_snp_in.data.req_txn.index)} :
                      foreign_free_sel;

  // ---------------------------------------------------------------------------
  // PORTS
  // ---------------------------------------------------------------------------
  // filter port
  assign filter_side.fresh_sel = {accept_fresh, accept_ctx[CTX_W-1:0]};
  assign filter_side.fresh_addr = fab_snp_in.data.addr;
  assign filter_side.evict_free_clear = evict_free_clear;
  assign filter_side.evict_free_owing = evict_free_owing;
  assign filter_side.evict_owed_line = evict_owed_line;
  assign filter_side.evict_active = evict_active;
  assign filter_side.evict_lent = evict_lent;
  assign filter_side.evict_addr = evict_addr;
  assign evict_create = filter_side.evict_create;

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
  assign link_side.evict_snoop_valid = evict_snoop_valid;
  assign link_side.evict_snoop       = evict_snoop;
  assign evict_snoop_ready           = link_side.evict_snoop_ready;

  sfx_export_link_port #(
      .SOCKETS        (SOCKETS),
      .FOREIGN_ENTRIES(FOREIGN_ENTRIES)
  ) u_link_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .socket_id      (cfg.socket_id),
      .socket_usable  (socket_usable),
      .ctx            (ctx_view.reader),
      .side           (link_side.port),
      .link_snp       (link_snp),
      .link_rsp_in    (link_rsp_in),
      .link_dat_in    (link_dat_q),
      .self_snoop_data(self_snoop_data)
  );

  // answer port
  logic evict_take;

  assign answer_side.data_sel         = data_sel;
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
  assign take_index                   = ctx_q[evict_sel[CTX_W-1:0]].evict_index[EVICT_INDEX_W-1:0];

  sfx_export_answer #(
      .EVICTION_ENTRIES(EVICTION_ENTRIES),
      .LINE_INDEX_W(LINE_INDEX_W)
  ) u_answer (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctx            (ctx_view.reader),
      .side           (answer_side.port),
      .fab_rsp_out    (fab_rsp_out),
      .self_snoop_done(self_snoop_done)
  );

  // ---------------------------------------------------------------------------
  // CONTEXTS
  // ---------------------------------------------------------------------------
  logic [FOREIGN_ENTRIES-1:0] foreign_freed;

  sfx_export_contexts #(
      .SOCKETS        (SOCKETS),
      .FOREIGN_ENTRIES(FOREIGN_ENTRIES),
      .EVICT_INDEX_W  (EVICT_INDEX_W)
  ) u_contexts (
      .clk            (clk),
      .rst_n          (rst_n),
      .socket_id      (cfg.socket_id),
      .isolated       (cfg.isolated),
      .filter_ready   (filter_ready),
      .remote_down    (remote_down),
      .want_evict     (want_evict),
      .accept_valid   (accept),
      .accept_index   (accept_ctx[CTX_W-1:0]),
      .accept_snoop   (fab_snp_in.data),
      .filter_grant   (filter_side.accept),
      .filter_write   (filter_side.write),
      .filter_lookup  (filter_side.lookup),
      .filter_index   (filter_side.sel[CTX_W-1:0]),
      .rsp_mine       (filter_side.rsp_mine),
      .rsp_ctx        (filter_side.rsp_ctx),
      .rsp_holders    (filter_side.rsp_holders),
      .rsp_evict_match(filter_side.rsp_evict_match),
      .rsp_evict_index(filter_side.rsp_evict_index),
      .filter_hit     (filter_side.rsp_hit),
      .filter_reserved(filter_side.rsp_reserved),
      .filter_evicting(filter_side.rsp_evicting),
      .filter_way     (filter_side.rsp_way),
      .filter_entry   (filter_side.rsp_entry),
      .evict_sel      (evict_sel),
      .evict_take     (evict_take),
      .snoop_grant    (link_side.snoop_valid),
      .snoop_index    (link_side.snoop_index),
      .snoop_remote   (link_side.snoop_remote),
      .link_rsp_valid (link_side.rsp_valid),
      .link_rsp_index (link_side.rsp_index),
      .link_rsp       (link_rsp_in.data),
      .link_dat_valid (link_side.dat_valid),
      .link_dat_index (link_side.dat_index),
      .link_dat       (link_dat_q.data),
      .self_data_valid(link_side.self_data_valid),
      .self_data_index(link_side.self_data_index),
      .self_data      (self_snoop_data.data),
      .answer_grant   (answer_grant),
      .answer_index   (answer_sel[CTX_W-1:0]),
      .data_grant     (data_grant),
      .data_index     (data_sel[CTX_W-1:0]),
      .done_valid     (done_valid && !done_owner[CTX_W]),
      .done_index     (done_owner[CTX_W-1:0]),
      .report_grant   (report_grant),
      .report_index   (report_sel[CTX_W-1:0]),
      .ctx_q          (ctx_q),
      .foreign_freed  (foreign_freed)
  );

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
      .evict_create_addr   (filter_side.victim_addr),
      .evict_create_index  (evict_free_index),
      .evict_release_valid (evict_release_valid),
      .evict_release_index (evict_release_index)
  );

  // ---------------------------------------------------------------------------
  // ANSWERS OWED BY SOCKET
  // ---------------------------------------------------------------------------
  // The power manager holds the link to a holder while one of its answers is
  // owed. The holder returns the snoop's credit when its entry frees, and the
  // return can cross the link ahead of an answer still queued for an RSP or
  // DAT credit, so the link's own credit check does not cover the wait.
  presence_t owed_any;
  logic [MAX_SOCKETS-1:0] answer_owed_next;

  always_comb begin
    owed_any = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      owed_any = owed_any | ctx_q[c].owed;
    end
    for (int v = 0; v < EVICTION_ENTRIES; v++) begin
      owed_any = owed_any | evict_owed[v];
    end
  end

  always_comb begin
    answer_owed_next = '0;
    for (int j = 0; j < LINKS; j++) begin
      answer_owed_next[holder_socket(SOCKET_W'(j), cfg.socket_id)] = owed_any[j];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_owed <= '0;
    end else begin
      answer_owed <= answer_owed_next;
    end
  end

  // ---------------------------------------------------------------------------
  // ERRORS
  // ---------------------------------------------------------------------------
  err_event_t err_d[ERR_EVENTS];

  always_comb begin
    for (int e = 0; e < ERR_EVENTS; e++) begin
      err_d[e]        = '0;
      err_d[e].code   = ERR_NO_ENTRY;
      err_d[e].source = SRC_EXPORT;
    end

    // unmatched link response
    err_d[0].valid = link_rsp_in.valid && !link_side.rsp_valid && !evict_rsp_ok;
    err_d[0].addr  = link_rsp_in.data.addr;

    // unmatched link data
    err_d[1].valid = link_dat_q.valid && !link_side.dat_valid && !evict_data_ok;

    // unmatched self-snoop data
    err_d[2].valid = self_snoop_data.valid && !link_side.self_data_valid;

    // unmatched fabric response
    err_d[3].valid = fab_rsp_in.valid && !evict_go_ok && !cfg.isolated;
    err_d[3].addr  = fab_rsp_in.data.addr;

    // self-snoop with no matching entry
    err_d[4].valid = accept && fab_snp_in.data.self_snoop && !accept_self_ok;
    err_d[4].addr  = fab_snp_in.data.addr;
  end

  // Each strobe leaves the unit from a flop, and the configuration block
  // counts it a cycle later. Only the valid bit is reset, so the constant
  // code and source fields need no flop.
  always_ff @(posedge clk) begin
    for (int e = 0; e < ERR_EVENTS; e++) begin
      if (!rst_n) begin
        err[e].valid <= 1'b0;
      end else begin
        err[e].valid <= err_d[e].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < ERR_EVENTS; e++) begin
      err[e].code   <= err_d[e].code;
      err[e].source <= err_d[e].source;
      err[e].addr   <= err_d[e].addr;
    end
  end

endmodule
