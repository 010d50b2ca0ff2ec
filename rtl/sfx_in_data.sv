// Inbound data buffers, the fabric write queue and the two send engines.
module sfx_in_data
  import sfx_pkg::*;
  import sfx_in_pkg::*;
#(
    parameter int ENTRIES = IN_ENTRIES,
    parameter int SNOOP_ENTRIES = RSNP_ENTRIES
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [MAX_SOCKETS-1:0] socket_usable,

    // WRITES
           sfx_stream_if.dst link_dat_in,
    output logic             link_write_valid,  // link flit seen this cycle
    output link_dat_t        link_write,
    input  logic             link_write_ok,     // the flit has a waiting entry
           sfx_stream_if.dst fab_dat_in,
    output logic             fab_write_valid,   // head of the fabric queue
    output fab_dat_t         fab_write,
    input  logic             fab_write_ok,
    output logic             fab_write_pop,     // head consumed this cycle
    input  logic             fab_write_hold,    // unmatched head waits for the CompAck sink

    // LINK SEND ENGINE
    input  logic                              link_job_valid,
    output logic                              link_job_ready,
    input  in_link_job_t                      link_job,
    output logic                              link_done_valid,
    output logic                              link_done_pending,
    output in_buffer_e                        link_done_buffer,
    output logic             [IN_INDEX_W-1:0] link_done_index,
           sfx_stream_if.src                  link_dat,

    // FABRIC SEND ENGINE
    input  logic                              fab_job_valid,
    output logic                              fab_job_ready,
    input  in_fab_job_t                       fab_job,
    output logic                              fab_done_valid,
    output logic                              fab_done_pending,
    output logic             [IN_INDEX_W-1:0] fab_done_index,
           sfx_stream_if.src                  fab_dat_out
);

  localparam int REQ_ROWS = ENTRIES * BEATS_PER_LINE;
  localparam int SNP_ROWS = SNOOP_ENTRIES * BEATS_PER_LINE * 2;  // macro depth, upper half unused
  localparam int REQ_ROW_W = $clog2(REQ_ROWS);
  localparam int SNP_ROW_W = $clog2(SNP_ROWS);
  localparam int FAB_QUEUE_DEPTH = 4;
  localparam int OUT_DEPTH = 4;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef struct packed {
    link_dat_t flit;
    logic last;
    in_buffer_e buffer;
    logic [IN_INDEX_W-1:0] index;
  } link_out_t;

  typedef struct packed {
    fab_dat_t beat;
    logic last;
    logic [IN_INDEX_W-1:0] index;
  } fab_out_t;

  // ---------------------------------------------------------------------------
  // BUFFERS
  // ---------------------------------------------------------------------------
  logic                  req_wen;
  logic  [REQ_ROW_W-1:0] req_waddr;
  beat_t                 req_wdata;
  logic                  req_ren;
  logic  [REQ_ROW_W-1:0] req_raddr;
  beat_t                 req_rdata;
  logic                  snp_wen;
  logic  [SNP_ROW_W-1:0] snp_waddr;
  beat_t                 snp_wdata;
  logic                  snp_ren;
  logic  [SNP_ROW_W-1:0] snp_raddr;
  beat_t                 snp_rdata;

  sfx_ram_1r1w #(
      .DEPTH(REQ_ROWS),
      .WIDTH(BEAT_W)
  ) u_req_buffer (
      .clk  (clk),
      .wen  (req_wen),
      .waddr(req_waddr),
      .wdata(req_wdata),
      .ren  (req_ren),
      .raddr(req_raddr),
      .rdata(req_rdata)
  );

  sfx_ram_1r1w #(
      .DEPTH(SNP_ROWS),
      .WIDTH(BEAT_W)
  ) u_snp_buffer (
      .clk  (clk),
      .wen  (snp_wen),
      .waddr(snp_waddr),
      .wdata(snp_wdata),
      .ren  (snp_ren),
      .raddr(snp_raddr),
      .rdata(snp_rdata)
  );

  // ---------------------------------------------------------------------------
  // WRITE PATH
  // ---------------------------------------------------------------------------
  fab_dat_t  fab_head;
  logic      fab_empty;
  logic      fab_full;
  logic      link_writes_req;
  logic      fab_to_req;
  tag_t      fab_head_tag;

  // Link flits are taken into flops before their tag is matched, so that
  // the port reaches neither the entry flops nor a clock request.
  logic      link_in_valid_q;
  link_dat_t link_in_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_in_valid_q <= 1'b0;
    end else begin
      link_in_valid_q <= link_dat_in.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (link_dat_in.valid) begin
      link_in_q <= link_dat_in.data;
    end
  end

  assign link_dat_in.ready = 1'b1;
  assign link_write_valid  = link_in_valid_q;
  assign link_write        = link_in_q;
  assign link_writes_req   = link_in_valid_q && link_write_ok;

  sfx_in_fifo #(
      .T    (fab_dat_t),
      .DEPTH(FAB_QUEUE_DEPTH)
  ) u_fab_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fab_dat_in.valid && fab_dat_in.ready),
      .push_data(fab_dat_in.data),
      .pop      (fab_write_pop),
      .head     (fab_head),
      .empty    (fab_empty),
      .full     (fab_full),
      .count    ()
  );

  assign fab_dat_in.ready = rst_n && !fab_full;
  assign fab_write_valid = !fab_empty;
  assign fab_write = fab_head;

  // Link data owns the request buffer write port, so fabric data bound for it
  // waits a cycle whenever a link flit is written.
  assign fab_head_tag = tag_t'(fab_head.tag);
  assign fab_to_req = fab_head_tag.space == TAG_IN;
  assign fab_write_pop    = !fab_empty && !(fab_to_req && fab_write_ok && link_writes_req) &&
                            !fab_write_hold;

  always_comb begin
    req_wen   = 1'b0;
    req_waddr = '0;
    req_wdata = link_in_q.data;
    snp_wen   = 1'b0;
    snp_waddr = '0;
    snp_wdata = fab_head.data;
    if (link_writes_req) begin
      req_wen   = 1'b1;
      req_waddr = {link_in_q.tag.index, link_in_q.beat};
    end else if (fab_write_pop && fab_write_ok && fab_to_req) begin
      req_wen   = 1'b1;
      req_waddr = {fab_head_tag.index, fab_head.beat};
      req_wdata = fab_head.data;
    end
    if (fab_write_pop && fab_write_ok && !fab_to_req) begin
      snp_wen   = 1'b1;
      snp_waddr = SNP_ROW_W'({fab_head_tag.index[RSNP_INDEX_W-1:0], fab_head.beat});
    end
  end

  // ---------------------------------------------------------------------------
  // READ PORT SHARING
  // ---------------------------------------------------------------------------
  logic link_wants_read;
  logic link_wants_req;
  logic fab_wants_read;
  logic link_read;
  logic fab_read;
  logic fab_priority_q;  // alternate the request buffer port on conflicts

  always_comb begin
    link_read = link_wants_read && !(link_wants_req && fab_wants_read && fab_priority_q);
    fab_read  = fab_wants_read && !(link_wants_req && link_read);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fab_priority_q <= 1'b0;
    end else if (link_wants_req && fab_wants_read) begin
      fab_priority_q <= !fab_priority_q;
    end
  end

  // ---------------------------------------------------------------------------
  // LINK SEND ENGINE
  // ---------------------------------------------------------------------------
  logic                           link_busy_q;
  in_link_job_t                   link_job_q;
  logic                           link_beat_q;  // next beat to read
  logic                           link_inflight_q;
  link_out_t                      link_inflight_entry_q;
  logic                           link_push;  // offered flit kept for a later cycle
  link_out_t                      link_push_entry;
  link_out_t                      link_head;
  logic                           link_out_empty;
  logic         [OUT_COUNT_W-1:0] link_out_count;
  logic                           link_room;
  in_link_job_t                   link_cur;  // job of this cycle's read

  // An idle engine reads the first beat of a job in the cycle it takes it.
  assign link_cur = link_busy_q ? link_job_q : link_job;
  assign link_room = (link_out_count + OUT_COUNT_W'(link_inflight_q)) < OUT_COUNT_W'(OUT_DEPTH);
  assign link_wants_read = (link_busy_q || link_job_valid) && link_room;
  assign link_wants_req = link_wants_read && link_cur.buffer == BUF_REQ;
  assign link_job_ready = rst_n && (!link_busy_q || (link_read && link_beat_q));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_busy_q     <= 1'b0;
      link_beat_q     <= 1'b0;
      link_inflight_q <= 1'b0;
    end else begin
      link_inflight_q <= link_read;
      if (link_read) begin
        link_beat_q <= !link_beat_q;
      end
      if (link_job_valid && link_job_ready) begin
        link_busy_q <= 1'b1;
      end else if (link_read && link_beat_q) begin
        link_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (link_job_valid && link_job_ready) begin
      link_job_q <= link_job;
    end
    if (link_read) begin
      link_inflight_entry_q.flit.socket <= link_cur.socket;
      link_inflight_entry_q.flit.tag    <= link_cur.tag;
      link_inflight_entry_q.flit.beat   <= link_beat_q;
      link_inflight_entry_q.flit.meta   <= link_cur.meta;
      link_inflight_entry_q.flit.data   <= '0;
      link_inflight_entry_q.last        <= link_beat_q;
      link_inflight_entry_q.buffer      <= link_cur.buffer;
      link_inflight_entry_q.index       <= link_cur.index;
    end
  end

  always_comb begin
    link_push_entry = link_inflight_entry_q;
    link_push_entry.flit.data = (link_inflight_entry_q.buffer == BUF_REQ) ? req_rdata : snp_rdata;
  end

  // A flit read while the queue is empty is offered at once and enters the
  // queue only if the link does not take it.
  //
  // A flit for a socket whose link has failed is dropped when it is offered.
  // The link's own queue may be full and never drain, and the flit would
  // otherwise hold every later job and its entry forever.
  logic      link_offer_valid;
  link_out_t link_offer;
  logic      link_offer_dead;
  logic      link_offer_leave;

  assign link_offer_valid  = !link_out_empty || link_inflight_q;
  assign link_offer        = link_out_empty ? link_push_entry : link_head;
  assign link_offer_dead   = link_offer_valid && !socket_usable[link_offer.flit.socket];
  assign link_offer_leave  = (link_dat.valid && link_dat.ready) || link_offer_dead;
  assign link_push         = link_inflight_q && !(link_out_empty && link_offer_leave);
  assign link_dat.valid    = link_offer_valid && socket_usable[link_offer.flit.socket];
  assign link_dat.data     = link_offer.flit;
  assign link_done_valid   = link_offer_leave && link_offer.last;
  assign link_done_pending = link_offer_valid && link_offer.last;
  assign link_done_buffer  = link_offer.buffer;
  assign link_done_index   = link_offer.index;

  sfx_in_fifo #(
      .T    (link_out_t),
      .DEPTH(OUT_DEPTH)
  ) u_link_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (link_push),
      .push_data(link_push_entry),
      .pop      (!link_out_empty && link_offer_leave),
      .head     (link_head),
      .empty    (link_out_empty),
      .full     (),
      .count    (link_out_count)
  );

  // ---------------------------------------------------------------------------
  // FABRIC SEND ENGINE
  // ---------------------------------------------------------------------------
  logic                          fab_busy_q;
  in_fab_job_t                   fab_job_q;
  logic                          fab_beat_q;
  logic                          fab_inflight_q;
  fab_out_t                      fab_inflight_entry_q;
  logic                          fab_cancel;
  logic                          fab_push;
  fab_out_t                      fab_push_entry;
  fab_out_t                      fab_head_out;
  logic                          fab_out_empty;
  logic        [OUT_COUNT_W-1:0] fab_out_count;
  logic                          fab_room;

  assign fab_room       = (fab_out_count + OUT_COUNT_W'(fab_inflight_q)) < OUT_COUNT_W'(OUT_DEPTH);
  assign fab_cancel     = fab_busy_q && fab_job_q.op == FDAT_WB_CANCEL;
  assign fab_wants_read = fab_busy_q && fab_room && !fab_cancel;
  assign fab_job_ready  = rst_n && !fab_busy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fab_busy_q     <= 1'b0;
      fab_beat_q     <= 1'b0;
      fab_inflight_q <= 1'b0;
    end else begin
      fab_inflight_q <= fab_read;
      if (fab_read) begin
        fab_beat_q <= !fab_beat_q;
      end
      if (fab_job_valid && fab_job_ready) begin
        fab_busy_q <= 1'b1;
      end else if ((fab_read && fab_beat_q) || (fab_cancel && fab_room && !fab_inflight_q)) begin
        fab_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fab_job_valid && fab_job_ready) begin
      fab_job_q <= fab_job;
    end
    if (fab_read) begin
      fab_inflight_entry_q.beat.op       <= fab_job_q.op;
      fab_inflight_entry_q.beat.dst      <= fab_job_q.dst;
      fab_inflight_entry_q.beat.src      <= NODE_BRIDGE;
      fab_inflight_entry_q.beat.tag      <= fab_job_q.tag;
      fab_inflight_entry_q.beat.home_tag <= fab_job_q.home_tag;
      fab_inflight_entry_q.beat.state    <= fab_job_q.state;
      fab_inflight_entry_q.beat.poison   <= fab_job_q.poison;
      fab_inflight_entry_q.beat.beat     <= fab_beat_q;
      fab_inflight_entry_q.beat.addr     <= fab_job_q.addr;
      fab_inflight_entry_q.beat.data     <= '0;
      fab_inflight_entry_q.last          <= fab_beat_q;
      fab_inflight_entry_q.index         <= fab_job_q.index;
    end
  end

  // A cancel is a single beat without data and skips the buffer.
  always_comb begin
    fab_push_entry = fab_inflight_entry_q;
    fab_push_entry.beat.data = req_rdata;
    fab_push = fab_inflight_q;
    if (fab_cancel && fab_room && !fab_inflight_q) begin
      fab_push                     = 1'b1;
      fab_push_entry.beat.op       = FDAT_WB_CANCEL;
      fab_push_entry.beat.dst      = fab_job_q.dst;
      fab_push_entry.beat.src      = NODE_BRIDGE;
      fab_push_entry.beat.tag      = fab_job_q.tag;
      fab_push_entry.beat.home_tag = fab_job_q.home_tag;
      fab_push_entry.beat.state    = '0;
      fab_push_entry.beat.poison   = 1'b0;
      fab_push_entry.beat.beat     = 1'b0;
      fab_push_entry.beat.addr     = fab_job_q.addr;
      fab_push_entry.beat.data     = '0;
      fab_push_entry.last          = 1'b1;
      fab_push_entry.index         = fab_job_q.index;
    end
  end

  sfx_in_fifo #(
      .T    (fab_out_t),
      .DEPTH(OUT_DEPTH)
  ) u_fab_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fab_push),
      .push_data(fab_push_entry),
      .pop      (fab_dat_out.valid && fab_dat_out.ready),
      .head     (fab_head_out),
      .empty    (fab_out_empty),
      .full     (),
      .count    (fab_out_count)
  );

  assign fab_dat_out.valid = !fab_out_empty;
  assign fab_dat_out.data  = fab_head_out.beat;
  assign fab_done_valid    = fab_dat_out.valid && fab_dat_out.ready && fab_head_out.last;
  assign fab_done_pending  = !fab_out_empty && fab_head_out.last;
  assign fab_done_index    = fab_head_out.index;

  // ---------------------------------------------------------------------------
  // READ ADDRESSES
  // ---------------------------------------------------------------------------
  always_comb begin
    req_ren   = 1'b0;
    req_raddr = '0;
    snp_ren   = 1'b0;
    snp_raddr = '0;
    if (link_read && link_cur.buffer == BUF_REQ) begin
      req_ren   = 1'b1;
      req_raddr = {link_cur.index, link_beat_q};
    end else if (fab_read) begin
      req_ren   = 1'b1;
      req_raddr = {fab_job_q.index, fab_beat_q};
    end
    if (link_read && link_cur.buffer == BUF_SNP) begin
      snp_ren   = 1'b1;
      snp_raddr = SNP_ROW_W'({link_cur.index[RSNP_INDEX_W-1:0], link_beat_q});
    end
  end

endmodule
