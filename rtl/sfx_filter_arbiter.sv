// Sharer filter client arbitration: one array access and one pin move per cycle.
module sfx_filter_arbiter
  import sfx_pkg::*;
#(
    parameter int SETS = FILTER_SETS,
    localparam int SET_W = $clog2(SETS),
    localparam int LINE_TAG_W = LINE_W - SET_W
) (
    input logic clk,
    input logic rst_n,
    input logic ready,  // reset sweep finished

    sfx_filter_if.server xs,
    sfx_filter_if.server it,

    input logic [FILTER_WAYS-1:0] way_pinned,
    input logic [FILTER_WAYS-1:0] way_awake,

    // ACCEPTED ACCESS
    output logic                             acc_busy,   // a client holds the array, granted or not
    output filter_op_e                       acc_op,
    output logic          [       SET_W-1:0] acc_set,
    output logic          [  LINE_TAG_W-1:0] acc_tag,
    output logic          [FILTER_WAY_W-1:0] acc_way,
    output logic          [       PIN_W-1:0] acc_pin,
    output filter_entry_t                    acc_entry,
    output logic                             acc_read,
    output logic                             acc_write,

    // ACCEPTED PIN MOVE
    output logic                   move_go,
    output logic       [PIN_W-1:0] move_from,
    output logic       [PIN_W-1:0] move_to,
    output line_addr_t             move_addr
);

  // ---------------------------------------------------------------------------
  // REQUEST FIELDS
  // ---------------------------------------------------------------------------
  logic [SET_W-1:0] xs_set;
  logic [LINE_TAG_W-1:0] xs_tag;
  logic [SET_W-1:0] it_set;
  logic [LINE_TAG_W-1:0] it_tag;

  assign xs_set = xs.req_addr[SET_W-1:0];
  assign xs_tag = xs.req_addr[LINE_W-1:SET_W];
  assign it_set = it.req_addr[SET_W-1:0];
  assign it_tag = it.req_addr[LINE_W-1:SET_W];

  // ---------------------------------------------------------------------------
  // ARBITRATION
  // ---------------------------------------------------------------------------
  logic pick_xs;
  logic pick_it;
  logic acc_valid;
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
  assign pick_xs = xs.req_valid && (!it.req_valid || prefer_xs_q);
  assign pick_it = it.req_valid && !pick_xs;

  assign xs_blocked = xs.req_op == FOP_WRITE && way_pinned[xs.req_way] && !way_awake[xs.req_way];
  assign it_blocked = it.req_op == FOP_WRITE && way_pinned[it.req_way] && !way_awake[it.req_way];

  assign grant_xs = ready && pick_xs && !xs_blocked;
  assign grant_it = ready && pick_it && !it_blocked;

  // one move per cycle, beside the array access of either port
  assign move_xs = ready && xs.move_valid && (!it.move_valid || move_prefer_xs_q);
  assign move_it = ready && it.move_valid && !move_xs;

  assign xs.req_ready = grant_xs;
  assign it.req_ready = grant_it;
  assign xs.move_ready = move_xs;
  assign it.move_ready = move_it;

  // The preference turns whenever both clients ask, granted or not, so a
  // client refused for a waking way does not hold the other one off.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_xs_q      <= 1'b1;
      move_prefer_xs_q <= 1'b1;
    end else begin
      if (ready && xs.req_valid && it.req_valid) begin
        prefer_xs_q <= pick_it;
      end
      if (ready && xs.move_valid && it.move_valid) begin
        move_prefer_xs_q <= move_it;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ACCEPTED ACCESS
  // ---------------------------------------------------------------------------
  // A read is never refused, so acc_read does not wait for the way check.
  assign acc_valid = grant_xs || grant_it;
  assign acc_op    = pick_xs ? xs.req_op : it.req_op;
  assign acc_set   = pick_xs ? xs_set : it_set;
  assign acc_tag   = pick_xs ? xs_tag : it_tag;
  assign acc_way   = pick_xs ? xs.req_way : it.req_way;
  assign acc_pin   = pick_xs ? xs.req_pin : it.req_pin;

  always_comb begin
    acc_entry     = pick_xs ? xs.req_entry : it.req_entry;
    acc_entry.nru = 1'b1;
  end

  assign acc_busy  = ready && (pick_xs || pick_it);
  assign acc_read  = acc_busy && acc_op != FOP_WRITE;
  assign acc_write = acc_valid && acc_op == FOP_WRITE;

  assign move_go   = move_xs || move_it;
  assign move_from = move_xs ? xs.move_pin : it.move_pin;
  assign move_to   = move_xs ? xs.move_pin_to : it.move_pin_to;
  assign move_addr = move_xs ? xs.move_addr : it.move_addr;

endmodule
