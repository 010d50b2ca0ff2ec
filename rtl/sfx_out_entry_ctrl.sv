// Next state of every outbound entry from the events of one cycle.
module sfx_out_entry_ctrl
  import sfx_pkg::*;
  import sfx_out_pkg::*;
(
    input out_info_t info_q[OUT_ENTRIES],
    input out_ctrl_t ctrl_q[OUT_ENTRIES],

    // ALLOCATION AND RETIREMENT
    input out_alloc_t  alloc,
    input out_retire_t retire,

    // FABRIC EVENTS
    input logic       comp_ack_valid,
    input out_index_t comp_ack_entry,
    input logic       wb_pop_valid,
    input out_index_t wb_pop_entry,
    input logic       wb_pop_beat,
    input logic       wb_pop_cancel,

    // LINK EVENTS
    input logic                  link_rsp_valid,
    input out_index_t            link_rsp_entry,
    input logic       [OP_W-1:0] link_rsp_op,
    input tag_t                  link_rsp_src_tag,
    input logic                  link_dat_valid,
    input out_index_t            link_dat_entry,
    input logic                  link_dat_beat,
    input grant_e                link_dat_grant,

    // CROSSING SNOOP
    input logic             take_valid,
    input out_index_t       take_entry,
    input socket_t          take_socket,
    input tag_t             take_tag,
    input logic       [1:0] take_meta,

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

    // DRAIN
    input logic [OUT_ENTRIES-1:0] dead,        // home link not usable
    input logic [OUT_ENTRIES-1:0] snoop_dead,  // link of the snoop data not usable
    input logic [OUT_ENTRIES-1:0] link_hold,   // buffer read by the link data engine

    output logic      info_write[OUT_ENTRIES],
    output out_info_t info_next,
    output out_ctrl_t ctrl_next [OUT_ENTRIES]
);

  assign info_next = alloc.info;

  always_comb begin
    for (int e = 0; e < OUT_ENTRIES; e++) begin
      out_ctrl_t c;
      out_index_t index;
      logic took;

      index = OUT_INDEX_W'(e);
      c = ctrl_q[e];
      info_write[e] = alloc.valid && alloc.entry == index;

      // RETIRE AND HAND-OVER
      if (retire.valid && retire.entry == index) c = '0;
      if (retire.valid && retire.next_valid && retire.next == index) begin
        c.state = info_q[e].is_wb ? OS_WB_GO : OS_RD_ISSUE;
        c.tail  = retire.tail;
      end

      // ALLOCATION AND WAKE-LIST JOIN
      if (alloc.valid && alloc.entry == index) begin
        c = '0;
        if (alloc.park) c.state = OS_PARKED;
        else if (alloc.info.is_wb) c.state = OS_WB_GO;
        else c.state = OS_RD_ISSUE;
      end
      if (alloc.valid && alloc.park && alloc.tail == index) begin
        c.next_valid = 1'b1;
        c.next       = alloc.entry;
      end
      if (alloc.valid && alloc.park && alloc.owner == index) c.tail = alloc.entry;

      // CROSSING SNOOP TAKES THE DATA
      took = take_valid && take_entry == index;
      if (took) begin
        c.stale         = 1'b1;
        c.snoop_pending = 1'b1;
        c.snoop_socket  = take_socket;
        c.snoop_tag     = take_tag;
        c.snoop_meta    = take_meta;
      end

      // REQUESTER COMPACK
      if (comp_ack_valid && comp_ack_entry == index) begin
        c.state = c.home_txn ? OS_RD_COMP_ACK : OS_DONE;
      end

      // WRITEBACK DATA FROM THE AGENT
      if (wb_pop_valid && wb_pop_entry == index) begin
        if (wb_pop_cancel) begin
          c.state = OS_DONE;
        end else begin
          c.beats[wb_pop_beat] = 1'b1;
          if (c.beats == 2'b11) c.state = c.drop_data ? OS_DONE : OS_WB_ISSUE;
        end
      end

      // LINK RESPONSES
      if (link_rsp_valid && link_rsp_entry == index) begin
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
            c.pull_tag = link_rsp_src_tag;
            c.state    = c.stale ? OS_WB_CANCEL : OS_WB_SEND;
          end
          default: begin
            c.home_txn = 1'b0;
            c.state    = OS_DONE;
          end
        endcase
      end

      // READ DATA
      if (link_dat_valid && link_dat_entry == index) begin
        c.beats[link_dat_beat] = 1'b1;
        c.grant = link_dat_grant;
        if (link_dat_grant == GRANT_ERR) c.err = 1'b1;
        if (c.beats == 2'b11) c.state = OS_RD_DELIVER;
      end

      // SENDS
      if (link_req_pick_valid && link_req_pick_entry == index) begin
        c.home_txn = 1'b1;
        c.state    = (c.state == OS_RD_ISSUE) ? OS_RD_WAIT : OS_WB_PULL_WAIT;
      end
      if (link_rsp_pick_valid && link_rsp_pick_entry == index) begin
        c.state = (c.state == OS_RD_COMP_ACK) ? OS_DONE : OS_WB_COMP_WAIT;
      end
      if (fab_rsp_pick_valid && fab_rsp_pick_entry == index) begin
        if (ctrl_q[e].state == OS_RD_ERR_COMP || dead[e]) begin
          c.state = OS_DONE;
        end else begin
          c.state = OS_WB_DATA_WAIT;
        end
      end
      if (fab_dat_done_valid && fab_dat_done_entry == index) c.state = OS_RD_ACK_WAIT;
      if (link_dat_done_valid && link_dat_done_entry == index) begin
        if (link_dat_done_snoop) c.snoop_pending = 1'b0;
        else c.state = OS_WB_COMP_WAIT;
      end

      // DRAIN
      // Entries that wait on a dead link finish with an error. A read not yet
      // sent is a new request and gets ErrComp, a read already sent drains
      // with poisoned data. An entry whose buffer the link data engine is
      // reading waits until the read is done.
      if (dead[e] && !link_hold[e]) begin
        case (c.state)
          OS_RD_ISSUE: begin
            c.home_txn = 1'b0;
            c.state    = OS_RD_ERR_COMP;
          end
          OS_RD_WAIT: begin
            c.err      = 1'b1;
            c.home_txn = 1'b0;
            c.state    = OS_RD_DELIVER;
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
      if (snoop_dead[e] && !link_hold[e] && !took) c.snoop_pending = 1'b0;

      ctrl_next[e] = c;
    end
  end

endmodule
