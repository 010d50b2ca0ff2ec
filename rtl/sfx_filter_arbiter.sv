// Sharer filter client arbitration: one array access and one pin move per cycle.
module sfx_filter_arbiter
  import sfx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ready,  // reset sweep finished

    // XS CLIENT
    input logic xs_req_valid,
    input filter_op_e xs_req_op,
    input line_addr_t xs_req_addr,
    input logic [FILTER_WAY_W-1:0] xs_req_way,
    input filter_entry_t xs_req_entry,
    input logic [PIN_W-1:0] xs_req_pin,
    input logic xs_move_valid,
    input line_addr_t xs_move_addr,
    input logic [PIN_W-1:0] xs_move_pin,
    input logic [PIN_W-1:0] xs_move_pin_to,
    output logic xs_req_ready,
    output logic xs_move_ready,

    // IT CLIENT
    input logic it_req_valid,
    input filter_op_e it_req_op,
    input line_addr_t it_req_addr,
    input logic [FILTER_WAY_W-1:0] it_req_way,
    input filter_entry_t it_req_entry,
    input logic [PIN_W-1:0] it_req_pin,
    input logic it_move_valid,
    input line_addr_t it_move_addr,
    input logic [PIN_W-1:0] it_move_pin,
    input logic [PIN_W-1:0] it_move_pin_to,
    output logic it_req_ready,
    output logic it_move_ready,


    input logic [FILTER_WAYS-1:0] way_pinned,
    input logic [FILTER_WAYS-1:0] way_awake,

    // ACCEPTED ACCESS
    output filter_op_e                       acc_op,
    output line_addr_t                       acc_addr,
    output logic          [FILTER_WAY_W-1:0] acc_way,
    output logic          [       PIN_W-1:0] acc_pin,
    output filter_entry_t                    acc_entry,
    output logic                             acc_from_xs,
    output logic                             acc_read,
    output logic                             acc_write,

    // ACCEPTED PIN MOVE
    output logic                   move_go,
    output logic       [PIN_W-1:0] move_from,
    output logic       [PIN_W-1:0] move_to,
    output line_addr_t             move_addr
);

  // ---------------------------------------------------------------------------
  // ARBITRATION
  // ---------------------------------------------------------------------------
  logic pick_xs;
  logic pick_it;
  logic acc_valid;
  logic acc_busy;  // a client holds the array, granted or not
  logic xs_blocked;
  logic it_blocked;
  logic grant_xs;
  logic grant_it;
  logic move_xs;
  logic move_it;
  logic prefer_xs_q;  // array round robin
  logic move_prefer_xs_q;

  // The client is picked from the request bits and the preference alone, so
  // the pinned-way check below stays off the path to the RAM address. A
  // write to a pinned way that is still waking is refused and retries. A way
  // that nobody pins will not wake, and a write to it is accepted and
  // dropped at its check.
  assign pick_xs = xs_req_valid && (!it_req_valid || prefer_xs_q);
  assign pick_it = it_req_valid && !pick_xs;

  assign xs_blocked = xs_req_op == FOP_WRITE && way_pinned[xs_req_way] && !way_awake[xs_req_way];
  assign it_blocked = it_req_op == FOP_WRITE && way_pinned[it_req_way] && !way_awake[it_req_way];

  assign grant_xs = ready && pick_xs && !xs_blocked;
  assign grant_it = ready && pick_it && !it_blocked;

  // one move per cycle, beside the array access of either port
  assign move_xs = ready && xs_move_valid && (!it_move_valid || move_prefer_xs_q);
  assign move_it = ready && it_move_valid && !move_xs;

  assign xs_req_ready = grant_xs;
  assign it_req_ready = grant_it;
  assign xs_move_ready = move_xs;
  assign it_move_ready = move_it;

  // The preference turns whenever both clients ask, granted or not, so a
  // client refused for a waking way does not hold the other one off.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_xs_q      <= 1'b1;
      move_prefer_xs_q <= 1'b1;
    end else begin
      if (ready && xs_req_valid && it_req_valid) begin
        prefer_xs_q <= pick_it;
      end
      if (ready && xs_move_valid && it_move_valid) begin
        move_prefer_xs_q <= move_it;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ACCEPTED ACCESS
  // ---------------------------------------------------------------------------
  // A read is never refused, so acc_read does not wait for the way check.
  assign acc_valid = grant_xs || grant_it;
  assign acc_op    = pick_xs ? xs_req_op : it_req_op;
  assign acc_addr  = pick_xs ? xs_req_addr : it_req_addr;
  assign acc_way   = pick_xs ? xs_req_way : it_req_way;
  assign acc_pin   = pick_xs ? xs_req_pin : it_req_pin;

  always_comb begin
    acc_entry     = pick_xs ? xs_req_entry : it_req_entry;
    acc_entry.nru = 1'b1;
  end

  assign acc_from_xs = pick_xs;
  assign acc_busy  = ready && (pick_xs || pick_it);
  assign acc_read  = acc_busy && acc_op != FOP_WRITE;
  assign acc_write = acc_valid && acc_op == FOP_WRITE;

  assign move_go   = move_xs || move_it;
  assign move_from = move_xs ? xs_move_pin : it_move_pin;
  assign move_to   = move_xs ? xs_move_pin_to : it_move_pin_to;
  assign move_addr = move_xs ? xs_move_addr : it_move_addr;

endmodule
