// Inbound tracker filter client: entry checks and writes beside CompAck writes, and pin moves.
module sfx_in_filter_port
  import sfx_pkg::*;
  import sfx_in_pkg::*;
#(
    parameter int ENTRIES = IN_ENTRIES
) (
    input logic clk,
    input logic rst_n,
    input logic [SOCKET_W-1:0] socket_index[MAX_SOCKETS],  // remote index of each socket

    // REQUEST ENTRIES
    input req_entry_t entry_q[ENTRIES],
    input logic [IN_INDEX_W:0] write_sel,
    input logic [IN_INDEX_W:0] check_sel,
    input logic [IN_INDEX_W:0] move_sel,
    output logic filter_accept,
    output logic filter_is_write,
    output logic [IN_INDEX_W-1:0] filter_index,
    output logic filter_stall,  // a request entry waits on the filter
    output logic filter_rsp_mine,
    output logic [IN_INDEX_W-1:0] filter_rsp_index,
    output logic filter_rsp_hit,
    output logic filter_rsp_evicting,
    output logic [FILTER_WAY_W-1:0] filter_rsp_way,
    output filter_entry_t filter_rsp_entry,

    // MOVES INTO THE COMPACK TABLE AND PIN RELEASES
    output logic                   move_valid,
    output logic                   pin_drop_valid,
    output logic                   move_stall,      // offered and not taken
    output logic [ IN_INDEX_W-1:0] move_req_index,
    output logic [ACK_INDEX_W-1:0] move_ack_index,

    // COMPACK TABLE WRITES
    sfx_stream_if.dst ack_write,

    sfx_filter_if.client filter
);

  // A request that the filter did not take is offered again unchanged, so
  // the source and the write or check choice of a stalled cycle are kept.
  logic             ack_filter_priority_q;
  logic             req_filter_op;  // a request entry drives the port
  logic             filter_stall_q;
  logic             filter_stall_ack_q;
  logic             filter_stall_write_q;
  logic             port_stall;
  req_entry_t       filter_entry_sel;
  filter_entry_t    write_value;
  in_filter_write_t ack_write_request;

  always_comb begin
    if (filter_stall_q) begin
      req_filter_op   = !filter_stall_ack_q;
      filter_is_write = filter_stall_write_q;
    end else begin
      req_filter_op = (write_sel[IN_INDEX_W] || check_sel[IN_INDEX_W]) &&
                      !(ack_write.valid && ack_filter_priority_q);
      filter_is_write = write_sel[IN_INDEX_W];
    end
    filter_index = filter_is_write ? write_sel[IN_INDEX_W-1:0] : check_sel[IN_INDEX_W-1:0];
    filter_entry_sel = entry_q[filter_index];
  end

  // ---------------------------------------------------------------------------
  // WRITE VALUES
  // ---------------------------------------------------------------------------
  // A writeback removes its requester, and a failed read restores the holders
  // that its self-snoop left.
  always_comb begin
    write_value             = '0;
    write_value.tag         = filter_entry_sel.addr[LINE_W-1:FILTER_SET_W];
    write_value.presence    = filter_entry_sel.presence;
    write_value.owner_valid = filter_entry_sel.owner_valid;
    write_value.owner       = filter_entry_sel.owner;
    write_value.nru         = 1'b1;
    if (filter_entry_sel.state == RQ_WB_WRITE) begin
      write_value.presence    = filter_entry_sel.presence &
                                ~(presence_t'(1) << socket_index[filter_entry_sel.socket]);
      write_value.owner_valid = 1'b0;
    end
    write_value.valid = |write_value.presence;
  end

  // ---------------------------------------------------------------------------
  // PORT
  // ---------------------------------------------------------------------------
  assign ack_write_request = ack_write.data;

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
    end else if (ack_write.valid) begin
      filter.req_valid = 1'b1;
      filter.req_op    = FOP_WRITE;
      filter.req_addr  = ack_write_request.addr;
      filter.req_way   = ack_write_request.way;
      filter.req_entry = ack_write_request.entry;
      filter.req_pin   = ack_write_request.pin;
    end
  end

  assign filter_accept   = req_filter_op && filter.req_ready;
  assign ack_write.ready = !req_filter_op && filter.req_ready;
  assign port_stall      = filter.req_valid && !filter.req_ready;
  assign filter_stall    = port_stall && req_filter_op;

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
      filter_stall_q       <= port_stall;
      filter_stall_ack_q   <= !req_filter_op;
      filter_stall_write_q <= filter_is_write;
    end
  end

  // ---------------------------------------------------------------------------
  // PIN MOVES
  // ---------------------------------------------------------------------------
  logic       move_to_ack;
  logic       move_taken;
  logic       move_accepted_q;  // the filter took the move of the pick last cycle
  req_entry_t move_entry_sel;

  assign move_req_index = move_sel[IN_INDEX_W-1:0];
  assign move_entry_sel = entry_q[move_req_index];
  assign move_ack_index = move_entry_sel.ack_index;
  assign move_to_ack = move_entry_sel.state == RQ_RD_MOVE;

  // A stale or cancelled writeback drops its pin without writing, because the
  // entry it read may have been rewritten by a foreign snoop since. An unpinned
  // read moves to the CompAck table without a filter move.
  assign filter.move_valid = move_sel[IN_INDEX_W] && move_entry_sel.pinned && !move_accepted_q;
  assign filter.move_addr = move_entry_sel.addr;
  assign filter.move_pin = PIN_W'(PIN_IN_BASE) + PIN_W'(move_req_index);
  assign filter.move_pin_to = move_to_ack ? PIN_W'(PIN_ACK_BASE) + PIN_W'(move_ack_index) :
                              PIN_RELEASE;

  // The filter's move_ready only sets a flop. The entry and the CompAck table
  // see the move in the next cycle, while the pick still names the entry and
  // the port stays idle, so a pinned move takes two cycles.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      move_accepted_q <= 1'b0;
    end else begin
      move_accepted_q <= filter.move_valid && filter.move_ready;
    end
  end

  assign move_taken = move_accepted_q || (move_sel[IN_INDEX_W] && !move_entry_sel.pinned);
  assign move_valid = move_taken && move_to_ack;
  assign pin_drop_valid = move_taken && !move_to_ack;
  assign move_stall = filter.move_valid && !filter.move_ready;

  // ---------------------------------------------------------------------------
  // RESPONSES
  // ---------------------------------------------------------------------------
  // Responses are registered before they reach the entries.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filter_rsp_mine <= 1'b0;
    end else begin
      filter_rsp_mine <= filter.rsp_valid && filter.rsp_pin < PIN_W'(PIN_ACK_BASE);
    end
  end

  always_ff @(posedge clk) begin
    if (filter.rsp_valid) begin
      filter_rsp_index    <= IN_INDEX_W'(filter.rsp_pin - PIN_W'(PIN_IN_BASE));
      filter_rsp_hit      <= filter.rsp_hit;
      filter_rsp_evicting <= filter.rsp_evicting;
      filter_rsp_way      <= filter.rsp_way;
      filter_rsp_entry    <= filter.rsp_entry;
    end
  end

endmodule
