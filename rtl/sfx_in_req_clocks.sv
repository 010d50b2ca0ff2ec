// Inbound request entry write enables and the clock requests of their gated groups.
module sfx_in_req_clocks
  import sfx_pkg::*;
  import sfx_in_pkg::*;
#(
    parameter int ENTRIES = IN_ENTRIES
) (
    input  logic                         rst_n,
    input  req_entry_t                   entry_q      [ENTRIES],
    input  logic       [MAX_SOCKETS-1:0] socket_usable,
    input  logic                         release_valid,
    output logic       [     GROUPS-1:0] group_req,
    output logic       [    ENTRIES-1:0] touch,

    // PICKS AND GRANTS
    input logic [IN_INDEX_W:0] pick_q[PORTS],
    input logic [PORTS-1:0] granted,
    input logic [IN_INDEX_W:0] done_sel,

    // ALLOCATION, RETIREMENT AND WAKE
    input logic                  alloc_valid,
    input logic [IN_INDEX_W-1:0] alloc_index,
    input logic                  alloc_append,
    input logic [IN_INDEX_W-1:0] alloc_tail_index,
    input logic [   ENTRIES-1:0] alloc_tail_hits,   // registered CAM hits of the request
    input logic                  wake_req_valid,
    input logic [IN_INDEX_W-1:0] wake_req_index,
    input logic                  wake_ack_valid,
    input logic [IN_INDEX_W-1:0] wake_ack_index,

    // EXPORT SEARCH RESULT
    input logic                  recheck_wait_q,
    input logic [IN_INDEX_W-1:0] recheck_index_q,

    // DATA ENGINES
    input logic                  fab_done_valid,
    input logic                  fab_done_pending,
    input logic [IN_INDEX_W-1:0] fab_done_index,
    input logic                  link_done_valid,    // request buffer jobs only
    input logic                  link_done_pending,
    input logic [IN_INDEX_W-1:0] link_done_index,

    // INBOUND MESSAGES, REGISTERED
    input logic                  link_write_seen,   // arrivals tagged for a request entry
    input logic                  link_write_ok,
    input logic [IN_INDEX_W-1:0] link_write_index,
    input logic                  link_rsp_seen,
    input logic                  link_cancel_ok,
    input logic [IN_INDEX_W-1:0] link_rsp_index,
    input logic                  done_valid,
    input logic                  done_ok,
    input logic [IN_INDEX_W-1:0] done_index,
    input logic                  fab_write_head,
    input logic                  fab_write_mine,
    input logic [IN_INDEX_W-1:0] fab_write_index,
    input logic                  fab_rsp_seen,
    input logic                  fab_rsp_mine,
    input logic [IN_INDEX_W-1:0] fab_rsp_index,
    input logic [IN_INDEX_W-1:0] filter_index,
    input logic                  filter_rsp_mine,
    input logic [IN_INDEX_W-1:0] filter_rsp_index
);

  localparam int GROUP_ENTRIES = ENTRIES / GROUPS;
  localparam int GROUP_SHIFT = $clog2(GROUP_ENTRIES);  // index bits within a group
  localparam int GROUP_W = $clog2(GROUPS);

  // ---------------------------------------------------------------------------
  // WRITE ENABLES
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
    event_valid[EV_APPEND] = alloc_append;
    event_index[EV_APPEND] = alloc_tail_index;
    event_valid[EV_RECHECK] = granted[PORT_SEARCH];
    event_index[EV_RECHECK] = pick_q[PORT_SEARCH][IN_INDEX_W-1:0];
    event_valid[EV_RECHECK_RESULT] = recheck_wait_q;
    event_index[EV_RECHECK_RESULT] = recheck_index_q;
    event_valid[EV_LINK_RSP] = granted[PORT_LINK_RSP];
    event_index[EV_LINK_RSP] = pick_q[PORT_LINK_RSP][IN_INDEX_W-1:0];
    event_valid[EV_FAB_REQ] = granted[PORT_FAB_REQ];
    event_index[EV_FAB_REQ] = pick_q[PORT_FAB_REQ][IN_INDEX_W-1:0];
    event_valid[EV_LINK_WRITE] = link_write_ok;
    event_index[EV_LINK_WRITE] = link_write_index;
    event_valid[EV_LINK_CANCEL] = link_cancel_ok;
    event_index[EV_LINK_CANCEL] = link_rsp_index;
    event_valid[EV_DONE] = done_ok;
    event_index[EV_DONE] = done_index;
    event_valid[EV_FAB_WRITE] = fab_write_mine;
    event_index[EV_FAB_WRITE] = fab_write_index;
    event_valid[EV_FAB_RSP] = fab_rsp_mine;
    event_index[EV_FAB_RSP] = fab_rsp_index;
    event_valid[EV_FAB_JOB] = granted[PORT_FAB_JOB];
    event_index[EV_FAB_JOB] = pick_q[PORT_FAB_JOB][IN_INDEX_W-1:0];
    event_valid[EV_FAB_DONE] = fab_done_valid;
    event_index[EV_FAB_DONE] = fab_done_index;
    event_valid[EV_SEND] = granted[PORT_SEND];
    event_index[EV_SEND] = pick_q[PORT_SEND][IN_INDEX_W-1:0];
    event_valid[EV_LINK_DONE] = link_done_valid;
    event_index[EV_LINK_DONE] = link_done_index;
    event_valid[EV_MOVE] = granted[PORT_MOVE];
    event_index[EV_MOVE] = pick_q[PORT_MOVE][IN_INDEX_W-1:0];
    event_valid[EV_FILTER] = granted[PORT_WRITE] || granted[PORT_CHECK];
    event_index[EV_FILTER] = filter_index;
    event_valid[EV_FILTER_RSP] = filter_rsp_mine;
    event_index[EV_FILTER_RSP] = filter_rsp_index;
    event_valid[EV_RETIRE] = done_sel[IN_INDEX_W];
    event_index[EV_RETIRE] = done_sel[IN_INDEX_W-1:0];
    event_valid[EV_WAKE_REQ] = wake_req_valid;
    event_index[EV_WAKE_REQ] = wake_req_index;
    event_valid[EV_WAKE_ACK] = wake_ack_valid;
    event_index[EV_WAKE_ACK] = wake_ack_index;
  end

  always_comb begin
    event_hit = '0;
    for (int e = 0; e < EVENTS; e++) begin
      if (event_valid[e]) begin
        event_hit[event_index[e]] = 1'b1;
      end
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
  // CLOCK REQUESTS
  // ---------------------------------------------------------------------------
  // A group's clock request covers every event that may touch it, and is
  // decoded from registered picks, queue heads, registered messages and
  // pipeline stages, so a port's ready never reaches a clock gate. Messages
  // ask for the clock of the entry their tag names.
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
    clock_valid[CK_RECHECK] = pick_q[PORT_SEARCH][IN_INDEX_W];
    clock_index[CK_RECHECK] = pick_q[PORT_SEARCH][IN_INDEX_W-1:0];
    clock_valid[CK_RECHECK_RESULT] = recheck_wait_q;
    clock_index[CK_RECHECK_RESULT] = recheck_index_q;
    clock_valid[CK_LINK_RSP] = pick_q[PORT_LINK_RSP][IN_INDEX_W];
    clock_index[CK_LINK_RSP] = pick_q[PORT_LINK_RSP][IN_INDEX_W-1:0];
    clock_valid[CK_FAB_REQ] = pick_q[PORT_FAB_REQ][IN_INDEX_W];
    clock_index[CK_FAB_REQ] = pick_q[PORT_FAB_REQ][IN_INDEX_W-1:0];
    clock_valid[CK_LINK_WRITE] = link_write_seen;
    clock_index[CK_LINK_WRITE] = link_write_index;
    clock_valid[CK_LINK_CANCEL] = link_rsp_seen;
    clock_index[CK_LINK_CANCEL] = link_rsp_index;
    clock_valid[CK_DONE] = done_valid;
    clock_index[CK_DONE] = done_index;
    clock_valid[CK_FAB_WRITE] = fab_write_head;
    clock_index[CK_FAB_WRITE] = fab_write_index;
    clock_valid[CK_FAB_RSP] = fab_rsp_seen;
    clock_index[CK_FAB_RSP] = fab_rsp_index;
    clock_valid[CK_FAB_JOB] = pick_q[PORT_FAB_JOB][IN_INDEX_W];
    clock_index[CK_FAB_JOB] = pick_q[PORT_FAB_JOB][IN_INDEX_W-1:0];
    clock_valid[CK_FAB_DONE] = fab_done_pending;
    clock_index[CK_FAB_DONE] = fab_done_index;
    clock_valid[CK_SEND] = pick_q[PORT_SEND][IN_INDEX_W];
    clock_index[CK_SEND] = pick_q[PORT_SEND][IN_INDEX_W-1:0];
    clock_valid[CK_LINK_DONE] = link_done_pending;
    clock_index[CK_LINK_DONE] = link_done_index;
    clock_valid[CK_MOVE] = pick_q[PORT_MOVE][IN_INDEX_W];
    clock_index[CK_MOVE] = pick_q[PORT_MOVE][IN_INDEX_W-1:0];
    clock_valid[CK_WRITE] = pick_q[PORT_WRITE][IN_INDEX_W];
    clock_index[CK_WRITE] = pick_q[PORT_WRITE][IN_INDEX_W-1:0];
    clock_valid[CK_CHECK] = pick_q[PORT_CHECK][IN_INDEX_W];
    clock_index[CK_CHECK] = pick_q[PORT_CHECK][IN_INDEX_W-1:0];
    clock_valid[CK_FILTER_RSP] = filter_rsp_mine;
    clock_index[CK_FILTER_RSP] = filter_rsp_index;
    clock_valid[CK_RETIRE] = done_sel[IN_INDEX_W];
    clock_index[CK_RETIRE] = done_sel[IN_INDEX_W-1:0];
    clock_valid[CK_WAKE_REQ] = wake_req_valid;
    clock_index[CK_WAKE_REQ] = wake_req_index;
    clock_valid[CK_WAKE_ACK] = wake_ack_valid;
    clock_index[CK_WAKE_ACK] = wake_ack_index;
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

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    assign group_req[g] = !rst_n || group_event[g] || group_append[g] ||
                          |drain[g*GROUP_ENTRIES+:GROUP_ENTRIES];
  end

endmodule
