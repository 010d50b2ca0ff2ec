// Entry state and fields private to the outbound tracker.
package sfx_out_pkg;
  import sfx_pkg::*;

  localparam int OUT_INDEX_W = 6;  // entry index

  typedef logic [OUT_INDEX_W-1:0] out_index_t;

  typedef enum logic [3:0] {
    OS_FREE         = 4'd0,
    OS_PARKED       = 4'd1,   // on the wake list of the line's owner
    OS_RD_ISSUE     = 4'd2,   // read request to the home pending
    OS_RD_WAIT      = 4'd3,   // waiting for the two data flits
    OS_RD_DELIVER   = 4'd4,   // data or error ready for the requester
    OS_RD_ACK_WAIT  = 4'd5,   // waiting for the requester's CompAck
    OS_RD_COMP_ACK  = 4'd6,   // CompAck to the home pending
    OS_WB_GO        = 4'd7,   // WbGo or ErrComp to the agent pending
    OS_WB_DATA_WAIT = 4'd8,   // waiting for WbData or WbCancel
    OS_WB_ISSUE     = 4'd9,   // data held, writeback request to the home pending
    OS_WB_PULL_WAIT = 4'd10,  // data held, waiting for the pull or the completion
    OS_WB_SEND      = 4'd11,  // pulled, data flits pending
    OS_WB_CANCEL    = 4'd12,  // pulled after a snoop took the data, cancel pending
    OS_WB_COMP_WAIT = 4'd13,  // waiting for the writeback completion
    OS_DONE         = 4'd14,  // waiting for the retire port
    OS_RD_ERR_COMP  = 4'd15   // ErrComp to the requester pending
  } out_state_e;

  // fields written only at allocation
  typedef struct packed {
    logic        is_wb;
    fab_req_op_e op;
    line_addr_t  addr;
    node_t       src;
    tag_t        txn;
    socket_t     home;
  } out_info_t;

  // control fields, written by every event
  typedef struct packed {
    out_state_e state;
    logic       err;            // complete with an error toward the requester
    logic       drained;        // issued read drained at a fatal link error
    logic       home_txn;       // the home holds a transaction that expects our CompAck
    logic       drop_data;      // isolated writeback: accept the data, send nothing
    grant_e     grant;
    logic [1:0] beats;          // data beats written to the buffer
    logic [1:0] wb_pushed;      // writeback beats taken from the agent, both set by a cancel
    logic       stale;          // writeback data taken by a crossing snoop
    logic       snoop_pending;  // snoop data flits owed
    logic       snoop_held;     // taken, the flits wait for the snoop's release
    socket_t    snoop_socket;
    logic       next_valid;
    out_index_t next;           // next waiter on the wake list
    out_index_t tail;           // last waiter, valid in the owner while next_valid
  } out_ctrl_t;

  // where data taken by a crossing snoop goes, kept in a RAM
  typedef struct packed {
    tag_t       tag;
    logic [1:0] meta;
  } out_snoop_dst_t;

  // retire port event, one per cycle
  typedef struct packed {
    logic       valid;
    out_index_t entry;
    logic       next_valid;
    out_index_t next;
    out_index_t tail;
  } out_retire_t;

  // allocation stage command
  typedef struct packed {
    logic       valid;
    out_index_t entry;
    out_info_t  info;
    logic       park;
    out_index_t owner;
    out_index_t tail;   // entry whose next pointer takes the new waiter
  } out_alloc_t;

  // lowest set bit of an entry vector
  function automatic logic [OUT_INDEX_W:0] find_first(logic [OUT_ENTRIES-1:0] vector);
    for (int e = 0; e < OUT_ENTRIES; e++) begin
      if (vector[e]) return {1'b1, OUT_INDEX_W'(e)};
    end
    return '0;
  endfunction

  // Round-robin pick: the lowest set bit at or above start, else the lowest
  // set bit. The two searches run side by side, and start comes from a flop.
  function automatic logic [OUT_INDEX_W:0] find_next(logic [OUT_ENTRIES-1:0] vector,
                                                     out_index_t start);
    logic [OUT_INDEX_W:0] upper;
    upper = find_first(vector & ({OUT_ENTRIES{1'b1}} << start));
    if (upper[OUT_INDEX_W]) return upper;
    return find_first(vector);
  endfunction

  // Link l connects to socket (socket_id + 1 + l) mod sockets. The
  // difference must wrap at the build's socket count, because modulo 4 a duo
  // socket 1 would look for socket 0 on link 2. The own socket maps past the
  // last link and is never usable.
  function automatic logic link_ok(logic [MAX_LINKS-1:0] usable, socket_t socket_id,
                                   socket_t socket, int sockets);
    socket_t link;
    link = (socket - socket_id - 1'b1) & socket_t'(sockets - 1);
    if (link >= socket_t'(sockets - 1)) return 1'b0;
    return usable[link];
  endfunction

endpackage
