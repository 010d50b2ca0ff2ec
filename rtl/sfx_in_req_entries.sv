// Inbound request entries: state, wake lists and the gated entry flops.
module sfx_in_req_entries
  import sfx_pkg::*;
  import sfx_in_pkg::*;
#(
    parameter int ENTRIES = IN_ENTRIES
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [   SOCKET_W-1:0] socket_index [MAX_SOCKETS],  // remote index of each socket
    input  logic [MAX_SOCKETS-1:0] socket_usable,
    output logic [     GROUPS-1:0] group_req,
    input  logic [     GROUPS-1:0] group_clk,

    // CONTENTS AND SELECTIONS
    output req_entry_t                  entry_q     [ENTRIES],
    output logic       [   ENTRIES-1:0] cam_valid,
    output logic       [   ENTRIES-1:0] cam_has_next,
    output logic       [IN_INDEX_W-1:0] cam_next    [ENTRIES],
    output line_addr_t                  cam_addr    [ENTRIES],
    output logic       [   ENTRIES-1:0] parked,
    output logic       [  IN_INDEX_W:0] free_sel,
    output logic       [  IN_INDEX_W:0] search_sel,
    output logic       [  IN_INDEX_W:0] fab_req_sel,
    output logic       [  IN_INDEX_W:0] link_rsp_sel,
    output logic       [  IN_INDEX_W:0] send_sel,
    output logic       [  IN_INDEX_W:0] fab_job_sel,
    output logic       [  IN_INDEX_W:0] write_sel,
    output logic       [  IN_INDEX_W:0] check_sel,
    output logic       [  IN_INDEX_W:0] move_sel,

    // ALLOCATION
    input logic alloc_valid,
    input logic [IN_INDEX_W-1:0] alloc_index,
    input link_msg_t alloc_msg,  // decoded by the tracker, some fields unused
    input logic alloc_not_home,
    input logic alloc_park,
    input logic alloc_tail_is_ack,
    input logic [IN_INDEX_W-1:0] alloc_tail_index,
    input logic alloc_xs_busy,
    input logic alloc_xs_released,
    input tag_t alloc_xs_tag,
    input logic [ENTRIES-1:0] alloc_tail_hits,  // registered CAM hits of the request

    // RETIREMENT AND WAKE
    output logic [MAX_SOCKETS-1:0] req_credit_return,
    output logic                   req_retire_valid,
    output logic [ IN_INDEX_W-1:0] req_retire_index,
    input  logic                   ack_retire_valid,
    input  logic                   ack_retire_has_next,
    input  logic [ IN_INDEX_W-1:0] ack_retire_next,

    // EXPORT SEARCH
    input logic                  recheck_issue,
    input logic                  recheck_wait_q,
    input logic [IN_INDEX_W-1:0] recheck_index_q,
    input logic                  xs_rsp_valid,
    input logic                  xs_rsp_hit,
    input tag_t                  xs_rsp_tag,
    input logic                  release_valid,
    input tag_t                  release_tag,

    // PORT HANDSHAKES
    input logic                         req_link_rsp,
    input logic                         link_rsp_ready,
    input logic                         fab_req_ready,
    input logic                         fab_job_ready,
    input logic                         fab_done_valid,
    input logic                         fab_done_pending,
    input logic       [ IN_INDEX_W-1:0] fab_done_index,
    input logic                         send_accept,
    input logic                         send_usable,
    input logic       [ACK_INDEX_W-1:0] ack_alloc_index,
    input logic                         link_done_valid,
    input logic                         link_done_pending,  // last flit at the queue head
    input in_buffer_e                   link_done_buffer,
    input logic       [ IN_INDEX_W-1:0] link_done_index,
    input logic                         move_valid,
    input logic                         pin_drop_valid,     // pin dropped on the move channel
    input logic                         move_stall,         // offered and not taken
    input logic       [ IN_INDEX_W-1:0] move_req_index,

    // FILTER
    input logic                             filter_accept,
    input logic                             filter_stall,         // offered and not taken
    input logic                             filter_is_write,
    input logic          [  IN_INDEX_W-1:0] filter_index,
    input logic                             filter_rsp_mine,
    input logic          [  IN_INDEX_W-1:0] filter_rsp_index,
    input logic                             filter_rsp_hit,
    input logic                             filter_rsp_evicting,
    input logic          [FILTER_WAY_W-1:0] filter_rsp_way,
    input filter_entry_t                    filter_rsp_entry,     // holders and owner only

    // INBOUND MESSAGES
    input logic link_write_seen,  // arrivals, matched or not
    input logic link_rsp_seen,
    input logic fab_write_head,
    input logic fab_rsp_seen,
    input logic done_valid,
    input logic link_write_ok,
    input logic link_write_snoop,
    input tag_t link_write_tag,  // decoded by the tracker, some fields unused
    input link_dat_t link_write,  // decoded by the tracker, some fields unused
    input logic link_cancel_ok,
    input tag_t link_rsp_tag,  // decoded by the tracker, some fields unused
    input logic fab_write_mine,
    input logic fab_write_pop,
    input tag_t fab_write_tag,  // decoded by the tracker, some fields unused
    input fab_dat_t fab_write,  // decoded by the tracker, some fields unused
    input logic fab_rsp_mine,
    input tag_t fab_rsp_tag,  // decoded by the tracker, some fields unused
    input fab_rsp_t fab_rsp,  // decoded by the tracker, some fields unused
    input logic done_ok,
    input logic [IN_INDEX_W-1:0] done_index,
    input self_snoop_done_t done_data,  // decoded by the tracker, some fields unused
    output logic snoop_report_push,
    output self_snoop_data_t snoop_report
);

  localparam int GROUP_ENTRIES = ENTRIES / GROUPS;
  localparam int GROUP_SHIFT = $clog2(GROUP_ENTRIES);  // index bits within a group
  localparam int GROUP_W = $clog2(GROUPS);

  // ---------------------------------------------------------------------------
  // STATE CLASSES AND SELECTION
  // ---------------------------------------------------------------------------
  function automatic logic [IN_INDEX_W:0] lowest(logic [ENTRIES-1:0] vec);
    logic [IN_INDEX_W:0] result;
    result = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (vec[i]) begin
        result = {1'b1, IN_INDEX_W'(i)};
      end
    end
    return result;
  endfunction

  logic [ENTRIES-1:0] want_search;
  logic [ENTRIES-1:0] want_fab_req;
  logic [ENTRIES-1:0] want_link_rsp;
  logic [ENTRIES-1:0] want_send;
  logic [ENTRIES-1:0] send_soon;
  logic [ENTRIES-1:0] want_fab_job;
  logic [ENTRIES-1:0] want_filter_write;
  logic [ENTRIES-1:0] want_filter_check;
  logic [ENTRIES-1:0] want_filter_move;
  logic [ENTRIES-1:0] is_done;

  logic [ENTRIES-1:0] is_free;
  logic [ENTRIES-1:0] fab_head_hit;  // home data at the fabric queue head names the entry

  assign fab_head_hit = (fab_write_head && fab_write_tag.space == TAG_IN &&
                         fab_write.op == FDAT_DATA) ? ENTRIES'(1) << fab_write_tag.index : '0;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      req_state_e st;
      logic usable;
      st = entry_q[i].state;
      usable = socket_usable[entry_q[i].socket];
      is_free[i] = st == RQ_FREE;
      want_search[i] = st == RQ_XS_SEARCH || st == RQ_WB_SEARCH;
      want_fab_req[i] = st == RQ_RD_ISSUE || st == RQ_WB_REQ;
      // a response to a socket whose link went down is withdrawn, even while stalled
      want_link_rsp[i]     = usable && (st == RQ_ERR_RSP || st == RQ_RD_ERR_RSP ||
                                        st == RQ_WB_PULL || st == RQ_WB_COMP);
      want_send[i] = st == RQ_RD_SEND;
      send_soon[i] = st == RQ_RD_WAIT && entry_q[i].done_seen &&
                     (entry_q[i].data_seen || (entry_q[i].data_beat0 && fab_head_hit[i]));
      want_fab_job[i] = st == RQ_RD_FWD || st == RQ_WB_SEND || st == RQ_WB_CANCEL_SEND;
      want_filter_write[i] = entry_q[i].pinned && (st == RQ_RD_ERR_RELEASE || st == RQ_WB_WRITE);
      want_filter_check[i] = st == RQ_WB_CHECK;
      want_filter_move[i] = st == RQ_RD_MOVE ||
                            (entry_q[i].pinned && (st == RQ_WB_RELEASE || st == RQ_WB_CANCEL_RELEASE));
      is_done[i] = st == RQ_DONE;
      cam_valid[i] = entry_q[i].in_cam;
      cam_has_next[i] = entry_q[i].has_next;
      cam_next[i] = entry_q[i].next;
      parked[i] = st == RQ_PARK;
      cam_addr[i] = entry_q[i].addr;
    end
  end

  // Retirement takes the lowest entry, so light load keeps the upper groups
  // gated. The ports rotate, so that no entry waits forever.
  function automatic logic [IN_INDEX_W:0] rotate(logic [ENTRIES-1:0] vec,
                                                 logic [IN_INDEX_W-1:0] pointer);
    logic [ENTRIES-1:0] upper;
    upper = vec & ~((ENTRIES'(1) << pointer) - 1'b1);
    return (|upper) ? lowest(upper) : lowest(vec);
  endfunction

  function automatic logic [ENTRIES-1:0] one_hot(logic [IN_INDEX_W:0] sel);
    return sel[IN_INDEX_W] ? ENTRIES'(1) << sel[IN_INDEX_W-1:0] : '0;
  endfunction

  typedef enum int {
    PORT_SEARCH,
    PORT_FAB_REQ,
    PORT_LINK_RSP,
    PORT_SEND,
    PORT_FAB_JOB,
    PORT_WRITE,
    PORT_CHECK,
    PORT_MOVE,
    PORTS
  } port_e;

  logic [IN_INDEX_W-1:0] pointer_q[PORTS];
  logic [PORTS-1:0] granted;
  logic [PORTS-1:0] stalled;  // offered on an output and not taken
  logic [IN_INDEX_W-1:0] granted_index[PORTS];
  logic [ENTRIES-1:0] want[PORTS];
  logic [ENTRIES-1:0] soon[PORTS];  // wants the port from the next cycle on
  logic [IN_INDEX_W:0] pick_q[PORTS];
  logic [IN_INDEX_W:0] pick_next[PORTS];
  logic [PORTS-1:0] pick_live;
  logic [IN_INDEX_W:0] done_sel;

  // ---------------------------------------------------------------------------
  // PICKS ONE CYCLE AHEAD
  // ---------------------------------------------------------------------------
  // Every port serves an entry picked in the cycle before from registered
  // state, so a pick never acts in the cycle it is made. A pick stays until
  // its port takes it, and the next pick leaves out the entry being served.
  // An entry leaves a port's states only through that port, except that a
  // link response is withdrawn when its socket becomes unusable.
  //
  // Entries that are certain to want a port in the next cycle are picked
  // with those that want it now, which keeps the read path as short as with
  // a pick in the same cycle: a read that has its data and self-snoop result
  // goes to the send port, and a new read with no older request for its line
  // goes to the fabric request port.
  always_comb begin
    want[PORT_SEARCH]   = want_search;
    want[PORT_FAB_REQ]  = want_fab_req;
    want[PORT_LINK_RSP] = want_link_rsp;
    want[PORT_SEND]     = want_send;
    want[PORT_FAB_JOB]  = want_fab_job;
    want[PORT_WRITE]    = want_filter_write;
    want[PORT_CHECK]    = want_filter_check;
    want[PORT_MOVE]     = want_filter_move;
    for (int p = 0; p < PORTS; p++) begin
      soon[p] = '0;
    end
    soon[PORT_SEND] = send_soon;
    if (alloc_valid && !alloc_not_home && !alloc_park && !alloc_xs_busy) begin
      if (alloc_msg.op == OP_W'(LREQ_WB)) begin
        soon[PORT_CHECK][alloc_index] = 1'b1;
      end else begin
        soon[PORT_FAB_REQ][alloc_index] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      pick_live[p] = pick_q[p][IN_INDEX_W];
    end
    pick_live[PORT_LINK_RSP] = pick_q[PORT_LINK_RSP][IN_INDEX_W] &&
                               want_link_rsp[pick_q[PORT_LINK_RSP][IN_INDEX_W-1:0]];
    pick_live[PORT_SEND] = pick_q[PORT_SEND][IN_INDEX_W] &&
                           want_send[pick_q[PORT_SEND][IN_INDEX_W-1:0]];
    for (int p = 0; p < PORTS; p++) begin
      pick_next[p] =
          rotate((want[p] | soon[p]) & ~(pick_live[p] ? one_hot(pick_q[p]) : '0), pointer_q[p]);
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (!rst_n) begin
        pick_q[p] <= '0;
      end else if (!pick_live[p] || granted[p]) begin
        pick_q[p] <= pick_next[p];
      end
    end
  end

  assign search_sel   = pick_q[PORT_SEARCH];
  assign fab_req_sel  = pick_q[PORT_FAB_REQ];
  assign link_rsp_sel = {pick_live[PORT_LINK_RSP], pick_q[PORT_LINK_RSP][IN_INDEX_W-1:0]};
  assign send_sel     = {pick_live[PORT_SEND], pick_q[PORT_SEND][IN_INDEX_W-1:0]};
  assign fab_job_sel  = pick_q[PORT_FAB_JOB];
  assign write_sel    = pick_q[PORT_WRITE];
  assign check_sel    = pick_q[PORT_CHECK];
  assign move_sel     = pick_q[PORT_MOVE];

  // An entry in the done state retires in the cycle after its pick.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_sel <= '0;
    end else begin
      done_sel <= lowest(is_done & ~one_hot(done_sel));
    end
  end

  always_comb begin
    granted[PORT_SEARCH]         = recheck_issue;
    granted_index[PORT_SEARCH]   = search_sel[IN_INDEX_W-1:0];
    granted[PORT_FAB_REQ]        = fab_req_sel[IN_INDEX_W] && fab_req_ready;
    granted_index[PORT_FAB_REQ]  = fab_req_sel[IN_INDEX_W-1:0];
    granted[PORT_LINK_RSP]       = req_link_rsp && link_rsp_ready;
    granted_index[PORT_LINK_RSP] = link_rsp_sel[IN_INDEX_W-1:0];
    granted[PORT_SEND]           = send_accept;
    granted_index[PORT_SEND]     = send_sel[IN_INDEX_W-1:0];
    granted[PORT_FAB_JOB]        = fab_job_sel[IN_INDEX_W] && fab_job_ready;
    granted_index[PORT_FAB_JOB]  = fab_job_sel[IN_INDEX_W-1:0];
    granted[PORT_WRITE]          = filter_accept && filter_is_write;
    granted_index[PORT_WRITE]    = filter_index;
    granted[PORT_CHECK]          = filter_accept && !filter_is_write;
    granted_index[PORT_CHECK]    = filter_index;
    granted[PORT_MOVE]           = move_valid || pin_drop_valid;
    granted_index[PORT_MOVE]     = move_req_index;
    stalled                      = '0;
    stalled[PORT_FAB_REQ]        = fab_req_sel[IN_INDEX_W] && !fab_req_ready;
    stalled[PORT_LINK_RSP]       = req_link_rsp && !link_rsp_ready;
    stalled[PORT_FAB_JOB]        = fab_job_sel[IN_INDEX_W] && !fab_job_ready;
    stalled[PORT_WRITE]          = filter_stall && filter_is_write;
    stalled[PORT_CHECK]          = filter_stall && !filter_is_write;
    stalled[PORT_MOVE]           = move_stall;
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (!rst_n) begin
        pointer_q[p] <= '0;
      end else if (granted[p]) begin
        pointer_q[p] <= granted_index[p] + 1'b1;
      end else if (stalled[p]) begin
        pointer_q[p] <= granted_index[p];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REQUEST ENTRY UPDATE
  // ---------------------------------------------------------------------------
  logic       [ENTRIES-1:0] wake_vec;
  req_entry_t               done_entry;
  req_entry_t               entry_d    [ENTRIES];
  logic       [ENTRIES-1:0] touch;

  assign done_entry       = entry_q[done_sel[IN_INDEX_W-1:0]];
  assign req_retire_valid = done_sel[IN_INDEX_W] && done_entry.in_cam;
  assign req_retire_index = done_sel[IN_INDEX_W-1:0];

  always_comb begin
    wake_vec = '0;
    if (done_sel[IN_INDEX_W] && done_entry.in_cam && done_entry.has_next) begin
      wake_vec[done_entry.next] = 1'b1;
    end
    if (ack_retire_valid && ack_retire_has_next) begin
      wake_vec[ack_retire_next] = 1'b1;
    end
  end

  // self-snoop data from remote holders, reported after its last beat
  assign snoop_report_push = link_write_ok && link_write_snoop && link_write.beat;
  assign snoop_report = '{
          index: link_write_tag.index,
          socket: link_write.socket,
          meta: link_write.meta
      };

  // the line's owner in the filter is the writeback's requester
  logic filter_rsp_requester;

  assign filter_rsp_requester = filter_rsp_entry.owner ==
                                socket_index[entry_q[filter_rsp_index].socket];

  always_comb begin
    req_credit_return = '0;
    if (done_sel[IN_INDEX_W]) begin
      req_credit_return[done_entry.socket] = 1'b1;
    end
  end

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      entry_d[i] = entry_q[i];

      unique case (entry_q[i].state)
        RQ_FREE: begin
          if (alloc_valid && alloc_index == IN_INDEX_W'(i)) begin
            entry_d[i]         = '0;
            entry_d[i].socket  = alloc_msg.socket;
            entry_d[i].wb      = alloc_msg.op == OP_W'(LREQ_WB);
            entry_d[i].own     = alloc_msg.op == OP_W'(LREQ_RD_OWN);
            entry_d[i].addr    = alloc_msg.addr;
            entry_d[i].src_tag = alloc_msg.src_tag;
            entry_d[i].in_cam  = !alloc_not_home;
            entry_d[i].xs_tag  = alloc_xs_tag;
            if (alloc_not_home) begin
              entry_d[i].state = RQ_ERR_RSP;
            end else if (alloc_park) begin
              entry_d[i].state = RQ_PARK;
            end else if (alloc_xs_busy) begin
              entry_d[i].state = alloc_xs_released ? RQ_XS_SEARCH : RQ_XS_PARK;
            end else begin
              entry_d[i].state = (alloc_msg.op == OP_W'(LREQ_WB)) ? RQ_WB_CHECK : RQ_RD_ISSUE;
            end
          end
        end

        RQ_PARK: begin
          if (wake_vec[i]) begin
            entry_d[i].state = RQ_XS_SEARCH;
          end
        end

        RQ_XS_SEARCH: begin
          if (recheck_issue && search_sel[IN_INDEX_W-1:0] == IN_INDEX_W'(i)) begin
            entry_d[i].state = RQ_XS_WAIT;
          end
        end

        RQ_XS_WAIT, RQ_WB_SEARCH_WAIT: begin
          if (recheck_wait_q && recheck_index_q == IN_INDEX_W'(i)) begin
            if (xs_rsp_valid && xs_rsp_hit) begin
              entry_d[i].xs_tag = xs_rsp_tag;
              entry_d[i].state  = (release_valid &&
                                   release_tag == xs_rsp_tag) ?
                                  RQ_XS_SEARCH : RQ_XS_PARK;
            end else begin
              entry_d[i].state = entry_q[i].wb ? RQ_WB_CHECK : RQ_RD_ISSUE;
            end
          end
        end

        RQ_XS_PARK: begin
          if (release_valid && release_tag == entry_q[i].xs_tag) begin
            entry_d[i].state = RQ_XS_SEARCH;
          end
        end

        RQ_ERR_RSP, RQ_RD_ERR_RSP, RQ_WB_COMP: begin
          if (!socket_usable[entry_q[i].socket]) begin
            entry_d[i].state = (entry_q[i].state == RQ_RD_ERR_RSP) ? RQ_RD_ERR_RELEASE : RQ_DONE;
          end else if (req_link_rsp && link_rsp_ready &&
                       link_rsp_sel[IN_INDEX_W-1:0] == IN_INDEX_W'(i)) begin
            entry_d[i].state = (entry_q[i].state == RQ_RD_ERR_RSP) ? RQ_RD_ERR_RELEASE : RQ_DONE;
          end
        end

        RQ_RD_ISSUE, RQ_WB_REQ: begin
          if (granted[PORT_FAB_REQ] && fab_req_sel[IN_INDEX_W-1:0] == IN_INDEX_W'(i)) begin
            entry_d[i].state = (entry_q[i].state == RQ_RD_ISSUE) ? RQ_RD_WAIT : RQ_WB_GO_WAIT;
          end
        end

        RQ_RD_WAIT: begin
          // self-snoop finished
          if (done_ok && done_index == IN_INDEX_W'(i)) begin
            entry_d[i].done_seen      = 1'b1;
            entry_d[i].pinned         = done_data.pinned;
            entry_d[i].way            = done_data.way;
            entry_d[i].presence       = done_data.presence;
            entry_d[i].owner_valid    = done_data.owner_valid;
            entry_d[i].owner          = done_data.owner;
            entry_d[i].snoop_state    = done_data.snoop_state;
            entry_d[i].snoop_home     = done_data.home_node;
            entry_d[i].snoop_home_tag = done_data.home_tag;
            if (done_data.forward_data) begin
              entry_d[i].state = RQ_RD_FWD;
            end
          end
          // home data
          if (fab_write_mine && fab_write_pop && fab_write_tag.index == IN_INDEX_W'(i)) begin
            entry_d[i].data_beat0 = 1'b1;
            entry_d[i].grant      = grant_e'(fab_write.poison ? GRANT_ERR : fab_write.state);
            entry_d[i].home_node  = fab_write.src;
            entry_d[i].home_tag   = fab_write.home_tag;
            if (entry_q[i].data_beat0) begin
              entry_d[i].data_seen = 1'b1;
              if (entry_q[i].done_seen) begin
                entry_d[i].state = RQ_RD_SEND;
              end
            end
          end
          if (entry_q[i].done_seen && entry_q[i].data_seen) begin
            entry_d[i].state = RQ_RD_SEND;
          end
          if (fab_rsp_mine && fab_rsp_tag.index == IN_INDEX_W'(i)) begin
            entry_d[i].state = RQ_RD_ERR_RSP;
          end
        end

        RQ_RD_FWD, RQ_WB_SEND, RQ_WB_CANCEL_SEND: begin
          if (granted[PORT_FAB_JOB] && fab_job_sel[IN_INDEX_W-1:0] == IN_INDEX_W'(i)) begin
            unique case (entry_q[i].state)
              RQ_RD_FWD:  entry_d[i].state = RQ_RD_FWD_BUSY;
              RQ_WB_SEND: entry_d[i].state = RQ_WB_SEND_BUSY;
              default:    entry_d[i].state = RQ_WB_CANCEL_BUSY;
            endcase
          end
        end

        RQ_RD_FWD_BUSY, RQ_WB_SEND_BUSY, RQ_WB_CANCEL_BUSY: begin
          if (fab_done_valid && fab_done_index == IN_INDEX_W'(i)) begin
            unique case (entry_q[i].state)
              RQ_RD_FWD_BUSY:  entry_d[i].state = RQ_RD_WAIT;
              RQ_WB_SEND_BUSY: entry_d[i].state = RQ_WB_WRITE;
              default:         entry_d[i].state = RQ_WB_COMP;
            endcase
          end
        end

        RQ_RD_SEND: begin
          if (send_accept && send_sel[IN_INDEX_W-1:0] == IN_INDEX_W'(i)) begin
            entry_d[i].ack_index = ack_alloc_index;
            entry_d[i].state     = send_usable ? RQ_RD_SEND_BUSY : RQ_RD_MOVE;
          end
        end

        RQ_RD_SEND_BUSY: begin
          if (link_done_valid && link_done_buffer == BUF_REQ &&
              link_done_index == IN_INDEX_W'(i)) begin
            entry_d[i].state = RQ_RD_MOVE;
          end
        end

        RQ_RD_MOVE: begin
          if (move_valid && move_req_index == IN_INDEX_W'(i)) begin
            entry_d[i].state  = RQ_DONE;
            entry_d[i].in_cam = 1'b0;
          end
        end

        RQ_RD_ERR_RELEASE, RQ_WB_WRITE: begin
          if (!entry_q[i].pinned ||
              (filter_accept && filter_is_write && filter_index == IN_INDEX_W'(i))) begin
            entry_d[i].state  = (entry_q[i].state == RQ_RD_ERR_RELEASE) ? RQ_DONE : RQ_WB_COMP;
            entry_d[i].pinned = 1'b0;
          end
        end

        RQ_WB_RELEASE, RQ_WB_CANCEL_RELEASE: begin
          if (!entry_q[i].pinned || (pin_drop_valid && move_req_index == IN_INDEX_W'(i))) begin
            entry_d[i].state  = (entry_q[i].state == RQ_WB_CANCEL_RELEASE) ? RQ_WB_CANCEL_SEND :
                                RQ_WB_COMP;
            entry_d[i].pinned = 1'b0;
          end
        end

        RQ_WB_CHECK: begin
          if (filter_accept && !filter_is_write && filter_index == IN_INDEX_W'(i)) begin
            entry_d[i].state = RQ_WB_CHECK_WAIT;
          end
        end

        RQ_WB_CHECK_WAIT: begin
          if (filter_rsp_mine && filter_rsp_index == IN_INDEX_W'(i)) begin
            entry_d[i].pinned   = filter_rsp_hit;
            entry_d[i].way      = filter_rsp_way;
            entry_d[i].presence = filter_rsp_entry.presence;
            entry_d[i].owner    = filter_rsp_entry.owner;
            if (filter_rsp_evicting && !filter_rsp_hit) begin
              entry_d[i].state = RQ_WB_SEARCH;
            end else if (filter_rsp_hit && filter_rsp_entry.owner_valid &&
                         filter_rsp_requester) begin
              entry_d[i].state = RQ_WB_REQ;
            end else begin
              entry_d[i].state = filter_rsp_hit ? RQ_WB_RELEASE : RQ_WB_COMP;
            end
          end
        end

        RQ_WB_SEARCH: begin
          if (recheck_issue && search_sel[IN_INDEX_W-1:0] == IN_INDEX_W'(i)) begin
            entry_d[i].state = RQ_WB_SEARCH_WAIT;
          end
        end

        RQ_WB_GO_WAIT: begin
          if (fab_rsp_mine && fab_rsp_tag.index == IN_INDEX_W'(i)) begin
            entry_d[i].home_node = fab_rsp.src;
            entry_d[i].state = (fab_rsp.op == FRSP_WB_GO) ? RQ_WB_PULL : RQ_WB_RELEASE;
          end
        end

        RQ_WB_PULL: begin
          if (!socket_usable[entry_q[i].socket]) begin
            entry_d[i].state = RQ_WB_CANCEL_RELEASE;
          end else if (req_link_rsp && link_rsp_ready &&
                       link_rsp_sel[IN_INDEX_W-1:0] == IN_INDEX_W'(i)) begin
            entry_d[i].state = RQ_WB_DATA_WAIT;
          end
        end

        RQ_WB_DATA_WAIT: begin
          if (link_write_ok && !link_write_snoop && link_write_tag.index == IN_INDEX_W'(i)) begin
            if (link_write.beat) begin
              entry_d[i].state = RQ_WB_SEND;
            end
          end else if (link_cancel_ok && link_rsp_tag.index == IN_INDEX_W'(i)) begin
            entry_d[i].state = RQ_WB_CANCEL_RELEASE;
          end else if (!socket_usable[entry_q[i].socket]) begin
            entry_d[i].state = RQ_WB_CANCEL_RELEASE;
          end
        end

        RQ_DONE: begin
          if (done_sel[IN_INDEX_W] && done_sel[IN_INDEX_W-1:0] == IN_INDEX_W'(i)) begin
            entry_d[i].state  = RQ_FREE;
            entry_d[i].in_cam = 1'b0;
          end
        end

        default: ;
      endcase

      // a later request for the line joins behind this entry
      if (alloc_valid && alloc_park && !alloc_tail_is_ack &&
          alloc_tail_index == IN_INDEX_W'(i)) begin
        entry_d[i].has_next = 1'b1;
        entry_d[i].next     = alloc_index;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // FREE ENTRY
  // ---------------------------------------------------------------------------
  // The lowest free entry is found a cycle ahead. Entries leave the free state
  // only by allocation and enter it only by retirement, so this cycle's free
  // entries less the allocated one and plus the retired one are exactly the
  // next cycle's, and one allocation per cycle is kept.
  logic [ENTRIES-1:0] free_next;

  always_comb begin
    free_next = is_free;
    if (alloc_valid) begin
      free_next[alloc_index] = 1'b0;
    end
    if (done_sel[IN_INDEX_W]) begin
      free_next[done_sel[IN_INDEX_W-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_sel <= {1'b1, IN_INDEX_W'(0)};
    end else begin
      free_sel <= lowest(free_next);
    end
  end

  // ---------------------------------------------------------------------------
  // CLOCK REQUESTS
  // ---------------------------------------------------------------------------
  // An entry is written when an event names its index or when one of its own
  // drain conditions holds. Neither waits for the next-state logic.
  typedef enum int {
    EV_ALLOC,
    EV_APPEND,
    EV_RECHECK,
    EV_RECHECK_RESULT,
    EV_LINK_RSP,
    EV_FAB_REQ,
    EV_LINK_WRITE,
    EV_LINK_CANCEL,
    EV_DONE,
    EV_FAB_WRITE,
    EV_FAB_RSP,
    EV_FAB_JOB,
    EV_FAB_DONE,
    EV_SEND,
    EV_LINK_DONE,
    EV_MOVE,
    EV_FILTER,
    EV_FILTER_RSP,
    EV_RETIRE,
    EV_WAKE_REQ,
    EV_WAKE_ACK,
    EVENTS
  } event_e;

  logic [    EVENTS-1:0] event_valid;
  logic [IN_INDEX_W-1:0] event_index [EVENTS];
  logic [   ENTRIES-1:0] event_hit;
  logic [   ENTRIES-1:0] drain;

  always_comb begin
    event_valid[EV_ALLOC] = alloc_valid;
    event_index[EV_ALLOC] = alloc_index;
    event_valid[EV_APPEND] = alloc_valid && alloc_park && !alloc_tail_is_ack;
    event_index[EV_APPEND] = alloc_tail_index;
    event_valid[EV_RECHECK] = recheck_issue;
    event_index[EV_RECHECK] = search_sel[IN_INDEX_W-1:0];
    event_valid[EV_RECHECK_RESULT] = recheck_wait_q;
    event_index[EV_RECHECK_RESULT] = recheck_index_q;
    event_valid[EV_LINK_RSP] = req_link_rsp && link_rsp_ready;
    event_index[EV_LINK_RSP] = link_rsp_sel[IN_INDEX_W-1:0];
    event_valid[EV_FAB_REQ] = fab_req_sel[IN_INDEX_W] && fab_req_ready;
    event_index[EV_FAB_REQ] = fab_req_sel[IN_INDEX_W-1:0];
    event_valid[EV_LINK_WRITE] = link_write_ok;
    event_index[EV_LINK_WRITE] = link_write_tag.index;
    event_valid[EV_LINK_CANCEL] = link_cancel_ok;
    event_index[EV_LINK_CANCEL] = link_rsp_tag.index;
    event_valid[EV_DONE] = done_ok;
    event_index[EV_DONE] = done_index;
    event_valid[EV_FAB_WRITE] = fab_write_mine;
    event_index[EV_FAB_WRITE] = fab_write_tag.index;
    event_valid[EV_FAB_RSP] = fab_rsp_mine;
    event_index[EV_FAB_RSP] = fab_rsp_tag.index;
    event_valid[EV_FAB_JOB] = fab_job_sel[IN_INDEX_W] && fab_job_ready;
    event_index[EV_FAB_JOB] = fab_job_sel[IN_INDEX_W-1:0];
    event_valid[EV_FAB_DONE] = fab_done_valid;
    event_index[EV_FAB_DONE] = fab_done_index;
    event_valid[EV_SEND] = send_accept;
    event_index[EV_SEND] = send_sel[IN_INDEX_W-1:0];
    event_valid[EV_LINK_DONE] = link_done_valid && link_done_buffer == BUF_REQ;
    event_index[EV_LINK_DONE] = link_done_index;
    event_valid[EV_MOVE] = move_valid || pin_drop_valid;
    event_index[EV_MOVE] = move_req_index;
    event_valid[EV_FILTER] = filter_accept;
    event_index[EV_FILTER] = filter_index;
    event_valid[EV_FILTER_RSP] = filter_rsp_mine;
    event_index[EV_FILTER_RSP] = filter_rsp_index;
    event_valid[EV_RETIRE] = done_sel[IN_INDEX_W];
    event_index[EV_RETIRE] = done_sel[IN_INDEX_W-1:0];
    event_valid[EV_WAKE_REQ] = done_sel[IN_INDEX_W] && done_entry.in_cam && done_entry.has_next;
    event_index[EV_WAKE_REQ] = done_entry.next;
    event_valid[EV_WAKE_ACK] = ack_retire_valid && ack_retire_has_next;
    event_index[EV_WAKE_ACK] = ack_retire_next;
  end

  always_comb begin
    event_hit = '0;
    for (int e = 0; e < EVENTS; e++) begin
      if (event_valid[e]) begin
        event_hit[event_index[e]] = 1'b1;
      end
    end
  end

  // A group's clock request covers every event that may touch it, and is
  // decoded from registered picks, queue heads and pipeline stages, so a
  // port's ready never reaches a clock gate. Messages that arrive from other
  // units ask for the clock of the entry their tag names.
  typedef enum int {
    CK_ALLOC,
    CK_RECHECK,
    CK_RECHECK_RESULT,
    CK_LINK_RSP,
    CK_FAB_REQ,
    CK_LINK_WRITE,
    CK_LINK_CANCEL,
    CK_DONE,
    CK_FAB_WRITE,
    CK_FAB_RSP,
    CK_FAB_JOB,
    CK_FAB_DONE,
    CK_SEND,
    CK_LINK_DONE,
    CK_MOVE,
    CK_WRITE,
    CK_CHECK,
    CK_FILTER_RSP,
    CK_RETIRE,
    CK_WAKE_REQ,
    CK_WAKE_ACK,
    CLOCKS
  } clock_e;

  logic [    CLOCKS-1:0] clock_valid;
  logic [IN_INDEX_W-1:0] clock_index  [CLOCKS];
  logic [    GROUPS-1:0] group_event;
  logic [    GROUPS-1:0] group_append;

  always_comb begin
    clock_valid[CK_ALLOC] = alloc_valid;
    clock_index[CK_ALLOC] = alloc_index;
    clock_valid[CK_RECHECK] = search_sel[IN_INDEX_W];
    clock_index[CK_RECHECK] = search_sel[IN_INDEX_W-1:0];
    clock_valid[CK_RECHECK_RESULT] = recheck_wait_q;
    clock_index[CK_RECHECK_RESULT] = recheck_index_q;
    clock_valid[CK_LINK_RSP] = pick_q[PORT_LINK_RSP][IN_INDEX_W];
    clock_index[CK_LINK_RSP] = pick_q[PORT_LINK_RSP][IN_INDEX_W-1:0];
    clock_valid[CK_FAB_REQ] = fab_req_sel[IN_INDEX_W];
    clock_index[CK_FAB_REQ] = fab_req_sel[IN_INDEX_W-1:0];
    clock_valid[CK_LINK_WRITE] = link_write_seen && link_write_tag.space == TAG_IN;
    clock_index[CK_LINK_WRITE] = link_write_tag.index;
    clock_valid[CK_LINK_CANCEL] = link_rsp_seen && link_rsp_tag.space == TAG_IN;
    clock_index[CK_LINK_CANCEL] = link_rsp_tag.index;
    clock_valid[CK_DONE] = done_valid;
    clock_index[CK_DONE] = done_index;
    clock_valid[CK_FAB_WRITE] = fab_write_head && fab_write_tag.space == TAG_IN;
    clock_index[CK_FAB_WRITE] = fab_write_tag.index;
    clock_valid[CK_FAB_RSP] = fab_rsp_seen && fab_rsp_tag.space == TAG_IN;
    clock_index[CK_FAB_RSP] = fab_rsp_tag.index;
    clock_valid[CK_FAB_JOB] = fab_job_sel[IN_INDEX_W];
    clock_index[CK_FAB_JOB] = fab_job_sel[IN_INDEX_W-1:0];
    clock_valid[CK_FAB_DONE] = fab_done_pending;
    clock_index[CK_FAB_DONE] = fab_done_index;
    clock_valid[CK_SEND] = send_sel[IN_INDEX_W];
    clock_index[CK_SEND] = send_sel[IN_INDEX_W-1:0];
    clock_valid[CK_LINK_DONE] = link_done_pending && link_done_buffer == BUF_REQ;
    clock_index[CK_LINK_DONE] = link_done_index;
    clock_valid[CK_MOVE] = move_sel[IN_INDEX_W];
    clock_index[CK_MOVE] = move_sel[IN_INDEX_W-1:0];
    clock_valid[CK_WRITE] = write_sel[IN_INDEX_W];
    clock_index[CK_WRITE] = write_sel[IN_INDEX_W-1:0];
    clock_valid[CK_CHECK] = check_sel[IN_INDEX_W];
    clock_index[CK_CHECK] = check_sel[IN_INDEX_W-1:0];
    clock_valid[CK_FILTER_RSP] = filter_rsp_mine;
    clock_index[CK_FILTER_RSP] = filter_rsp_index;
    clock_valid[CK_RETIRE] = done_sel[IN_INDEX_W];
    clock_index[CK_RETIRE] = done_sel[IN_INDEX_W-1:0];
    clock_valid[CK_WAKE_REQ] = event_valid[EV_WAKE_REQ];
    clock_index[CK_WAKE_REQ] = event_index[EV_WAKE_REQ];
    clock_valid[CK_WAKE_ACK] = event_valid[EV_WAKE_ACK];
    clock_index[CK_WAKE_ACK] = event_index[EV_WAKE_ACK];
  end

  // the tail that a parked request joins is one of the registered CAM hits
  always_comb begin
    group_event = '0;
    for (int c = 0; c < CLOCKS; c++) begin
      if (clock_valid[c]) begin
        group_event[GROUP_W'(clock_index[c]>>GROUP_SHIFT)] = 1'b1;
      end
    end
    for (int g = 0; g < GROUPS; g++) begin
      group_append[g] = |alloc_tail_hits[g*GROUP_ENTRIES+:GROUP_ENTRIES];
    end
  end

  // A release is matched against the export tag in the next-state logic, and
  // every parked entry asks for its clock on any release.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      req_state_e st;
      st = entry_q[i].state;
      unique case (st)
        RQ_XS_PARK: drain[i] = release_valid;
        RQ_ERR_RSP, RQ_RD_ERR_RSP, RQ_WB_COMP, RQ_WB_PULL, RQ_WB_DATA_WAIT:
        drain[i] = !socket_usable[entry_q[i].socket];
        RQ_RD_WAIT: drain[i] = entry_q[i].done_seen && entry_q[i].data_seen;
        RQ_RD_ERR_RELEASE, RQ_WB_WRITE, RQ_WB_RELEASE, RQ_WB_CANCEL_RELEASE:
        drain[i] = !entry_q[i].pinned;
        default: drain[i] = 1'b0;
      endcase
    end
  end

  assign touch = event_hit | drain;

  // ---------------------------------------------------------------------------
  // GATED ENTRY FLOPS
  // ---------------------------------------------------------------------------
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    req_entry_t group_q[GROUP_ENTRIES];

    assign group_req[g] = !rst_n || group_event[g] || group_append[g] ||
                          |drain[g*GROUP_ENTRIES+:GROUP_ENTRIES];

    always_ff @(posedge group_clk[g]) begin
      for (int j = 0; j < GROUP_ENTRIES; j++) begin
        if (!rst_n) begin
          group_q[j].state    <= RQ_FREE;
          group_q[j].in_cam   <= 1'b0;
          group_q[j].has_next <= 1'b0;
        end else if (touch[g*GROUP_ENTRIES+j]) begin
          group_q[j] <= entry_d[g*GROUP_ENTRIES+j];
        end
      end
    end

    for (genvar j = 0; j < GROUP_ENTRIES; j++) begin : g_entry
      assign entry_q[g*GROUP_ENTRIES+j] = group_q[j];
    end
  end

endmodule
