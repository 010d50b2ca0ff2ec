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

  // ---------------------------------------------------------------------------
  // PICKS
  // ---------------------------------------------------------------------------
  logic [IN_INDEX_W:0] pick_q        [PORTS];
  logic                link_rsp_live;
  logic                send_live;
  logic [   PORTS-1:0] granted;
  logic [IN_INDEX_W:0] done_sel;
  logic                move_taken;

  assign move_taken = move_valid || pin_drop_valid;

  sfx_in_req_picks #(
      .ENTRIES(ENTRIES)
  ) u_picks (
      .clk(clk),
      .rst_n(rst_n),
      .entry_q(entry_q),
      .socket_usable(socket_usable),
      .alloc_valid(alloc_valid),
      .alloc_index(alloc_index),
      .alloc_direct(!alloc_not_home && !alloc_park && !alloc_xs_busy),
      .alloc_wb(alloc_msg.op == OP_W'(LREQ_WB)),
      .fab_head_data(fab_write_head && fab_write_tag.space == TAG_IN && fab_write.op == FDAT_DATA),
      .fab_head_index(fab_write_tag.index),
      .recheck_issue(recheck_issue),
      .fab_req_ready(fab_req_ready),
      .req_link_rsp(req_link_rsp),
      .link_rsp_ready(link_rsp_ready),
      .send_accept(send_accept),
      .fab_job_ready(fab_job_ready),
      .filter_accept(filter_accept),
      .filter_stall(filter_stall),
      .filter_is_write(filter_is_write),
      .filter_index(filter_index),
      .move_taken(move_taken),
      .move_stall(move_stall),
      .move_req_index(move_req_index),
      .pick_q(pick_q),
      .link_rsp_live(link_rsp_live),
      .send_live(send_live),
      .granted(granted),
      .free_sel(free_sel),
      .done_sel(done_sel)
  );

  assign search_sel   = pick_q[PORT_SEARCH];
  assign fab_req_sel  = pick_q[PORT_FAB_REQ];
  assign link_rsp_sel = {link_rsp_live, pick_q[PORT_LINK_RSP][IN_INDEX_W-1:0]};
  assign send_sel     = {send_live, pick_q[PORT_SEND][IN_INDEX_W-1:0]};
  assign fab_job_sel  = pick_q[PORT_FAB_JOB];
  assign write_sel    = pick_q[PORT_WRITE];
  assign check_sel    = pick_q[PORT_CHECK];
  assign move_sel     = pick_q[PORT_MOVE];

  // ---------------------------------------------------------------------------
  // LINE CAM AND WAKE LISTS
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      cam_valid[i]    = entry_q[i].in_cam;
      cam_has_next[i] = entry_q[i].has_next;
      cam_next[i]     = entry_q[i].next;
      cam_addr[i]     = entry_q[i].addr;
      parked[i]       = entry_q[i].state == RQ_PARK;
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
  // WRITE ENABLES AND CLOCK REQUESTS
  // ---------------------------------------------------------------------------
  sfx_in_req_clocks #(
      .ENTRIES(ENTRIES)
  ) u_clocks (
      .rst_n            (rst_n),
      .entry_q          (entry_q),
      .socket_usable    (socket_usable),
      .release_valid    (release_valid),
      .group_req        (group_req),
      .touch            (touch),
      .pick_q           (pick_q),
      .granted          (granted),
      .done_sel         (done_sel),
      .alloc_valid      (alloc_valid),
      .alloc_index      (alloc_index),
      .alloc_append     (alloc_valid && alloc_park && !alloc_tail_is_ack),
      .alloc_tail_index (alloc_tail_index),
      .alloc_tail_hits  (alloc_tail_hits),
      .wake_req_valid   (done_sel[IN_INDEX_W] && done_entry.in_cam && done_entry.has_next),
      .wake_req_index   (done_entry.next),
      .wake_ack_valid   (ack_retire_valid && ack_retire_has_next),
      .wake_ack_index   (ack_retire_next),
      .recheck_wait_q   (recheck_wait_q),
      .recheck_index_q  (recheck_index_q),
      .fab_done_valid   (fab_done_valid),
      .fab_done_pending (fab_done_pending),
      .fab_done_index   (fab_done_index),
      .link_done_valid  (link_done_valid && link_done_buffer == BUF_REQ),
      .link_done_pending(link_done_pending && link_done_buffer == BUF_REQ),
      .link_done_index  (link_done_index),
      .link_write_seen  (link_write_seen && link_write_tag.space == TAG_IN),
      .link_write_ok    (link_write_ok),
      .link_write_index (link_write_tag.index),
      .link_rsp_seen    (link_rsp_seen && link_rsp_tag.space == TAG_IN),
      .link_cancel_ok   (link_cancel_ok),
      .link_rsp_index   (link_rsp_tag.index),
      .done_valid       (done_valid),
      .done_ok          (done_ok),
      .done_index       (done_index),
      .fab_write_head   (fab_write_head && fab_write_tag.space == TAG_IN),
      .fab_write_mine   (fab_write_mine),
      .fab_write_index  (fab_write_tag.index),
      .fab_rsp_seen     (fab_rsp_seen && fab_rsp_tag.space == TAG_IN),
      .fab_rsp_mine     (fab_rsp_mine),
      .fab_rsp_index    (fab_rsp_tag.index),
      .filter_index     (filter_index),
      .filter_rsp_mine  (filter_rsp_mine),
      .filter_rsp_index (filter_rsp_index)
  );

  // ---------------------------------------------------------------------------
  // GATED ENTRY FLOPS
  // ---------------------------------------------------------------------------
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    req_entry_t group_q[GROUP_ENTRIES];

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
