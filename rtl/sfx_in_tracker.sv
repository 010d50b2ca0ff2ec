// Inbound tracker: proxy requests and writebacks for remote requesters, remote snoops.
module sfx_in_tracker
  import sfx_pkg::*;
  import sfx_in_pkg::*;
#(
    parameter  int SOCKETS = 2,
    localparam int LINKS   = SOCKETS - 1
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
    output err_event_t err
);

  localparam int REPORT_DEPTH = 4;
  localparam int LINK_W = (LINKS > 1) ? $clog2(LINKS) : 1;


  req_entry_t entry_q[IN_ENTRIES];

  // ---------------------------------------------------------------------------
  // SOCKETS
  // ---------------------------------------------------------------------------
  logic [MAX_SOCKETS-1:0] socket_usable;

  always_comb begin
    for (int s = 0; s < MAX_SOCKETS; s++) begin
      socket_usable[s] = 1'b0;
      if (s < SOCKETS && socket_t'(s) != cfg.socket_id) begin
        socket_usable[s] = link_usable[
            LINK_W'(remote_index(socket_t'(s), cfg.socket_id, SOCKETS))] && !cfg.isolated;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REQUEST ENTRY SELECTIONS
  // ---------------------------------------------------------------------------
  logic             [  IN_ENTRIES-1:0] cam_valid;
  logic             [  IN_ENTRIES-1:0] cam_has_next;
  // next pointers and the parked flags are read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [  IN_INDEX_W-1:0] cam_next            [ IN_ENTRIES];
  logic             [  IN_ENTRIES-1:0] parked;
  /* verilator lint_on UNUSEDSIGNAL */
  line_addr_t                          cam_addr            [ IN_ENTRIES];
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
  logic                                alloc_search_valid;
  line_addr_t                          alloc_search_addr;

  // ownership events
  logic                                req_retire_valid;
  logic             [  IN_INDEX_W-1:0] req_retire_index;
  logic                                move_valid;
  logic                                move_stall;
  logic             [  IN_INDEX_W-1:0] move_req_index;
  logic             [ ACK_INDEX_W-1:0] move_ack_index;

  // CompAck table
  logic                                ack_alloc_valid;
  logic                                ack_alloc_ready;
  logic             [ ACK_INDEX_W-1:0] ack_alloc_index;
  logic                                ack_alloc_link_ok;
  logic             [ ACK_ENTRIES-1:0] ack_cam_valid;
  logic             [ ACK_ENTRIES-1:0] ack_cam_has_next;
  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [  IN_INDEX_W-1:0] ack_cam_next        [ACK_ENTRIES];
  /* verilator lint_on UNUSEDSIGNAL */
  line_addr_t                          ack_cam_addr        [ACK_ENTRIES];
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
  logic                                rsnp_rsp_valid;
  logic                                rsnp_rsp_ready;
  link_msg_t                           rsnp_rsp;
  logic                                rsnp_job_valid;
  logic                                rsnp_job_ready;
  in_link_job_t                        rsnp_job;

  // data path
  logic                                link_write_valid;
  link_dat_t                           link_write;
  logic                                link_write_ok;
  logic                                fab_write_valid;
  fab_dat_t                            fab_write;
  logic                                fab_write_ok;
  logic                                fab_write_pop;
  logic                                link_job_valid;
  logic                                link_job_ready;
  in_link_job_t                        link_job;
  logic                                link_done_valid;
  in_buffer_e                          link_done_buffer;
  logic             [  IN_INDEX_W-1:0] link_done_index;
  logic                                fab_job_valid;
  logic                                fab_job_ready;
  in_fab_job_t                         fab_job;
  logic                                fab_done_valid;
  logic             [  IN_INDEX_W-1:0] fab_done_index;

  sfx_in_alloc u_alloc (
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
      .alloc_xs_tag     (alloc_xs_tag)
  );

  // a selected entry is read field by field, so some bits stay unused
  /* verilator lint_off UNUSEDSIGNAL */
  req_entry_t send_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  assign send_entry = entry_q[send_sel[IN_INDEX_W-1:0]];

  sfx_in_ack_table u_ack_table (
      .clk              (clk),
      .rst_n            (rst_n),
      .socket_usable    (socket_usable),
      .alloc_valid      (ack_alloc_valid),
      .alloc_ready      (ack_alloc_ready),
      .alloc_index      (ack_alloc_index),
      .alloc_addr       (send_entry.addr),
      .alloc_socket     (send_entry.socket),
      .alloc_remote     (send_entry.remote),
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
      .ack              (link_rsp_in.data),
      .ack_ok           (ack_in_ok),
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

  sfx_in_rsnp u_rsnp (
      .clk              (clk),
      .rst_n            (rst_n),
      .isolated         (cfg.isolated),
      .socket_usable    (socket_usable),
      .link_snp_in      (link_snp_in),
      .snp_credit_return(snp_credit_return),
      .ot_search        (ot_search),
      .fab_snp_out      (fab_snp_out),
      .answer_valid     (rsnp_answer_valid),
      .answer           (fab_rsp_in.data),
      .answer_ok        (rsnp_answer_ok),
      .data_valid       (fab_write_valid),
      .data             (fab_write),
      .data_ok          (rsnp_data_ok),
      .data_pop         (fab_write_pop),
      .rsp_valid        (rsnp_rsp_valid),
      .rsp_ready        (rsnp_rsp_ready),
      .rsp              (rsnp_rsp),
      .job_valid        (rsnp_job_valid),
      .job_ready        (rsnp_job_ready),
      .job              (rsnp_job),
      .job_done_valid   (link_done_valid && link_done_buffer == BUF_SNP),
      .job_done_index   (link_done_index)
  );

  sfx_in_data u_data (
      .clk             (clk),
      .rst_n           (rst_n),
      .link_dat_in     (link_dat_in),
      .link_write_valid(link_write_valid),
      .link_write      (link_write),
      .link_write_ok   (link_write_ok),
      .fab_dat_in      (fab_dat_in),
      .fab_write_valid (fab_write_valid),
      .fab_write       (fab_write),
      .fab_write_ok    (fab_write_ok),
      .fab_write_pop   (fab_write_pop),
      .link_job_valid  (link_job_valid),
      .link_job_ready  (link_job_ready),
      .link_job        (link_job),
      .link_done_valid (link_done_valid),
      .link_done_buffer(link_done_buffer),
      .link_done_index (link_done_index),
      .link_dat        (link_dat),
      .fab_job_valid   (fab_job_valid),
      .fab_job_ready   (fab_job_ready),
      .fab_job         (fab_job),
      .fab_done_valid  (fab_done_valid),
      .fab_done_index  (fab_done_index),
      .fab_dat_out     (fab_dat_out)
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
  logic                           ack_filter_priority_q;
  logic                           req_filter_op;  // a request entry drives the port
  logic          [IN_INDEX_W-1:0] filter_index;
  logic                           filter_is_write;
  logic                           filter_accept;
  // a selected entry is read field by field, so some bits stay unused
  /* verilator lint_off UNUSEDSIGNAL */
  req_entry_t                     filter_entry_sel;
  /* verilator lint_on UNUSEDSIGNAL */
  filter_entry_t                  write_value;

  // A request that the filter did not take is offered again unchanged, so
  // the source and the write or check choice of a stalled cycle are kept.
  logic                           filter_stall_q;
  logic                           filter_stall_ack_q;
  logic                           filter_stall_write_q;
  logic                           filter_stall;

  always_comb begin
    if (filter_stall_q) begin
      req_filter_op   = !filter_stall_ack_q;
      filter_is_write = filter_stall_write_q;
    end else begin
      req_filter_op = (write_sel[IN_INDEX_W] || check_sel[IN_INDEX_W]) &&
                      !(ack_write_valid && ack_filter_priority_q);
      filter_is_write = write_sel[IN_INDEX_W];
    end
    filter_index = filter_is_write ? write_sel[IN_INDEX_W-1:0] : check_sel[IN_INDEX_W-1:0];
    filter_entry_sel = entry_q[filter_index];
  end

  // values written by the request entries
  always_comb begin
    write_value = filter_entry_sel.check_entry;
    write_value.tag = filter_entry_sel.addr[LINE_W-1:FILTER_SET_W];
    unique case (filter_entry_sel.state)
      RQ_WB_WRITE: begin
        write_value.presence    = filter_entry_sel.check_entry.presence &
                                  ~(presence_t'(1) << filter_entry_sel.remote);
        write_value.valid = |write_value.presence;
        write_value.owner_valid = 1'b0;
        write_value.nru = 1'b1;
      end
      RQ_RD_ERR_RELEASE: begin
        write_value.presence    = filter_entry_sel.presence;
        write_value.valid       = |filter_entry_sel.presence;
        write_value.owner_valid = filter_entry_sel.owner_valid;
        write_value.owner       = filter_entry_sel.owner;
        write_value.nru         = 1'b1;
      end
      default: ;
    endcase
  end

  always_comb begin
    filter.req_valid = 1'b0;
    filter.req_op    = FOP_CHECK;
    filter.req_addr  = filter_entry_sel.addr;
    filter.req_way   = filter_entry_sel.way;
    filter.req_entry = write_value;
    filter.req_pin   = PIN_W'(PIN_IN_BASE) + PIN_W'(filter_index);
    if (req_filter_op) begin
      filter.req_valid = 1'b1;
      filter.req_op    = filter_is_write ? FOP_WRITE : FOP_CHECK;
    end else if (ack_write_valid) begin
      filter.req_valid = 1'b1;
      filter.req_op    = FOP_WRITE;
      filter.req_addr  = ack_write_addr;
      filter.req_way   = ack_write_way;
      filter.req_entry = ack_write_entry;
      filter.req_pin   = ack_write_pin;
    end
  end

  assign filter_accept   = req_filter_op && filter.req_ready;
  assign ack_write_ready = !req_filter_op && filter.req_ready;
  assign filter_stall    = filter.req_valid && !filter.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_filter_priority_q <= 1'b0;
      filter_stall_q        <= 1'b0;
      filter_stall_ack_q    <= 1'b0;
      filter_stall_write_q  <= 1'b0;
    end else begin
      if (filter.req_valid && filter.req_ready) begin
        ack_filter_priority_q <= req_filter_op;
      end
      filter_stall_q       <= filter_stall;
      filter_stall_ack_q   <= !req_filter_op;
      filter_stall_write_q <= filter_is_write;
    end
  end

  // PIN MOVES
  // a selected entry is read field by field, so some bits stay unused
  /* verilator lint_off UNUSEDSIGNAL */
  req_entry_t move_entry_sel;
  /* verilator lint_on UNUSEDSIGNAL */

  assign move_req_index = move_sel[IN_INDEX_W-1:0];
  assign move_entry_sel = entry_q[move_req_index];
  assign move_ack_index = move_entry_sel.ack_index;

  // an unpinned request entry moves to the CompAck table without a filter access
  assign filter.move_valid  = move_sel[IN_INDEX_W] && move_entry_sel.pinned;
  assign filter.move_addr   = move_entry_sel.addr;
  assign filter.move_pin    = PIN_W'(PIN_IN_BASE) + PIN_W'(move_req_index);
  assign filter.move_pin_to = PIN_W'(PIN_ACK_BASE) + PIN_W'(move_ack_index);

  assign move_valid = move_sel[IN_INDEX_W] && (!move_entry_sel.pinned || filter.move_ready);
  assign move_stall = filter.move_valid && !filter.move_ready;

  logic                  filter_rsp_mine;
  logic [IN_INDEX_W-1:0] filter_rsp_index;

  assign filter_rsp_mine  = filter.rsp_valid && filter.rsp_pin < PIN_W'(PIN_ACK_BASE);
  assign filter_rsp_index = IN_INDEX_W'(filter.rsp_pin - PIN_W'(PIN_IN_BASE));

  // ---------------------------------------------------------------------------
  // FABRIC REQUESTS
  // ---------------------------------------------------------------------------
  // a selected entry is read field by field, so some bits stay unused
  /* verilator lint_off UNUSEDSIGNAL */
  req_entry_t fab_req_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  assign fab_req_entry = entry_q[fab_req_sel[IN_INDEX_W-1:0]];

  always_comb begin
    fab_req_out.valid = fab_req_sel[IN_INDEX_W];
    fab_req_out.data.op         = fab_req_entry.wb ? FREQ_WB :
                                  fab_req_entry.own ? FREQ_RD_OWN : FREQ_RD_SHARED;
    fab_req_out.data.addr = fab_req_entry.addr;
    fab_req_out.data.src = NODE_BRIDGE;
    fab_req_out.data.txn = '{space: TAG_IN, index: fab_req_sel[IN_INDEX_W-1:0]};
    fab_req_out.data.self_snoop = !fab_req_entry.wb;
  end

  // ---------------------------------------------------------------------------
  // LINK RESPONSES
  // ---------------------------------------------------------------------------
  logic       rsnp_link_priority_q;
  logic       req_link_rsp;
  // a selected entry is read field by field, so some bits stay unused
  /* verilator lint_off UNUSEDSIGNAL */
  req_entry_t link_rsp_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  link_msg_t  req_link_msg;

  assign link_rsp_entry = entry_q[link_rsp_sel[IN_INDEX_W-1:0]];
  assign req_link_rsp   = link_rsp_sel[IN_INDEX_W] && !(rsnp_rsp_valid && rsnp_link_priority_q);

  always_comb begin
    req_link_msg.socket  = link_rsp_entry.socket;
    req_link_msg.vc      = VC_RSP;
    req_link_msg.addr    = link_rsp_entry.addr;
    req_link_msg.src_tag = '{space: TAG_IN, index: link_rsp_sel[IN_INDEX_W-1:0]};
    req_link_msg.dst_tag = link_rsp_entry.src_tag;
    req_link_msg.state   = '0;
    req_link_msg.poison  = 1'b0;
    unique case (link_rsp_entry.state)
      RQ_WB_PULL: req_link_msg.op = OP_W'(LRSP_WB_PULL);
      RQ_WB_COMP: req_link_msg.op = OP_W'(LRSP_WB_COMP);
      default:    req_link_msg.op = OP_W'(LRSP_ERR_COMP);
    endcase
  end

  assign link_rsp.valid = req_link_rsp || rsnp_rsp_valid;
  assign link_rsp.data  = req_link_rsp ? req_link_msg : rsnp_rsp;
  assign rsnp_rsp_ready = !req_link_rsp && link_rsp.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsnp_link_priority_q <= 1'b0;
    end else if (link_rsp.valid) begin
      // a stalled message keeps the port, a taken one passes the turn
      rsnp_link_priority_q <= req_link_rsp ^ link_rsp.ready;
    end
  end

  // ---------------------------------------------------------------------------
  // DATA JOBS
  // ---------------------------------------------------------------------------
  logic       rsnp_job_priority_q;
  logic       req_link_job;
  logic       send_usable;
  logic       send_accept;
  // a selected entry is read field by field, so some bits stay unused
  /* verilator lint_off UNUSEDSIGNAL */
  req_entry_t fab_job_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign send_usable = socket_usable[send_entry.socket];
  assign req_link_job = send_sel[IN_INDEX_W] && send_usable && ack_alloc_ready &&
                        !(rsnp_job_valid && rsnp_job_priority_q);

  always_comb begin
    link_job_valid = req_link_job || rsnp_job_valid;
    link_job       = rsnp_job;
    if (req_link_job) begin
      link_job.buffer = BUF_REQ;
      link_job.index  = send_sel[IN_INDEX_W-1:0];
      link_job.socket = send_entry.socket;
      link_job.tag    = send_entry.src_tag;
      link_job.meta   = send_entry.grant;
    end
  end

  assign rsnp_job_ready = !req_link_job && link_job_ready;

  // An entry whose requester cannot be reached still passes through the
  // CompAck table, which acknowledges the home without waiting.
  assign send_accept       = send_sel[IN_INDEX_W] && ack_alloc_ready &&
                             (send_usable ? (req_link_job && link_job_ready) : 1'b1);
  assign ack_alloc_valid = send_accept;
  assign ack_alloc_link_ok = send_usable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsnp_job_priority_q <= 1'b0;
    end else if (link_job_valid) begin
      rsnp_job_priority_q <= req_link_job ^ link_job_ready;
    end
  end

  assign fab_job_entry = entry_q[fab_job_sel[IN_INDEX_W-1:0]];

  always_comb begin
    fab_job_valid    = fab_job_sel[IN_INDEX_W];
    fab_job.index    = fab_job_sel[IN_INDEX_W-1:0];
    fab_job.addr     = fab_job_entry.addr;
    fab_job.poison   = 1'b0;
    fab_job.state    = '0;
    fab_job.dst      = fab_job_entry.home_node;
    fab_job.tag      = HOME_TAG_W'({TAG_IN, ENTRY_W'(fab_job_sel[IN_INDEX_W-1:0])});
    fab_job.home_tag = HOME_TAG_W'({TAG_IN, ENTRY_W'(fab_job_sel[IN_INDEX_W-1:0])});
    unique case (fab_job_entry.state)
      RQ_RD_FWD: begin
        fab_job.op       = FDAT_SNP_DATA;
        fab_job.dst      = fab_job_entry.snoop_home;
        fab_job.tag      = fab_job_entry.snoop_home_tag;
        fab_job.home_tag = fab_job_entry.snoop_home_tag;
        fab_job.state    = fab_job_entry.snoop_state;
      end
      RQ_WB_SEND: fab_job.op = FDAT_WB_DATA;
      default:    fab_job.op = FDAT_WB_CANCEL;
    endcase
  end

  // ---------------------------------------------------------------------------
  // INBOUND MESSAGE DECODE
  // ---------------------------------------------------------------------------
  tag_t                        link_write_tag;
  // a selected entry is read field by field, so some bits stay unused
  /* verilator lint_off UNUSEDSIGNAL */
  req_entry_t                  link_write_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        link_write_snoop;  // self-snoop data, not writeback data
  tag_t                        fab_write_tag;
  // a selected entry is read field by field, so some bits stay unused
  /* verilator lint_off UNUSEDSIGNAL */
  req_entry_t                  fab_write_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        fab_write_mine;
  tag_t                        link_rsp_tag;
  logic                        link_cancel_ok;
  tag_t                        fab_rsp_tag;
  // a selected entry is read field by field, so some bits stay unused
  /* verilator lint_off UNUSEDSIGNAL */
  req_entry_t                  fab_rsp_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        fab_rsp_mine;
  logic       [IN_INDEX_W-1:0] done_index;
  logic                        done_ok;

  assign link_write_tag = link_write.tag;
  assign link_write_entry = entry_q[link_write_tag.index];
  assign link_write_snoop = link_write.meta != DMETA_WB_DATA;
  assign link_write_ok    = link_write_valid && link_write_tag.space == TAG_IN &&
                            ((link_write_snoop && link_write_entry.state == RQ_RD_WAIT &&
                              !link_write_entry.done_seen) ||
                             (!link_write_snoop && link_write_entry.state == RQ_WB_DATA_WAIT));

  assign fab_write_tag = tag_t'(fab_write.tag);
  assign fab_write_entry = entry_q[fab_write_tag.index];
  assign fab_write_mine  = fab_write_valid && fab_write_tag.space == TAG_IN &&
                           fab_write.op == FDAT_DATA && fab_write_entry.state == RQ_RD_WAIT &&
                           !fab_write_entry.data_seen;
  assign fab_write_ok = fab_write_mine || rsnp_data_ok;

  assign link_rsp_in.ready = 1'b1;
  assign link_rsp_tag = link_rsp_in.data.dst_tag;
  assign ack_in_valid = link_rsp_in.valid && link_rsp_in.data.op == OP_W'(LRSP_COMP_ACK);
  assign link_cancel_ok    = link_rsp_in.valid && link_rsp_in.data.op == OP_W'(LRSP_WB_CANCEL) &&
                             link_rsp_tag.space == TAG_IN &&
                             entry_q[link_rsp_tag.index].state == RQ_WB_DATA_WAIT;

  assign fab_rsp_in.ready = 1'b1;
  assign fab_rsp_entry = entry_q[fab_rsp_tag.index];
  assign fab_rsp_tag = tag_t'(fab_rsp_in.data.tag);
  assign rsnp_answer_valid = fab_rsp_in.valid;
  assign fab_rsp_mine      = fab_rsp_in.valid && fab_rsp_tag.space == TAG_IN &&
                             ((fab_rsp_in.data.op == FRSP_WB_GO && fab_rsp_entry.state == RQ_WB_GO_WAIT) ||
                              (fab_rsp_in.data.op == FRSP_ERR_COMP &&
                               (fab_rsp_entry.state == RQ_RD_WAIT || fab_rsp_entry.state == RQ_WB_GO_WAIT)));

  assign self_snoop_done.ready = 1'b1;
  assign done_index = self_snoop_done.data.index;
  assign done_ok    = self_snoop_done.valid && entry_q[done_index].state == RQ_RD_WAIT &&
                      !entry_q[done_index].done_seen;

  // ---------------------------------------------------------------------------
  // REQUEST ENTRIES
  // ---------------------------------------------------------------------------
  sfx_in_req_entries #(
      .SOCKETS(SOCKETS)
  ) u_req_entries (
      .clk                (clk),
      .rst_n              (rst_n),
      .socket_id          (cfg.socket_id),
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
      .fab_job_ready      (fab_job_ready),
      .fab_done_valid     (fab_done_valid),
      .fab_done_index     (fab_done_index),
      .send_accept        (send_accept),
      .send_usable        (send_usable),
      .ack_alloc_index    (ack_alloc_index),
      .link_done_valid    (link_done_valid),
      .link_done_buffer   (link_done_buffer),
      .link_done_index    (link_done_index),
      .move_valid         (move_valid),
      .move_stall         (move_stall),
      .move_req_index     (move_req_index),
      .filter_accept      (filter_accept),
      .filter_stall       (filter_stall && req_filter_op),
      .filter_is_write    (filter_is_write),
      .filter_index       (filter_index),
      .filter_rsp_mine    (filter_rsp_mine),
      .filter_rsp_index   (filter_rsp_index),
      .filter_rsp_hit     (filter.rsp_hit),
      .filter_rsp_evicting(filter.rsp_evicting),
      .filter_rsp_way     (filter.rsp_way),
      .filter_rsp_entry   (filter.rsp_entry),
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
      .fab_rsp            (fab_rsp_in.data),
      .done_ok            (done_ok),
      .done_index         (done_index),
      .done_data          (self_snoop_done.data),
      .snoop_report_push  (snoop_report_push),
      .snoop_report       (snoop_report)
  );

  // ---------------------------------------------------------------------------
  // SELF-SNOOP DATA REPORTS
  // ---------------------------------------------------------------------------
  logic report_empty;
  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic report_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // queue status outputs that are not needed here stay open
  /* verilator lint_off PINCONNECTEMPTY */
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
  /* verilator lint_on PINCONNECTEMPTY */

  assign self_snoop_data.valid = !report_empty;

  // ---------------------------------------------------------------------------
  // HOME COMPACKS
  // ---------------------------------------------------------------------------
  logic fab_write_unmatched;

  assign fab_write_unmatched = fab_write_valid && fab_write_pop && !fab_write_ok;

  sfx_in_home_ack u_home_ack (
      .clk          (clk),
      .rst_n        (rst_n),
      .isolated     (cfg.isolated),
      .unmatched    (fab_write_unmatched),
      .data         (fab_write),
      .ack_rsp_valid(ack_rsp_valid),
      .ack_rsp_ready(ack_rsp_ready),
      .ack_rsp      (ack_rsp),
      .fab_rsp_out  (fab_rsp_out)
  );

  // ---------------------------------------------------------------------------
  // ERRORS
  // ---------------------------------------------------------------------------
  always_comb begin
    err        = '0;
    err.source = SRC_IN_TRACKER;
    if (alloc_valid && alloc_not_home) begin
      err.valid = 1'b1;
      err.code  = ERR_NOT_HOME;
      err.addr  = alloc_msg.addr;
    end else if (link_write_valid && !link_write_ok) begin
      err.valid = 1'b1;
      err.code  = ERR_NO_ENTRY;
    end else if (link_rsp_in.valid && !ack_in_ok && !link_cancel_ok) begin
      err.valid = 1'b1;
      err.code  = ERR_NO_ENTRY;
      err.addr  = link_rsp_in.data.addr;
    end else if (fab_rsp_in.valid && !fab_rsp_mine && !rsnp_answer_ok && !cfg.isolated) begin
      err.valid = 1'b1;
      err.code  = ERR_NO_ENTRY;
      err.addr  = fab_rsp_in.data.addr;
    end else if (fab_write_unmatched && !cfg.isolated) begin
      err.valid = 1'b1;
      err.code  = ERR_NO_ENTRY;
      err.addr  = fab_write.addr;
    end else if (self_snoop_done.valid && !done_ok) begin
      err.valid = 1'b1;
      err.code  = ERR_NO_ENTRY;
    end
  end

endmodule
