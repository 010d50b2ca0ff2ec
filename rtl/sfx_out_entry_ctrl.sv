// Next state of every outbound entry from the events of one cycle.
module sfx_out_entry_ctrl
  import sfx_pkg::*;
  import sfx_out_pkg::*;
#(
    parameter int ENTRIES = OUT_ENTRIES
) (
    input out_info_t info_q[ENTRIES],
    input out_ctrl_t ctrl_q[ENTRIES],

    // ALLOCATION AND RETIREMENT
    input out_alloc_t  alloc,
    input out_retire_t retire,

    // FABRIC EVENTS
    input logic       comp_ack_valid,
    input out_index_t comp_ack_entry,
    input logic       wb_push_valid,
    input out_index_t wb_push_entry,
    input logic       wb_push_beat,
    input logic       wb_push_cancel,
    input logic       wb_pop_valid,
    input out_index_t wb_pop_entry,
    input logic       wb_pop_beat,
    input logic       wb_pop_cancel,

    // LINK EVENTS
    input logic                  link_rsp_valid,
    input out_index_t            link_rsp_entry,
    input logic       [OP_W-1:0] link_rsp_op,
    input logic                  link_dat_valid,
    input out_index_t            link_dat_entry,
    input logic                  link_dat_beat,
    input grant_e                link_dat_grant,

    // CROSSING SNOOP
    input logic         take_valid,
    input out_index_t   take_entry,
    input socket_t      take_socket,
    input search_hand_e take_hand,

    // SENDS
    input logic       link_req_pick_valid,
    input out_index_t link_req_pick_entry,
    input logic       link_rsp_pick_valid,
    input out_index_t link_rsp_pick_entry,
    input logic       fab_rsp_pick_valid,
    input out_index_t fab_rsp_pick_entry,
    input logic       fab_dat_done_valid,
    input out_index_t fab_dat_done_entry,
    input logic       link_dat_done_valid,
    input out_index_t link_dat_done_entry,
    input logic       link_dat_done_snoop,

    // CLOCK REQUESTS
    input logic alloc_may_join,  // this cycle's allocation may join a wake list
    input logic link_req_room,
    input logic link_rsp_room,
    input logic fab_rsp_room,
    input logic fab_dat_ending,  // the fabric data engine may finish its entry
    input logic link_dat_ending, // the link data engine may finish its entry

    // DRAIN
    input logic [ENTRIES-1:0] dead,             // home link not usable
    input logic [ENTRIES-1:0] snoop_dead,       // link of the snoop data not usable
    input logic [ENTRIES-1:0] link_hold,        // buffer read by the link data engine
    input logic [ENTRIES-1:0] link_req_offered, // read request offered to the link

    output logic                    info_write [ENTRIES],
    output logic      [ENTRIES-1:0] entry_touch,           // entry may change, input events aside
    output out_info_t               info_next,
    output out_ctrl_t               ctrl_next  [ENTRIES]
);

  // EVENT DECODE
  // Each event names one entry, so it is decoded once here and every entry
  // reads its own bit.
  logic [ENTRIES-1:0] retire_hit;
  logic [ENTRIES-1:0] handover_hit;
  logic [ENTRIES-1:0] alloc_hit;
  logic [ENTRIES-1:0] join_hit;
  logic [ENTRIES-1:0] owner_hit;
  logic [ENTRIES-1:0] take_hit;
  logic [ENTRIES-1:0] comp_ack_hit;
  logic [ENTRIES-1:0] wb_push_hit;
  logic [ENTRIES-1:0] wb_pop_hit;
  logic [ENTRIES-1:0] link_rsp_hit;
  logic [ENTRIES-1:0] link_dat_hit;
  logic [ENTRIES-1:0] link_req_pick_hit;
  logic [ENTRIES-1:0] link_rsp_pick_hit;
  logic [ENTRIES-1:0] fab_rsp_pick_hit;
  logic [ENTRIES-1:0] fab_dat_done_hit;
  logic [ENTRIES-1:0] link_dat_done_hit;

  function automatic logic [ENTRIES-1:0] decode(logic valid, out_index_t index);
    return ENTRIES'(valid) << index;
  endfunction

  assign retire_hit = decode(retire.valid, retire.entry);
  assign handover_hit = decode(retire.valid && retire.next_valid, retire.next);
  assign alloc_hit = decode(alloc.valid, alloc.entry);
  assign join_hit = decode(alloc.valid && alloc.park, alloc.tail);
  assign owner_hit = decode(alloc.valid && alloc.park, alloc.owner);
  assign take_hit = decode(take_valid, take_entry);
  assign comp_ack_hit = decode(comp_ack_valid, comp_ack_entry);
  assign wb_push_hit = decode(wb_push_valid, wb_push_entry);
  assign wb_pop_hit = decode(wb_pop_valid, wb_pop_entry);
  assign link_rsp_hit = decode(link_rsp_valid, link_rsp_entry);
  assign link_dat_hit = decode(link_dat_valid, link_dat_entry);
  assign link_req_pick_hit = decode(link_req_pick_valid, link_req_pick_entry);
  assign link_rsp_pick_hit = decode(link_rsp_pick_valid, link_rsp_pick_entry);
  assign fab_rsp_pick_hit = decode(fab_rsp_pick_valid, fab_rsp_pick_entry);
  assign fab_dat_done_hit = decode(fab_dat_done_valid, fab_dat_done_entry);
  assign link_dat_done_hit = decode(link_dat_done_valid, link_dat_done_entry);

  assign info_next = alloc.info;

  // CLOCK REQUESTS
  // Taken from flops through a short decode. Where an event comes out of a
  // long pick, the clock runs whenever the event can happen: an entry that
  // waits for a sender with room, the entry of a data engine on its last
  // beat, and while an allocation may join a wake list, every active entry
  // (a possible owner) and every entry that ends a list (a possible tail).
  // The input events request their clock at the top.
  logic [ENTRIES-1:0] send_ready;
  logic [ENTRIES-1:0] join_ready;
  logic [ENTRIES-1:0] fab_dat_end_hit;
  logic [ENTRIES-1:0] link_dat_end_hit;

  assign fab_dat_end_hit  = decode(fab_dat_ending, fab_dat_done_entry);
  assign link_dat_end_hit = decode(link_dat_ending, link_dat_done_entry);

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      out_state_e state;
      state = ctrl_q[e].state;
      join_ready[e] = alloc_may_join && state != OS_FREE &&
          (state != OS_PARKED || !ctrl_q[e].next_valid);
      send_ready[e] = (link_req_room && (state == OS_RD_ISSUE || state == OS_WB_ISSUE)) ||
          (link_rsp_room && (state == OS_RD_COMP_ACK || state == OS_WB_CANCEL)) ||
          (fab_rsp_room && (state == OS_WB_GO || state == OS_RD_ERR_COMP));
      entry_touch[e] = retire_hit[e] || handover_hit[e] || alloc_hit[e] || join_ready[e] ||
          take_hit[e] || send_ready[e] || fab_dat_end_hit[e] || link_dat_end_hit[e] ||
          (dead[e] && !link_hold[e]) ||
          (snoop_dead[e] && !link_hold[e] && (ctrl_q[e].snoop_pending || ctrl_q[e].snoop_held));
    end
  end

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      out_ctrl_t c;
      logic took;

      c = ctrl_q[e];
      info_write[e] = alloc_hit[e];

      // RETIRE AND HAND-OVER
      if (retire_hit[e]) c = '0;
      if (handover_hit[e]) begin
        c.state = info_q[e].is_wb ? OS_WB_GO : OS_RD_ISSUE;
        c.tail  = retire.tail;
      end

      // ALLOCATION AND WAKE-LIST JOIN
      if (alloc_hit[e]) begin
        c = '0;
        if (alloc.park) c.state = OS_PARKED;
        else if (alloc.info.is_wb) c.state = OS_WB_GO;
        else c.state = OS_RD_ISSUE;
      end
      if (join_hit[e]) begin
        c.next_valid = 1'b1;
        c.next       = alloc.entry;
      end
      if (owner_hit[e]) c.tail = alloc.entry;

      // CROSSING SNOOP TAKES THE DATA
      // A release finds its data gone when the snoop's link was lost in the
      // search cycle, and then leaves the entry as it is.
      took = take_hit[e];
      if (took) begin
        unique case (take_hand)
          HAND_AT_ONCE, HAND_HOLD: begin
            c.stale         = 1'b1;
            c.snoop_pending = take_hand == HAND_AT_ONCE;
            c.snoop_held    = take_hand == HAND_HOLD;
            c.snoop_socket  = take_socket;
          end
          default: begin
            if (c.snoop_held) c.snoop_pending = take_hand == HAND_SEND;
            c.snoop_held = 1'b0;
          end
        endcase
      end

      // REQUESTER COMPACK
      if (comp_ack_hit[e]) begin
        c.state = c.home_txn ? OS_RD_COMP_ACK : OS_DONE;
      end

      // WRITEBACK DATA FROM THE AGENT
      if (wb_push_hit[e]) begin
        if (wb_push_cancel) c.wb_pushed = 2'b11;
        else c.wb_pushed[wb_push_beat] = 1'b1;
      end
      if (wb_pop_hit[e]) begin
        if (wb_pop_cancel) begin
          c.state = OS_DONE;
        end else begin
          c.beats[wb_pop_beat] = 1'b1;
          if (c.beats == 2'b11) c.state = c.drop_data ? OS_DONE : OS_WB_ISSUE;
        end
      end

      // LINK RESPONSES
      if (link_rsp_hit[e]) begin
        case (link_rsp_op)
          LRSP_ERR_COMP: begin
            if (c.state == OS_RD_WAIT) begin
              c.home_txn = 1'b0;
              c.state    = OS_RD_ERR_COMP;
            end else begin
              c.home_txn = 1'b0;
              c.state    = OS_DONE;
            end
          end
          LRSP_WB_PULL: begin
            c.state = c.stale ? OS_WB_CANCEL : OS_WB_SEND;
          end
          default: begin
            c.home_txn = 1'b0;
            c.state    = OS_DONE;
          end
        endcase
      end

      // READ DATA
      if (link_dat_hit[e]) begin
        c.beats[link_dat_beat] = 1'b1;
        c.grant = link_dat_grant;
        if (link_dat_grant == GRANT_ERR) c.err = 1'b1;
        if (c.beats == 2'b11) c.state = OS_RD_DELIVER;
      end

      // SENDS
      if (link_req_pick_hit[e]) begin
        c.home_txn = 1'b1;
        c.state    = (c.state == OS_RD_ISSUE) ? OS_RD_WAIT : OS_WB_PULL_WAIT;
      end
      if (link_rsp_pick_hit[e]) begin
        c.state = (c.state == OS_RD_COMP_ACK) ? OS_DONE : OS_WB_COMP_WAIT;
      end
      if (fab_rsp_pick_hit[e]) begin
        if (ctrl_q[e].state == OS_RD_ERR_COMP || dead[e]) begin
          c.state = OS_DONE;
        end else begin
          c.state = OS_WB_DATA_WAIT;
        end
      end
      if (fab_dat_done_hit[e]) c.state = OS_RD_ACK_WAIT;
      if (link_dat_done_hit[e]) begin
        if (link_dat_done_snoop) c.snoop_pending = 1'b0;
        else c.state = OS_WB_COMP_WAIT;
      end

      // DRAIN
      // Entries that wait on a dead link finish with an error. A read whose
      // request the link never saw is a new request and gets ErrComp, even
      // when it was picked and queued. A read offered to the link drains
      // with poisoned data. An entry whose buffer the link data engine is
      // reading waits until the read is done.
      if (dead[e] && !link_hold[e]) begin
        case (c.state)
          OS_RD_ISSUE: begin
            c.home_txn = 1'b0;
            c.state    = OS_RD_ERR_COMP;
          end
          OS_RD_WAIT: begin
            c.home_txn = 1'b0;
            if (link_req_offered[e]) begin
              c.err     = 1'b1;
              c.drained = 1'b1;
              c.state   = OS_RD_DELIVER;
            end else begin
              c.state = OS_RD_ERR_COMP;
            end
          end
          OS_RD_DELIVER, OS_RD_ACK_WAIT: c.home_txn = 1'b0;
          OS_RD_COMP_ACK: begin
            c.home_txn = 1'b0;
            c.state    = OS_DONE;
          end
          OS_WB_DATA_WAIT: c.drop_data = 1'b1;
          OS_WB_ISSUE, OS_WB_PULL_WAIT, OS_WB_SEND, OS_WB_CANCEL, OS_WB_COMP_WAIT: begin
            c.home_txn = 1'b0;
            c.state    = OS_DONE;
          end
          default: ;
        endcase
      end
      if (snoop_dead[e] && !link_hold[e] && !took) begin
        c.snoop_pending = 1'b0;
        c.snoop_held    = 1'b0;
      end

      ctrl_next[e] = c;
    end
  end

endmodule
