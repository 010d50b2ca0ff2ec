// Sharer filter client arbitration: one array access and one pin move per cycle.
module sfx_filter_arbiter
  import sfx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ready,  // reset sweep finished

    sfx_filter_if.server xs,
    sfx_filter_if.server it,

    input logic [FILTER_WAYS-1:0] way_pinned,
    input logic [FILTER_WAYS-1:0] way_awake,

    // ACCEPTED ACCESS
    output logic                             acc_valid,
    output filter_op_e                       acc_op,
    output logic          [FILTER_SET_W-1:0] acc_set,
    output logic          [FILTER_TAG_W-1:0] acc_tag,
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
  logic [FILTER_SET_W-1:0] xs_set;
  logic [FILTER_TAG_W-1:0] xs_tag;
  logic [FILTER_SET_W-1:0] it_set;
  logic [FILTER_TAG_W-1:0] it_tag;

  assign xs_set = xs.req_addr[FILTER_SET_W-1:0];
  assign xs_tag = xs.req_addr[LINE_W-1:FILTER_SET_W];
  assign it_set = it.req_addr[FILTER_SET_W-1:0];
  assign it_tag = it.req_addr[LINE_W-1:FILTER_SET_W];

  // ---------------------------------------------------------------------------
  // ARBITRATION
  // ---------------------------------------------------------------------------
  logic xs_array;
  logic it_array;
  logic xs_move;
  logic it_move;
  logic xs_eligible;
  logic it_eligible;
  logic grant_xs;
  logic grant_it;
  logic move_xs;
  logic move_it;
  logic prefer_xs_q;  // array round robin
  logic move_prefer_xs_q;

  assign xs_array = xs.req_valid;
  assign it_array = it.req_valid;
  assign xs_move = xs.move_valid;
  assign it_move = it.move_valid;

  // A write to a pinned way that is still waking waits. A way that nobody
  // pins will not wake, and a write to it is accepted and dropped at its check.
  assign xs_eligible = ready && xs_array &&
      !(xs.req_op == FOP_WRITE && way_pinned[xs.req_way] && !way_awake[xs.req_way]);
  assign it_eligible = ready && it_array &&
      !(it.req_op == FOP_WRITE && way_pinned[it.req_way] && !way_awake[it.req_way]);

  assign grant_xs = xs_eligible && (!it_eligible || prefer_xs_q);
  assign grant_it = it_eligible && !grant_xs;

  // one move per cycle, beside the array access of either port
  assign move_xs = ready && xs_move && (!it_move || move_prefer_xs_q);
  assign move_it = ready && it_move && !move_xs;

  assign xs.req_ready  = grant_xs;
  assign it.req_ready  = grant_it;
  assign xs.move_ready = move_xs;
  assign it.move_ready = move_it;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_xs_q      <= 1'b1;
      move_prefer_xs_q <= 1'b1;
    end else begin
      if (xs_eligible && it_eligible) begin
        prefer_xs_q <= grant_it;
      end
      if (xs_move && it_move && ready) begin
        move_prefer_xs_q <= move_it;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ACCEPTED ACCESS
  // ---------------------------------------------------------------------------
  assign acc_valid = grant_xs || grant_it;
  assign acc_op    = grant_xs ? xs.req_op : it.req_op;
  assign acc_set   = grant_xs ? xs_set : it_set;
  assign acc_tag   = grant_xs ? xs_tag : it_tag;
  assign acc_way   = grant_xs ? xs.req_way : it.req_way;
  assign acc_pin   = grant_xs ? xs.req_pin : it.req_pin;

  always_comb begin
    acc_entry     = grant_xs ? xs.req_entry : it.req_entry;
    acc_entry.nru = 1'b1;
  end

  assign acc_read  = acc_valid && acc_op != FOP_WRITE;
  assign acc_write = acc_valid && acc_op == FOP_WRITE;

  assign move_go   = move_xs || move_it;
  assign move_from = move_xs ? xs.move_pin : it.move_pin;
  assign move_to   = move_xs ? xs.move_pin_to : it.move_pin_to;
  assign move_addr = move_xs ? xs.move_addr : it.move_addr;

endmodule
