// CompAck table: grants forwarded to a remote requester and waiting for its CompAck.
module sfx_in_ack_table
  import sfx_pkg::*;
  import sfx_in_pkg::*;
#(
    parameter int ACK_SLOTS = ACK_ENTRIES
) (
    input logic clk,
    input logic rst_n,
    input logic [MAX_SOCKETS-1:0] socket_usable,

    // ALLOCATION WHEN THE DATA STARTS
    input  logic                          alloc_valid,
    output logic                          alloc_ready,
    output logic       [ ACK_INDEX_W-1:0] alloc_index,
    input  line_addr_t                    alloc_addr,
    input  socket_t                       alloc_socket,
    input  logic       [    SOCKET_W-1:0] alloc_remote,       // requester as a remote index
    input  logic                          alloc_link_ok,      // data sent to the requester
    input  logic                          alloc_pinned,
    input  logic       [FILTER_WAY_W-1:0] alloc_way,
    input  presence_t                     alloc_presence,     // holders left by the self-snoop
    input  logic                          alloc_owner_valid,
    input  socket_t                       alloc_owner,
    input  grant_e                        alloc_grant,
    input  node_t                         alloc_home_node,
    input  home_tag_t                     alloc_home_tag,

    // LINE OWNERSHIP
    input  logic                         move_valid,
    input  logic       [ACK_INDEX_W-1:0] move_index,
    input  logic                         move_has_next,
    input  logic       [ IN_INDEX_W-1:0] move_next,
    input  logic                         append_valid,
    input  logic       [ACK_INDEX_W-1:0] append_index,
    input  logic       [ IN_INDEX_W-1:0] append_next,
    output logic       [  ACK_SLOTS-1:0] cam_valid,
    output logic       [  ACK_SLOTS-1:0] cam_has_next,
    output logic       [ IN_INDEX_W-1:0] cam_next       [ACK_SLOTS],
    output line_addr_t                   cam_addr       [ACK_SLOTS],
    output logic                         retire_valid,
    output logic       [ACK_INDEX_W-1:0] retire_index,
    output logic                         retire_has_next,
    output logic       [ IN_INDEX_W-1:0] retire_next,

    // COMPACK FROM THE LINK
    input  logic                        ack_valid,
    input  link_msg_t                   ack,        // socket and address only
    output logic                        ack_ok,
    output logic      [MAX_SOCKETS-1:0] ack_wait,   // CompAck awaited from a socket

    // FILTER WRITE
    output logic                             write_valid,
    input  logic                             write_ready,
    output line_addr_t                       write_addr,
    output logic          [FILTER_WAY_W-1:0] write_way,
    output filter_entry_t                    write_entry,
    output logic          [       PIN_W-1:0] write_pin,

    // COMPACK TO THE HOME AGENT
    output logic     rsp_valid,
    input  logic     rsp_ready,
    output fab_rsp_t rsp
);

  typedef enum logic [2:0] {
    AK_FREE,
    AK_WAIT_MOVE,  // data under way, the request entry still owns the line
    AK_WAIT_ACK,
    AK_WRITE,
    AK_SEND,
    AK_DONE
  } ack_state_e;

  typedef struct packed {
    ack_state_e state;
    line_addr_t addr;
    socket_t socket;
    logic [SOCKET_W-1:0] remote;
    logic link_ok;
    logic ack_seen;
    logic pinned;
    logic [FILTER_WAY_W-1:0] way;
    presence_t presence;
    logic owner_valid;
    socket_t owner;
    grant_e grant;
    node_t home_node;
    home_tag_t home_tag;
    logic in_cam;
    logic has_next;
    logic [IN_INDEX_W-1:0] next;
  } ack_entry_t;

  ack_entry_t                   entry_q     [ACK_SLOTS];
  ack_entry_t                   entry_d     [ACK_SLOTS];

  // ---------------------------------------------------------------------------
  // SELECTION
  // ---------------------------------------------------------------------------
  logic                         free_found;
  logic                         match_found;
  logic       [ACK_INDEX_W-1:0] match_index;

  always_comb begin
    free_found  = 1'b0;
    alloc_index = '0;
    match_found = 1'b0;
    match_index = '0;
    for (int k = ACK_SLOTS - 1; k >= 0; k--) begin
      if (entry_q[k].state == AK_FREE) begin
        free_found  = 1'b1;
        alloc_index = ACK_INDEX_W'(k);
      end
      if ((entry_q[k].state == AK_WAIT_MOVE || entry_q[k].state == AK_WAIT_ACK) &&
          !entry_q[k].ack_seen && entry_q[k].link_ok &&
          entry_q[k].addr == ack.addr && entry_q[k].socket == ack.socket) begin
        match_found = 1'b1;
        match_index = ACK_INDEX_W'(k);
      end
    end
  end

  // index arithmetic wraps at the table size, which need not be a power of two
  function automatic logic [ACK_INDEX_W-1:0] wrap_add(logic [ACK_INDEX_W-1:0] base,
                                                      logic [ACK_INDEX_W-1:0] offset);
    logic [ACK_INDEX_W:0] sum;
    sum = {1'b0, base} + {1'b0, offset};
    if (sum >= (ACK_INDEX_W + 1)'(ACK_SLOTS)) begin
      sum = sum - (ACK_INDEX_W + 1)'(ACK_SLOTS);
    end
    return sum[ACK_INDEX_W-1:0];
  endfunction

  function automatic logic [ACK_INDEX_W:0] lowest(logic [ACK_SLOTS-1:0] vec);
    logic [ACK_INDEX_W:0] result;
    result = '0;
    for (int k = ACK_SLOTS - 1; k >= 0; k--) begin
      if (vec[k]) begin
        result = {1'b1, ACK_INDEX_W'(k)};
      end
    end
    return result;
  endfunction

  // first requesting entry at or after the pointer, in wrapping order
  function automatic logic [ACK_INDEX_W:0] rotate(logic [ACK_SLOTS-1:0] vec,
                                                  logic [ACK_INDEX_W-1:0] pointer);
    logic [ACK_SLOTS-1:0] upper;
    upper = vec & ~((ACK_SLOTS'(1) << pointer) - 1'b1);
    return (|upper) ? lowest(upper) : lowest(vec);
  endfunction

  function automatic logic [ACK_SLOTS-1:0] one_hot(logic [ACK_INDEX_W:0] sel);
    return sel[ACK_INDEX_W] ? ACK_SLOTS'(1) << sel[ACK_INDEX_W-1:0] : '0;
  endfunction

  // ---------------------------------------------------------------------------
  // PICKS ONE CYCLE AHEAD
  // ---------------------------------------------------------------------------
  // The filter write and home CompAck ports serve an entry picked in the
  // cycle before, and rotate so that no grant waits forever for its turn. An
  // entry leaves AK_WRITE and AK_SEND only through its port, so a pick stays
  // wanted until it is taken. A done entry retires in the cycle after its pick.
  typedef enum int {
    ACK_PORT_WRITE,
    ACK_PORT_SEND,
    ACK_PORTS
  } port_e;

  logic [  ACK_SLOTS-1:0] want        [ACK_PORTS];
  logic [ACK_INDEX_W-1:0] pointer_q   [ACK_PORTS];
  logic [  ACK_INDEX_W:0] pick_q      [ACK_PORTS];
  logic [  ACK_PORTS-1:0] granted;
  logic [  ACK_PORTS-1:0] stalled;
  logic [  ACK_SLOTS-1:0] is_done;
  logic [  ACK_INDEX_W:0] done_pick_q;
  logic                   write_found;
  logic [ACK_INDEX_W-1:0] write_index;
  logic                   send_found;
  logic [ACK_INDEX_W-1:0] send_index;
  logic                   done_found;
  logic [ACK_INDEX_W-1:0] done_index;

  always_comb begin
    for (int k = 0; k < ACK_SLOTS; k++) begin
      want[ACK_PORT_WRITE][k] = entry_q[k].state == AK_WRITE && entry_q[k].pinned;
      want[ACK_PORT_SEND][k]  = entry_q[k].state == AK_SEND;
      is_done[k]              = entry_q[k].state == AK_DONE;
    end
  end

  assign {write_found, write_index} = pick_q[ACK_PORT_WRITE];
  assign {send_found, send_index} = pick_q[ACK_PORT_SEND];
  assign {done_found, done_index} = done_pick_q;

  assign granted[ACK_PORT_WRITE] = write_valid && write_ready;
  assign granted[ACK_PORT_SEND] = rsp_valid && rsp_ready;
  assign stalled[ACK_PORT_WRITE] = write_valid && !write_ready;
  assign stalled[ACK_PORT_SEND] = rsp_valid && !rsp_ready;

  always_ff @(posedge clk) begin
    for (int p = 0; p < ACK_PORTS; p++) begin
      if (!rst_n) begin
        pick_q[p]    <= '0;
        pointer_q[p] <= '0;
      end else begin
        if (!pick_q[p][ACK_INDEX_W] || granted[p]) begin
          pick_q[p] <= rotate(want[p] & ~one_hot(pick_q[p]), pointer_q[p]);
        end
        if (granted[p]) begin
          pointer_q[p] <= wrap_add(pick_q[p][ACK_INDEX_W-1:0], ACK_INDEX_W'(1));
        end else if (stalled[p]) begin
          pointer_q[p] <= pick_q[p][ACK_INDEX_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_pick_q <= '0;
    end else begin
      done_pick_q <= lowest(is_done & ~one_hot(done_pick_q));
    end
  end

  assign alloc_ready = rst_n && free_found;
  assign ack_ok      = ack_valid && match_found;

  // ---------------------------------------------------------------------------
  // COMPACK WAITS BY SOCKET
  // ---------------------------------------------------------------------------
  // The power manager holds a link while one of these bits is set. The
  // allocation raises the bit itself, so the hold is in place before the
  // request entry frees and returns its credit.
  logic [MAX_SOCKETS-1:0] ack_wait_next;

  always_comb begin
    for (int s = 0; s < MAX_SOCKETS; s++) begin
      ack_wait_next[s] = alloc_valid && alloc_link_ok && alloc_socket == socket_t'(s);
      for (int k = 0; k < ACK_SLOTS; k++) begin
        if ((entry_q[k].state == AK_WAIT_MOVE || entry_q[k].state == AK_WAIT_ACK) &&
            entry_q[k].link_ok && !entry_q[k].ack_seen && entry_q[k].socket == socket_t'(s)) begin
          ack_wait_next[s] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_wait <= '0;
    end else begin
      ack_wait <= ack_wait_next;
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  ack_entry_t write_sel;
  ack_entry_t send_sel;
  ack_entry_t done_sel;
  presence_t  requester_bit;
  logic       requester_holds;

  assign write_sel = entry_q[write_index];
  assign send_sel = entry_q[send_index];
  assign done_sel = entry_q[done_index];

  // An error grant or a requester that was never sent the data adds no holder.
  assign requester_holds = write_sel.link_ok && write_sel.grant != GRANT_ERR;
  assign requester_bit = requester_holds ? presence_t'(1) << write_sel.remote : '0;

  always_comb begin
    write_valid             = write_found;
    write_addr              = write_sel.addr;
    write_way               = write_sel.way;
    write_pin               = PIN_W'(PIN_ACK_BASE) + PIN_W'(write_index);
    write_entry.tag         = write_sel.addr[LINE_W-1:FILTER_SET_W];
    write_entry.presence    = write_sel.presence | requester_bit;
    write_entry.valid       = |(write_sel.presence | requester_bit);
    write_entry.owner_valid = write_sel.owner_valid;
    write_entry.owner       = write_sel.owner;
    if (requester_holds && (write_sel.grant == GRANT_E || write_sel.grant == GRANT_M)) begin
      write_entry.owner_valid = 1'b1;
      write_entry.owner       = write_sel.remote;
    end
    write_entry.nru = 1'b1;
  end

  always_comb begin
    rsp_valid = send_found;
    rsp.op    = FRSP_COMP_ACK;
    rsp.dst   = send_sel.home_node;
    rsp.src   = NODE_BRIDGE;
    rsp.tag   = send_sel.home_tag;
    rsp.addr  = send_sel.addr;
  end

  assign retire_valid    = done_found;
  assign retire_index    = done_index;
  assign retire_has_next = done_sel.in_cam && done_sel.has_next;
  assign retire_next     = done_sel.next;

  for (genvar k = 0; k < ACK_SLOTS; k++) begin : g_cam
    assign cam_valid[k]    = entry_q[k].in_cam;
    assign cam_has_next[k] = entry_q[k].has_next;
    assign cam_next[k]     = entry_q[k].next;
    assign cam_addr[k]     = entry_q[k].addr;
  end

  // ---------------------------------------------------------------------------
  // ENTRY UPDATE
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int k = 0; k < ACK_SLOTS; k++) begin
      entry_d[k] = entry_q[k];
      unique case (entry_q[k].state)
        AK_FREE: begin
          if (alloc_valid && alloc_ready && alloc_index == ACK_INDEX_W'(k)) begin
            entry_d[k].state       = AK_WAIT_MOVE;
            entry_d[k].addr        = alloc_addr;
            entry_d[k].socket      = alloc_socket;
            entry_d[k].remote      = alloc_remote;
            entry_d[k].link_ok     = alloc_link_ok;
            entry_d[k].ack_seen    = 1'b0;
            entry_d[k].pinned      = alloc_pinned;
            entry_d[k].way         = alloc_way;
            entry_d[k].presence    = alloc_presence;
            entry_d[k].owner_valid = alloc_owner_valid;
            entry_d[k].owner       = alloc_owner;
            entry_d[k].grant       = alloc_grant;
            entry_d[k].home_node   = alloc_home_node;
            entry_d[k].home_tag    = alloc_home_tag;
            entry_d[k].in_cam      = 1'b0;
            entry_d[k].has_next    = 1'b0;
            entry_d[k].next        = '0;
          end
        end
        AK_WAIT_MOVE: begin
          if (ack_ok && match_index == ACK_INDEX_W'(k)) begin
            entry_d[k].ack_seen = 1'b1;
          end
          if (move_valid && move_index == ACK_INDEX_W'(k)) begin
            entry_d[k].in_cam = 1'b1;
            entry_d[k].has_next = move_has_next;
            entry_d[k].next = move_next;
            entry_d[k].state    = (entry_q[k].ack_seen || !entry_q[k].link_ok ||
                                   (ack_ok && match_index == ACK_INDEX_W'(k))) ?
                                  AK_WRITE : AK_WAIT_ACK;
          end
        end
        AK_WAIT_ACK: begin
          if ((ack_ok && match_index == ACK_INDEX_W'(k)) || !socket_usable[entry_q[k].socket]) begin
            entry_d[k].state = AK_WRITE;
          end
          if (!socket_usable[entry_q[k].socket]) begin
            entry_d[k].link_ok = 1'b0;
          end
        end
        AK_WRITE: begin
          if (!entry_q[k].pinned) begin
            entry_d[k].state = AK_SEND;
          end else if (write_valid && write_ready && write_index == ACK_INDEX_W'(k)) begin
            entry_d[k].state = AK_SEND;
          end
        end
        AK_SEND: begin
          if (rsp_valid && rsp_ready && send_index == ACK_INDEX_W'(k)) begin
            entry_d[k].state = AK_DONE;
          end
        end
        AK_DONE: begin
          if (done_found && done_index == ACK_INDEX_W'(k)) begin
            entry_d[k].state  = AK_FREE;
            entry_d[k].in_cam = 1'b0;
          end
        end
        default: entry_d[k].state = AK_FREE;
      endcase

      // a request joining the tail, possibly in the cycle of the move
      if (append_valid && append_index == ACK_INDEX_W'(k)) begin
        entry_d[k].has_next = 1'b1;
        entry_d[k].next     = append_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < ACK_SLOTS; k++) begin
      if (!rst_n) begin
        entry_q[k].state  <= AK_FREE;
        entry_q[k].in_cam <= 1'b0;
      end else begin
        entry_q[k] <= entry_d[k];
      end
    end
  end

endmodule
