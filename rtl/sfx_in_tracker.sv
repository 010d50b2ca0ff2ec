// Inbound tracker: proxy requests and writebacks for remote requesters, remote snoops.
module sfx_in_tracker
  import sfx_pkg::*;
  import sfx_in_pkg::*;
#(
    parameter  int SOCKETS       = 2,
    parameter  int ENTRIES       = IN_ENTRIES,    // request entries
    parameter  int ACK_SLOTS     = ACK_ENTRIES,   // CompAck table entries
    parameter  int SNOOP_ENTRIES = RSNP_ENTRIES,  // remote snoop entries
    localparam int LINKS         = SOCKETS - 1,
    localparam int ERR_EVENTS    = 6              // one per error condition of the decode
) (
    input logic clk,
    input logic rst_n,
    sfx_cfg_if.user cfg,
    input logic [LINKS-1:0] link_usable,
    input logic filter_ready,
    output logic [GROUPS-1:0] group_req,
    input logic [GROUPS-1:0] group_clk,

    sfx_stream_if.dst link_req_in,
    sfx_stream_if.dst link_snp_in,
    sfx_stream_if.dst link_rsp_in,
    sfx_stream_if.dst link_dat_in,
    sfx_stream_if.src link_rsp,
    sfx_stream_if.src link_dat,
    output logic [MAX_SOCKETS-1:0] req_credit_return,
    output logic [MAX_SOCKETS-1:0] snp_credit_return,
    output logic [MAX_SOCKETS-1:0] ack_wait,

    sfx_stream_if.src fab_req_out,
    sfx_stream_if.src fab_snp_out,
    sfx_stream_if.src fab_rsp_out,
    sfx_stream_if.src fab_dat_out,
    sfx_stream_if.dst fab_rsp_in,
    sfx_stream_if.dst fab_dat_in,

    sfx_filter_if.client filter,
    sfx_search_if.requester xs_search,
    sfx_search_if.requester ot_search,
    sfx_stream_if.dst self_snoop_done,
    sfx_stream_if.src self_snoop_data,
    output err_event_t err[ERR_EVENTS]
);

  localparam int REPORT_DEPTH = 4;
  localparam int LINK_W = (LINKS > 1) ? $clog2(LINKS) : 1;

  // ---------------------------------------------------------------------------
  // SIZES
  // ---------------------------------------------------------------------------
  // Tag indexes, pin slots and the buffer macros are laid out for the package
  // sizes, so a build may only use fewer entries.
  if (ENTRIES > IN_ENTRIES || ENTRIES % GROUPS != 0 ||
      ((ENTRIES / GROUPS) & (ENTRIES / GROUPS - 1)) != 0) begin : g_entries_check
    $error("ENTRIES must be %0d times a power of two and at most %0d", GROUPS, IN_ENTRIES);
  end
  if (ACK_SLOTS > ACK_ENTRIES || ACK_SLOTS < 2) begin : g_ack_entries_check
    $error("ACK_SLOTS must be from 2 to %0d", ACK_ENTRIES);
  end
  if (SNOOP_ENTRIES > RSNP_ENTRIES || SNOOP_ENTRIES < 16 ||
      (SNOOP_ENTRIES & (SNOOP_ENTRIES - 1)) != 0) begin : g_rsnp_entries_check
    $error("SNOOP_ENTRIES must be a power of two from 16 to %0d", RSNP_ENTRIES);
  end


  req_entry_t entry_q[ENTRIES];

  // ---------------------------------------------------------------------------
  // SOCKETS
  // ---------------------------------------------------------------------------
  logic [MAX_SOCKETS-1:0] socket_usable;
  logic [MAX_SOCKETS-1:0] socket_remote_q;  // a remote socket of this build
  logic [SOCKET_W-1:0] socket_index_q[MAX_SOCKETS];  // its remote index, also its link

  // The socket map is registered so that cfg.socket_id stays off the entry
  // paths. It follows the configuration every cycle and is settled once the
  // bridge leaves reset.
  always_ff @(posedge clk) begin
    for (int s = 0; s < MAX_SOCKETS; s++) begin
      socket_remote_q[s] <= s < SOCKETS && socket_t'(s) != cfg.socket_id;
      socket_index_q[s]  <= remote_index(socket_t'(s), cfg.socket_id, SOCKETS);
    end
  end

  // Link status is registered too, so a link that fails is seen a cycle later,
  // as if it had failed then. Every user of it already copes with a link that
  // fails right after its check.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      socket_usable <= '0;
    end else begin
      for (int s = 0; s < MAX_SOCKETS; s++) begin
        socket_usable[s] <= socket_remote_q[s] && link_usable[LINK_W'(socket_index_q[s])] &&
                            !cfg.isolated;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // INPUT REGISTERS
  // ---------------------------------------------------------------------------
  // Responses and self-snoop results are taken into flops before they are
  // matched to an entry, so that no input port reaches the entry flops or a
  // group clock request. The three streams are never stalled.
  logic             link_rsp_valid_q;
  link_msg_t        link_rsp_q;
  logic             fab_rsp_valid_q;
  fab_rsp_t         fab_rsp_q;
  logic             done_valid_q;
  self_snoop_done_t done_q;

  assign link_rsp_in.ready     = 1'b1;
  assign fab_rsp_in.ready      = 1'b1;
  assign self_snoop_done.ready = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_rsp_valid_q <= 1'b0;
      fab_rsp_valid_q  <= 1'b0;
      done_valid_q     <= 1'b0;
    end else begin
      link_rsp_valid_q <= link_rsp_in.valid;
      fab_rsp_valid_q  <= fab_rsp_in.valid;
      done_valid_q     <= self_snoop_done.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (link_rsp_in.valid) begin
      link_rsp_q <= link_rsp_in.data;
    end
    if (fab_rsp_in.valid) begin
      fab_rsp_q <= fab_rsp_in.data;
    end
    if (self_snoop_done.valid) begin
      done_q <= self_snoop_done.data;
    end
  end

  // ---------------------------------------------------------------------------
  // REQUEST ENTRY SELECTIONS
  // ---------------------------------------------------------------------------
  logic             [     ENTRIES-1:0] cam_valid;
  logic             [     ENTRIES-1:0] cam_has_next;
  logic             [  IN_INDEX_W-1:0] cam_next            [   ENTRIES];
  logic             [     ENTRIES-1:0] parked;
  line_addr_t                          cam_addr            [   ENTRIES];
  logic             [    IN_INDEX_W:0] free_sel;
  logic             [    IN_INDEX_W:0] search_sel;
  logic             [    IN_INDEX_W:0] fab_req_sel;
  logic             [    IN_INDEX_W:0] link_rsp_sel;
  logic             [    IN_INDEX_W:0] send_sel;
  logic             [    IN_INDEX_W:0] fab_job_sel;
  logic             [    IN_INDEX_W:0] write_sel;
  logic             [    IN_INDEX_W:0] check_sel;
  logic             [    IN_INDEX_W:0] move_sel;
  logic                                snoop_report_push;
  self_snoop_data_t                    snoop_report;

  // ---------------------------------------------------------------------------
  // SUB-MODULES
  // ---------------------------------------------------------------------------
  // allocation
  logic                                alloc_valid;
  logic             [  IN_INDEX_W-1:0] alloc_index;
  link_msg_t                           alloc_msg;
  logic                                alloc_not_home;
  logic                                alloc_park;
  logic                                alloc_tail_is_ack;
  logic             [  IN_INDEX_W-1:0] alloc_tail_index;
  logic                                alloc_xs_busy;
  logic                                alloc_xs_released;
  tag_t                                alloc_xs_tag;
  logic             [     ENTRIES-1:0] alloc_tail_hits;
  logic                                alloc_search_valid;
  line_addr_t                          alloc_search_addr;

  // ownership events
  logic                                req_retire_valid;
  logic             [  IN_INDEX_W-1:0] req_retire_index;
  logic                                move_valid;
  logic                                pin_drop_valid;
  logic                                move_stall;
  logic             [  IN_INDEX_W-1:0] move_req_index;
  logic             [ ACK_INDEX_W-1:0] move_ack_index;

  // CompAck table
  logic                                ack_alloc_valid;
  logic                                ack_alloc_ready;
  logic             [ ACK_INDEX_W-1:0] ack_alloc_index;
  logic                                ack_alloc_link_ok;
  logic             [   ACK_SLOTS-1:0] ack_cam_valid;
  logic             [   ACK_SLOTS-1:0] ack_cam_has_next;
  logic             [  IN_INDEX_W-1:0] ack_cam_next        [ ACK_SLOTS];
  line_addr_t                          ack_cam_addr        [ ACK_SLOTS];
  logic                                ack_retire_valid;
  logic             [ ACK_INDEX_W-1:0] ack_retire_index;
  logic                                ack_retire_has_next;
  logic             [  IN_INDEX_W-1:0] ack_retire_next;
  logic                                ack_in_valid;
  logic                                ack_in_ok;
  logic                                ack_write_valid;
  logic                                ack_write_ready;
  line_addr_t                          ack_write_addr;
  logic             [FILTER_WAY_W-1:0] ack_write_way;
  filter_entry_t                       ack_write_entry;
  logic             [       PIN_W-1:0] ack_write_pin;
  logic                                ack_rsp_valid;
  logic                                ack_rsp_ready;
  fab_rsp_t                            ack_rsp;

  // remote snoops
  logic                                rsnp_answer_valid;
  logic                                rsnp_answer_ok;
  logic                                rsnp_data_ok;

  // data path
  logic                                link_write_valid;
  link_dat_t                           link_write;
  logic                                link_write_ok;
  logic                                fab_write_valid;
  fab_dat_t                            fab_write;
  logic                                fab_write_ok;
  logic                                fab_write_pop;
  logic                                fab_write_hold;
  logic                                link_done_valid;
  logic                                link_done_pending;
  in_buffer_e                          link_done_buffer;
  logic             [  IN_INDEX_W-1:0] link_done_index;
  logic                                fab_done_valid;
  logic                                fab_done_pending;
  logic             [  IN_INDEX_W-1:0] fab_done_index;

  // message decode
  logic                                link_write_snoop;
  tag_t                                link_write_tag;
  logic                                fab_write_mine;
  logic                                fab_write_unmatched;
  tag_t                                fab_write_tag;
  logic                                link_cancel_ok;
  tag_t                                link_rsp_tag;
  logic                                fab_rsp_mine;
  tag_t                                fab_rsp_tag;
  logic                                done_ok;
  logic             [  IN_INDEX_W-1:0] done_index;

  err_event_t                          err_found           [ERR_EVENTS];

  // outputs of the request entries
  logic                                req_link_rsp;
  logic                                send_accept;
  logic                                send_usable;

  // filter port
  logic                                filter_accept;
  logic                                filter_is_write;
  logic             [  IN_INDEX_W-1:0] filter_index;
  logic                                filter_stall;
  logic                                filter_rsp_mine;
  logic             [  IN_INDEX_W-1:0] filter_rsp_index;
  logic                                filter_rsp_hit;
  logic                                filter_rsp_evicting;
  logic             [FILTER_WAY_W-1:0] filter_rsp_way;
  filter_entry_t                       filter_rsp_entry;

  // streams between the parts
  sfx_stream_if #(
      .T(link_msg_t)
  ) rsnp_rsp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(in_link_job_t)
  ) rsnp_job (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(in_link_job_t)
  ) link_job (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(in_fab_job_t)
  ) fab_job (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(in_filter_write_t)
  ) ack_write (
      .clk  (clk),
      .rst_n(rst_n)
  );

  sfx_in_alloc #(
      .ENTRIES  (ENTRIES),
      .ACK_SLOTS(ACK_SLOTS)
  ) u_alloc (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .filter_ready     (filter_ready),
      .hold             (search_sel[IN_INDEX_W]),
      .link_req_in      (link_req_in),
      .req_cam_valid    (cam_valid),
      .req_cam_has_next (cam_has_next),
      .req_cam_addr     (cam_addr),
      .ack_cam_valid    (ack_cam_valid),
      .ack_cam_has_next (ack_cam_has_next),
      .ack_cam_addr     (ack_cam_addr),
      .req_retire_valid (req_retire_valid),
      .req_retire_index (req_retire_index),
      .ack_retire_valid (ack_retire_valid),
      .ack_retire_index (ack_retire_index),
      .move_valid       (move_valid),
      .move_req_index   (move_req_index),
      .move_ack_index   (move_ack_index),
      .search_valid     (alloc_search_valid),
      .search_addr      (alloc_search_addr),
      .xs_rsp_hit       (xs_search.rsp_valid && xs_search.rsp_hit),
      .xs_rsp_tag       (xs_search.rsp_tag),
      .release_valid    (xs_search.release_valid),
      .release_tag      (xs_search.release_tag),
      .free_found       (free_sel[IN_INDEX_W]),
      .free_index       (free_sel[IN_INDEX_W-1:0]),
      .alloc_valid      (alloc_valid),
      .alloc_index      (alloc_index),
      .alloc_msg        (alloc_msg),
      .alloc_not_home   (alloc_not_home),
      .alloc_park       (alloc_park),
      .alloc_tail_is_ack(alloc_tail_is_ack),
      .alloc_tail_index (alloc_tail_index),
      .alloc_xs_busy    (alloc_xs_busy),
      .alloc_xs_released(alloc_xs_released),
      .alloc_xs_tag     (alloc_xs_tag),
      .alloc_tail_hits  (alloc_tail_hits)
  );

  req_entry_t send_entry;
  assign send_entry = entry_q[send_sel[IN_INDEX_W-1:0]];

  sfx_in_ack_table #(
      .ACK_SLOTS(ACK_SLOTS)
  ) u_ack_table (
      .clk              (clk),
      .rst_n            (rst_n),
      .socket_usable    (socket_usable),
      .alloc_valid      (ack_alloc_valid),
      .alloc_ready      (ack_alloc_ready),
      .alloc_index      (ack_alloc_index),
      .alloc_addr       (send_entry.addr),
      .alloc_socket     (send_entry.socket),
      .alloc_remote     (socket_index_q[send_entry.socket]),
      .alloc_link_ok    (ack_alloc_link_ok),
      .alloc_pinned     (send_entry.pinned),
      .alloc_way        (send_entry.way),
      .alloc_presence   (send_entry.presence),
      .alloc_owner_valid(send_entry.owner_valid),
      .alloc_owner      (send_entry.owner),
      .alloc_grant      (send_entry.grant),
      .alloc_home_node  (send_entry.home_node),
      .alloc_home_tag   (send_entry.home_tag),
      .move_valid       (move_valid),
      .move_index       (move_ack_index),
      .move_has_next    (entry_q[move_req_index].has_next),
      .move_next        (entry_q[move_req_index].next),
      .append_valid     (alloc_valid && alloc_park && alloc_tail_is_ack),
      .append_index     (ACK_INDEX_W'(alloc_tail_index)),
      .append_next      (alloc_index),
      .cam_valid        (ack_cam_valid),
      .cam_has_next     (ack_cam_has_next),
      .cam_next         (ack_cam_next),
      .cam_addr         (ack_cam_addr),
      .retire_valid     (ack_retire_valid),
      .retire_index     (ack_retire_index),
      .retire_has_next  (ack_retire_has_next),
      .retire_next      (ack_retire_next),
      .ack_valid        (ack_in_valid),
      .ack              (link_rsp_q),
      .ack_ok           (ack_in_ok),
      .ack_wait         (ack_wait),
      .write_valid      (ack_write_valid),
      .write_ready      (ack_write_ready),
      .write_addr       (ack_write_addr),
      .write_way        (ack_write_way),
      .write_entry      (ack_write_entry),
      .write_pin        (ack_write_pin),
      .rsp_valid        (ack_rsp_valid),
      .rsp_ready        (ack_rsp_ready),
      .rsp              (ack_rsp)
  );

  sfx_in_rsnp #(
      .SNOOP_ENTRIES(SNOOP_ENTRIES)
  ) u_rsnp (
      .clk              (clk),
      .rst_n            (rst_n),
      .isolated         (cfg.isolated),
      .socket_usable    (socket_usable),
      .link_snp_in      (link_snp_in),
      .snp_credit_return(snp_credit_return),
      .ot_search        (ot_search),
      .fab_snp_out      (fab_snp_out),
      .answer_valid     (rsnp_answer_valid),
      .answer           (fab_rsp_q),
      .answer_ok        (rsnp_answer_ok),
      .data_valid       (fab_write_valid),
      .data             (fab_write),
      .data_ok          (rsnp_data_ok),
      .data_pop         (fab_write_pop),
      .rsp_valid        (rsnp_rsp.valid),
      .rsp_ready        (rsnp_rsp.ready),
      .rsp              (rsnp_rsp.data),
      .job_valid        (rsnp_job.valid),
      .job_ready        (rsnp_job.ready),
      .job              (rsnp_job.data),
      .job_done_valid   (link_done_valid && link_done_buffer == BUF_SNP),
      .job_done_index   (link_done_index)
  );

  sfx_in_data #(
      .ENTRIES(ENTRIES),
      .SNOOP_ENTRIES(SNOOP_ENTRIES)
  ) u_data (
      .clk              (clk),
      .rst_n            (rst_n),
      .socket_usable    (socket_usable),
      .link_dat_in      (link_dat_in),
      .link_write_valid (link_write_valid),
      .link_write       (link_write),
      .link_write_ok    (link_write_ok),
      .fab_dat_in       (fab_dat_in),
      .fab_write_valid  (fab_write_valid),
      .fab_write        (fab_write),
      .fab_write_ok     (fab_write_ok),
      .fab_write_pop    (fab_write_pop),
      .fab_write_hold   (fab_write_hold),
      .link_job_valid   (link_job.valid),
      .link_job_ready   (link_job.ready),
      .link_job         (link_job.data),
      .link_done_valid  (link_done_valid),
      .link_done_pending(link_done_pending),
      .link_done_buffer (link_done_buffer),
      .link_done_index  (link_done_index),
      .link_dat         (link_dat),
      .fab_job_valid    (fab_job.valid),
      .fab_job_ready    (fab_job.ready),
      .fab_job          (fab_job.data),
      .fab_done_valid   (fab_done_valid),
      .fab_done_pending (fab_done_pending),
      .fab_done_index   (fab_done_index),
      .fab_dat_out      (fab_dat_out)
  );

  // ---------------------------------------------------------------------------
  // EXPORT SEARCH PORT
  // ---------------------------------------------------------------------------
  // The allocation stage has the port when it holds a request. A woken entry
  // holds off new requests for a cycle, so it gets the port next.
  logic                  recheck_issue;
  logic                  recheck_wait_q;
  logic [IN_INDEX_W-1:0] recheck_index_q;

  assign recheck_issue = search_sel[IN_INDEX_W] && !alloc_search_valid;
  assign xs_search.req_valid = alloc_search_valid || recheck_issue;
  assign xs_search.req_addr   = alloc_search_valid ? alloc_search_addr :
                                entry_q[search_sel[IN_INDEX_W-1:0]].addr;
  assign xs_search.req_take = 1'b0;
  assign xs_search.req_hand = HAND_AT_ONCE;
  assign xs_search.req_socket = '0;
  assign xs_search.req_tag = '0;
  assign xs_search.req_meta = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recheck_wait_q  <= 1'b0;
      recheck_index_q <= '0;
    end else begin
      recheck_wait_q  <= recheck_issue;
      recheck_index_q <= search_sel[IN_INDEX_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // FILTER PORT
  // ---------------------------------------------------------------------------
  assign ack_write.valid      = ack_write_valid;
  assign ack_write.data.addr  = ack_write_addr;
  assign ack_write.data.way   = ack_write_way;
  assign ack_write.data.entry = ack_write_entry;
  assign ack_write.data.pin   = ack_write_pin;
  assign ack_write_ready      = ack_write.ready;

  sfx_in_filter_port #(
      .ENTRIES(ENTRIES)
  ) u_filter_port (
      .clk                (clk),
      .rst_n              (rst_n),
      .socket_index       (socket_index_q),
      .entry_q            (entry_q),
      .write_sel          (write_sel),
      .check_sel          (check_sel),
      .move_sel           (move_sel),
      .filter_accept      (filter_accept),
      .filter_is_write    (filter_is_write),
      .filter_index       (filter_index),
      .filter_stall       (filter_stall),
      .filter_rsp_mine    (filter_rsp_mine),
      .filter_rsp_index   (filter_rsp_index),
      .filter_rsp_hit     (filter_rsp_hit),
      .filter_rsp_evicting(filter_rsp_evicting),
      .filter_rsp_way     (filter_rsp_way),
      .filter_rsp_entry   (filter_rsp_entry),
      .move_valid         (move_valid),
      .pin_drop_valid     (pin_drop_valid),
      .move_stall         (move_stall),
      .move_req_index     (move_req_index),
      .move_ack_index     (move_ack_index),
      .ack_write          (ack_write),
      .filter             (filter)
  );

  // ---------------------------------------------------------------------------
  // OUTPUT MESSAGES AND DATA JOBS
  // ---------------------------------------------------------------------------
  sfx_in_send #(
      .ENTRIES(ENTRIES)
  ) u_send (
      .clk              (clk),
      .rst_n            (rst_n),
      .entry_q          (entry_q),
      .socket_usable    (socket_usable),
      .fab_req_sel      (fab_req_sel),
      .link_rsp_sel     (link_rsp_sel),
      .send_sel         (send_sel),
      .fab_job_sel      (fab_job_sel),
      .fab_req_out      (fab_req_out),
      .rsnp_rsp         (rsnp_rsp),
      .link_rsp         (link_rsp),
      .req_link_rsp     (req_link_rsp),
      .rsnp_job         (rsnp_job),
      .link_job         (link_job),
      .fab_job          (fab_job),
      .ack_alloc_ready  (ack_alloc_ready),
      .ack_alloc_valid  (ack_alloc_valid),
      .ack_alloc_link_ok(ack_alloc_link_ok),
      .send_accept      (send_accept),
      .send_usable      (send_usable)
  );

  // ---------------------------------------------------------------------------
  // INBOUND MESSAGE DECODE
  // ---------------------------------------------------------------------------
  sfx_in_decode #(
      .ENTRIES(ENTRIES)
  ) u_decode (
      .isolated           (cfg.isolated),
      .entry_q            (entry_q),
      .link_write_valid   (link_write_valid),
      .link_write         (link_write),
      .link_write_ok      (link_write_ok),
      .link_write_snoop   (link_write_snoop),
      .link_write_tag     (link_write_tag),
      .fab_write_valid    (fab_write_valid),
      .fab_write          (fab_write),
      .fab_write_pop      (fab_write_pop),
      .rsnp_data_ok       (rsnp_data_ok),
      .fab_write_mine     (fab_write_mine),
      .fab_write_ok       (fab_write_ok),
      .fab_write_unmatched(fab_write_unmatched),
      .fab_write_tag      (fab_write_tag),
      .link_rsp_valid     (link_rsp_valid_q),
      .link_rsp           (link_rsp_q),
      .ack_in_ok          (ack_in_ok),
      .ack_in_valid       (ack_in_valid),
      .link_cancel_ok     (link_cancel_ok),
      .link_rsp_tag       (link_rsp_tag),
      .fab_rsp_valid      (fab_rsp_valid_q),
      .fab_rsp            (fab_rsp_q),
      .rsnp_answer_ok     (rsnp_answer_ok),
      .rsnp_answer_valid  (rsnp_answer_valid),
      .fab_rsp_mine       (fab_rsp_mine),
      .fab_rsp_tag        (fab_rsp_tag),
      .done_valid         (done_valid_q),
      .done_data_index    (IN_INDEX_W'(done_q.index)),
      .done_ok            (done_ok),
      .done_index         (done_index),
      .alloc_valid        (alloc_valid),
      .alloc_not_home     (alloc_not_home),
      .alloc_addr         (alloc_msg.addr),
      .err                (err_found)
  );

  // Error strobes leave the unit from flops, a cycle after the event.
  always_ff @(posedge clk) begin
    for (int e = 0; e < ERR_EVENTS; e++) begin
      if (!rst_n) begin
        err[e] <= '0;
      end else begin
        err[e] <= err_found[e];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REQUEST ENTRIES
  // ---------------------------------------------------------------------------
  sfx_in_req_entries #(
      .ENTRIES(ENTRIES)
  ) u_req_entries (
      .clk                (clk),
      .rst_n              (rst_n),
      .socket_index       (socket_index_q),
      .socket_usable      (socket_usable),
      .group_req          (group_req),
      .group_clk          (group_clk),
      .entry_q            (entry_q),
      .cam_valid          (cam_valid),
      .cam_has_next       (cam_has_next),
      .cam_next           (cam_next),
      .cam_addr           (cam_addr),
      .parked             (parked),
      .free_sel           (free_sel),
      .search_sel         (search_sel),
      .fab_req_sel        (fab_req_sel),
      .link_rsp_sel       (link_rsp_sel),
      .send_sel           (send_sel),
      .fab_job_sel        (fab_job_sel),
      .write_sel          (write_sel),
      .check_sel          (check_sel),
      .move_sel           (move_sel),
      .alloc_valid        (alloc_valid),
      .alloc_index        (alloc_index),
      .alloc_msg          (alloc_msg),
      .alloc_not_home     (alloc_not_home),
      .alloc_park         (alloc_park),
      .alloc_tail_is_ack  (alloc_tail_is_ack),
      .alloc_tail_index   (alloc_tail_index),
      .alloc_xs_busy      (alloc_xs_busy),
      .alloc_xs_released  (alloc_xs_released),
      .alloc_xs_tag       (alloc_xs_tag),
      .alloc_tail_hits    (alloc_tail_hits),
      .req_credit_return  (req_credit_return),
      .req_retire_valid   (req_retire_valid),
      .req_retire_index   (req_retire_index),
      .ack_retire_valid   (ack_retire_valid),
      .ack_retire_has_next(ack_retire_has_next),
      .ack_retire_next    (ack_retire_next),
      .recheck_issue      (recheck_issue),
      .recheck_wait_q     (recheck_wait_q),
      .recheck_index_q    (recheck_index_q),
      .xs_rsp_valid       (xs_search.rsp_valid),
      .xs_rsp_hit         (xs_search.rsp_hit),
      .xs_rsp_tag         (xs_search.rsp_tag),
      .release_valid      (xs_search.release_valid),
      .release_tag        (xs_search.release_tag),
      .req_link_rsp       (req_link_rsp),
      .link_rsp_ready     (link_rsp.ready),
      .fab_req_ready      (fab_req_out.ready),
      .fab_job_ready      (fab_job.ready),
      .fab_done_valid     (fab_done_valid),
      .fab_done_pending   (fab_done_pending),
      .fab_done_index     (fab_done_index),
      .send_accept        (send_accept),
      .send_usable        (send_usable),
      .ack_alloc_index    (ack_alloc_index),
      .link_done_valid    (link_done_valid),
      .link_done_pending  (link_done_pending),
      .link_done_buffer   (link_done_buffer),
      .link_done_index    (link_done_index),
      .move_valid         (move_valid),
      .pin_drop_valid     (pin_drop_valid),
      .move_stall         (move_stall),
      .move_req_index     (move_req_index),
      .filter_accept      (filter_accept),
      .filter_stall       (filter_stall),
      .filter_is_write    (filter_is_write),
      .filter_index       (filter_index),
      .filter_rsp_mine    (filter_rsp_mine),
      .filter_rsp_index   (filter_rsp_index),
      .filter_rsp_hit     (filter_rsp_hit),
      .filter_rsp_evicting(filter_rsp_evicting),
      .filter_rsp_way     (filter_rsp_way),
      .filter_rsp_entry   (filter_rsp_entry),
      .link_write_seen    (link_write_valid),
      .link_rsp_seen      (link_rsp_valid_q),
      .fab_write_head     (fab_write_valid),
      .fab_rsp_seen       (fab_rsp_valid_q),
      .done_valid         (done_valid_q),
      .link_write_ok      (link_write_ok),
      .link_write_snoop   (link_write_snoop),
      .link_write_tag     (link_write_tag),
      .link_write         (link_write),
      .link_cancel_ok     (link_cancel_ok),
      .link_rsp_tag       (link_rsp_tag),
      .fab_write_mine     (fab_write_mine),
      .fab_write_pop      (fab_write_pop),
      .fab_write_tag      (fab_write_tag),
      .fab_write          (fab_write),
      .fab_rsp_mine       (fab_rsp_mine),
      .fab_rsp_tag        (fab_rsp_tag),
      .fab_rsp            (fab_rsp_q),
      .done_ok            (done_ok),
      .done_index         (done_index),
      .done_data          (done_q),
      .snoop_report_push  (snoop_report_push),
      .snoop_report       (snoop_report)
  );

  // ---------------------------------------------------------------------------
  // SELF-SNOOP DATA REPORTS
  // ---------------------------------------------------------------------------
  logic report_empty;
  logic report_full;

  sfx_in_fifo #(
      .T    (self_snoop_data_t),
      .DEPTH(REPORT_DEPTH)
  ) u_report_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (snoop_report_push),
      .push_data(snoop_report),
      .pop      (self_snoop_data.valid && self_snoop_data.ready),
      .head     (self_snoop_data.data),
      .empty    (report_empty),
      .full     (report_full),
      .count    ()
  );

  assign self_snoop_data.valid = !report_empty;

  // ---------------------------------------------------------------------------
  // HOME COMPACKS
  // ---------------------------------------------------------------------------
  sfx_in_home_ack u_home_ack (
      .clk          (clk),
      .rst_n        (rst_n),
      .isolated     (cfg.isolated),
      .candidate    (fab_write_valid && !fab_write_ok),
      .unmatched    (fab_write_unmatched),
      .data         (fab_write),
      .data_hold    (fab_write_hold),
      .ack_rsp_valid(ack_rsp_valid),
      .ack_rsp_ready(ack_rsp_ready),
      .ack_rsp      (ack_rsp),
      .fab_rsp_out  (fab_rsp_out)
  );

endmodule
