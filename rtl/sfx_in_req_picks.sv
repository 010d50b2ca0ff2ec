// Inbound request entry picks: every port, the free entry and retirement, one cycle ahead.
module sfx_in_req_picks
  import sfx_pkg::*;
  import sfx_in_pkg::*;
#(
    parameter int ENTRIES = IN_ENTRIES
) (
    input logic                         clk,
    input logic                         rst_n,
    input req_entry_t                   entry_q      [ENTRIES],
    input logic       [MAX_SOCKETS-1:0] socket_usable,

    // ENTRIES ABOUT TO WANT A PORT
    input logic                  alloc_valid,
    input logic [IN_INDEX_W-1:0] alloc_index,
    input logic                  alloc_direct,   // allocated straight into an issue state
    input logic                  alloc_wb,
    input logic                  fab_head_data,  // home data at the fabric queue head
    input logic [IN_INDEX_W-1:0] fab_head_index,

    // PORT HANDSHAKES
    input logic                  recheck_issue,
    input logic                  fab_req_ready,
    input logic                  req_link_rsp,
    input logic                  link_rsp_ready,
    input logic                  send_accept,
    input logic                  fab_job_ready,
    input logic                  filter_accept,
    input logic                  filter_stall,
    input logic                  filter_is_write,
    input logic [IN_INDEX_W-1:0] filter_index,
    input logic                  move_taken,
    input logic                  move_stall,
    input logic [IN_INDEX_W-1:0] move_req_index,

    // PICKS
    output logic [IN_INDEX_W:0] pick_q       [PORTS],
    output logic                link_rsp_live,         // the picked response is still wanted
    output logic                send_live,
    output logic [   PORTS-1:0] granted,
    output logic [IN_INDEX_W:0] free_sel,
    output logic [IN_INDEX_W:0] done_sel
);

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

  // ---------------------------------------------------------------------------
  // STATE CLASSES
  // ---------------------------------------------------------------------------
  logic [ENTRIES-1:0] want[PORTS];
  logic [ENTRIES-1:0] is_free;
  logic [ENTRIES-1:0] is_done;
  logic [ENTRIES-1:0] send_soon;
  logic [ENTRIES-1:0] fab_head_hit;

  assign fab_head_hit = fab_head_data ? ENTRIES'(1) << fab_head_index : '0;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      req_state_e st;
      logic usable;
      st = entry_q[i].state;
      usable = socket_usable[entry_q[i].socket];
      is_free[i] = st == RQ_FREE;
      is_done[i] = st == RQ_DONE;
      want[PORT_SEARCH][i] = st == RQ_XS_SEARCH || st == RQ_WB_SEARCH;
      want[PORT_FAB_REQ][i] = st == RQ_RD_ISSUE || st == RQ_WB_REQ;
      // a response to a socket whose link went down is withdrawn, even while stalled
      want[PORT_LINK_RSP][i] = usable && (st == RQ_ERR_RSP || st == RQ_RD_ERR_RSP ||
                                          st == RQ_WB_PULL || st == RQ_WB_COMP);
      want[PORT_SEND][i] = st == RQ_RD_SEND;
      send_soon[i] = st == RQ_RD_WAIT && entry_q[i].done_seen &&
                     (entry_q[i].data_seen || (entry_q[i].data_beat0 && fab_head_hit[i]));
      want[PORT_FAB_JOB][i] = st == RQ_RD_FWD || st == RQ_WB_SEND || st == RQ_WB_CANCEL_SEND;
      want[PORT_WRITE][i] = entry_q[i].pinned && (st == RQ_RD_ERR_RELEASE || st == RQ_WB_WRITE);
      want[PORT_CHECK][i] = st == RQ_WB_CHECK;
      want[PORT_MOVE][i] = st == RQ_RD_MOVE ||
                           (entry_q[i].pinned && (st == RQ_WB_RELEASE || st == RQ_WB_CANCEL_RELEASE));
    end
  end

  // ---------------------------------------------------------------------------
  // PORT PICKS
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
  logic [PORTS-1:0] pick_live;
  logic [IN_INDEX_W-1:0] pointer_q[PORTS];
  logic [PORTS-1:0] stalled;  // offered on an output and not taken
  logic [IN_INDEX_W-1:0] granted_index[PORTS];
  logic [ENTRIES-1:0] soon[PORTS];  // wants the port from the next cycle on
  logic [IN_INDEX_W:0] pick_next[PORTS];

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      soon[p] = '0;
    end
    soon[PORT_SEND] = send_soon;
    if (alloc_valid && alloc_direct) begin
      if (alloc_wb) begin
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
                               want[PORT_LINK_RSP][pick_q[PORT_LINK_RSP][IN_INDEX_W-1:0]];
    pick_live[PORT_SEND] = pick_q[PORT_SEND][IN_INDEX_W] &&
                           want[PORT_SEND][pick_q[PORT_SEND][IN_INDEX_W-1:0]];
    for (int p = 0; p < PORTS; p++) begin
      pick_next[p] =
          rotate((want[p] | soon[p]) & ~(pick_live[p] ? one_hot(pick_q[p]) : '0), pointer_q[p]);
    end
  end

  assign link_rsp_live = pick_live[PORT_LINK_RSP];
  assign send_live     = pick_live[PORT_SEND];

  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (!rst_n) begin
        pick_q[p] <= '0;
      end else if (!pick_live[p] || granted[p]) begin
        pick_q[p] <= pick_next[p];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      granted_index[p] = pick_q[p][IN_INDEX_W-1:0];
    end
    granted[PORT_SEARCH]      = recheck_issue;
    granted[PORT_FAB_REQ]     = pick_q[PORT_FAB_REQ][IN_INDEX_W] && fab_req_ready;
    granted[PORT_LINK_RSP]    = req_link_rsp && link_rsp_ready;
    granted[PORT_SEND]        = send_accept;
    granted[PORT_FAB_JOB]     = pick_q[PORT_FAB_JOB][IN_INDEX_W] && fab_job_ready;
    granted[PORT_WRITE]       = filter_accept && filter_is_write;
    granted_index[PORT_WRITE] = filter_index;
    granted[PORT_CHECK]       = filter_accept && !filter_is_write;
    granted_index[PORT_CHECK] = filter_index;
    granted[PORT_MOVE]        = move_taken;
    granted_index[PORT_MOVE]  = move_req_index;
    stalled                   = '0;
    stalled[PORT_FAB_REQ]     = pick_q[PORT_FAB_REQ][IN_INDEX_W] && !fab_req_ready;
    stalled[PORT_LINK_RSP]    = req_link_rsp && !link_rsp_ready;
    stalled[PORT_FAB_JOB]     = pick_q[PORT_FAB_JOB][IN_INDEX_W] && !fab_job_ready;
    stalled[PORT_WRITE]       = filter_stall && filter_is_write;
    stalled[PORT_CHECK]       = filter_stall && !filter_is_write;
    stalled[PORT_MOVE]        = move_stall;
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
  // RETIREMENT
  // ---------------------------------------------------------------------------
  // An entry in the done state retires in the cycle after its pick.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_sel <= '0;
    end else begin
      done_sel <= lowest(is_done & ~one_hot(done_sel));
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

endmodule
