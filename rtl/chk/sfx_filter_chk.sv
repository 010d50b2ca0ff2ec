// Assertions of the sharer filter, bound into sfx_sharer_filter.
module sfx_filter_chk
  import sfx_pkg::*;
#(
    parameter  int SETS       = FILTER_SETS,
    localparam int SET_W      = $clog2(SETS),
    localparam int LINE_TAG_W = LINE_W - SET_W
) (
    input logic clk,
    input logic rst_n,
    input logic ready,

    // CLIENT PORTS
    input logic                             xs_req_valid,
    input logic                             xs_req_ready,
    input filter_op_e                       xs_req_op,
    input line_addr_t                       xs_req_addr,
    input logic          [FILTER_WAY_W-1:0] xs_req_way,
    input filter_entry_t                    xs_req_entry,
    input logic          [       PIN_W-1:0] xs_req_pin,
    input logic                             xs_move_valid,
    input logic                             xs_move_ready,
    input line_addr_t                       xs_move_addr,
    input logic          [       PIN_W-1:0] xs_move_pin,
    input logic          [       PIN_W-1:0] xs_move_pin_to,
    input logic                             it_req_valid,
    input logic                             it_req_ready,
    input filter_op_e                       it_req_op,
    input line_addr_t                       it_req_addr,
    input logic          [FILTER_WAY_W-1:0] it_req_way,
    input filter_entry_t                    it_req_entry,
    input logic          [       PIN_W-1:0] it_req_pin,
    input logic                             it_move_valid,
    input logic                             it_move_ready,
    input line_addr_t                       it_move_addr,
    input logic          [       PIN_W-1:0] it_move_pin,
    input logic          [       PIN_W-1:0] it_move_pin_to,

    // ARRAY AND WAYS
    input logic [FILTER_WAYS-1:0] ram_en,
    input logic [FILTER_WAYS-1:0] ram_we,
    input logic [FILTER_WAYS-1:0] way_awake,
    input logic [FILTER_WAYS-1:0] way_retain,
    input logic [FILTER_WAYS-1:0] way_empty,
    input logic [ SET_W:0] way_count  [FILTER_WAYS],
    input logic                   queue_push,
    input logic                   queue_pop,
    input logic [            1:0] queue_valid,

    // SELECT STAGE
    input logic                    commit,
    input logic [       PIN_W-1:0] commit_pin,
    input logic [SET_W-1:0] commit_set,
    input logic [LINE_TAG_W-1:0] commit_tag,
    input logic [FILTER_WAY_W-1:0] commit_way,
    input logic                    reserved,
    input logic                    victim_live,
    input logic [LINE_TAG_W-1:0] victim_tag,
    input logic [ FILTER_WAYS-1:0] hit_ways,

    // PIN TABLE
    input logic [   PIN_SLOTS-1:0] slot_valid,
    input logic [SET_W-1:0] slot_set  [PIN_SLOTS],
    input logic [FILTER_WAY_W-1:0] slot_way  [PIN_SLOTS],
    input logic                    move_valid,
    input logic                    move_drop,
    input logic [       PIN_W-1:0] move_from,
    input logic [       PIN_W-1:0] move_to,
    input logic                    check_valid,
    input logic [       PIN_W-1:0] check_pin,
    input logic [SET_W-1:0] check_set,
    input logic [FILTER_WAY_W-1:0] check_way,
    input logic [LINE_TAG_W-1:0] check_tag,
    input logic                  all_pinned    // a lookup found every way of its set pinned
);

  // ---------------------------------------------------------------------------
  // HANDSHAKES
  // ---------------------------------------------------------------------------
  a_xs_idle_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !ready |-> !xs_req_ready)
  else $error("sfx_filter_chk: xs request accepted before the reset sweep ended");

  a_it_idle_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !ready |-> !it_req_ready)
  else $error("sfx_filter_chk: it request accepted before the reset sweep ended");

  a_xs_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      xs_req_valid && !xs_req_ready |=> xs_req_valid && $stable(
      xs_req_op
  ) && $stable(
      xs_req_addr
  ) && $stable(
      xs_req_way
  ) && $stable(
      xs_req_entry
  ) && $stable(
      xs_req_pin
  ))
  else $error("sfx_filter_chk: xs request changed while waiting");

  a_it_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      it_req_valid && !it_req_ready |=> it_req_valid && $stable(
      it_req_op
  ) && $stable(
      it_req_addr
  ) && $stable(
      it_req_way
  ) && $stable(
      it_req_entry
  ) && $stable(
      it_req_pin
  ))
  else $error("sfx_filter_chk: it request changed while waiting");

  a_one_array_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(xs_req_valid && xs_req_ready && it_req_valid && it_req_ready))
  else $error("sfx_filter_chk: two array accesses accepted in one cycle");

  a_no_move_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(xs_req_valid && xs_req_op == FOP_MOVE) && !(it_req_valid && it_req_op == FOP_MOVE))
  else $error("sfx_filter_chk: pin move offered on a request channel");

  // ---------------------------------------------------------------------------
  // MOVE CHANNELS
  // ---------------------------------------------------------------------------
  a_move_idle_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !ready |-> !xs_move_ready && !it_move_ready)
  else $error("sfx_filter_chk: move accepted before the reset sweep ended");

  a_xs_move_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      xs_move_valid && !xs_move_ready |=> xs_move_valid && $stable(
      xs_move_addr
  ) && $stable(
      xs_move_pin
  ) && $stable(
      xs_move_pin_to
  ))
  else $error("sfx_filter_chk: xs move changed while waiting");

  a_it_move_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      it_move_valid && !it_move_ready |=> it_move_valid && $stable(
      it_move_addr
  ) && $stable(
      it_move_pin
  ) && $stable(
      it_move_pin_to
  ))
  else $error("sfx_filter_chk: it move changed while waiting");

  a_one_move :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(xs_move_valid && xs_move_ready && it_move_valid && it_move_ready))
  else $error("sfx_filter_chk: two moves accepted in one cycle");

  // ---------------------------------------------------------------------------
  // ARRAY AND RETENTION
  // ---------------------------------------------------------------------------
  a_ram_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ram_en) && !$isunknown(ram_we))
  else $error("sfx_filter_chk: RAM enable unknown");

  a_no_access_asleep :
  assert property (@(posedge clk) disable iff (!rst_n) (ram_en & ~way_awake) == '0)
  else $error("sfx_filter_chk: RAM access to a way that is not awake (%b)", ram_en & ~way_awake);

  a_retain_only_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (way_retain & ~way_empty) == '0)
  else $error("sfx_filter_chk: way retained while it holds entries");

  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(queue_push && !queue_pop && queue_valid[1]))
  else $error("sfx_filter_chk: write queue overflow");

  a_queue_packed :
  assert property (@(posedge clk) disable iff (!rst_n) !(queue_valid[1] && !queue_valid[0]))
  else $error("sfx_filter_chk: write queue entry 1 valid without entry 0");

  for (genvar w = 0; w < FILTER_WAYS; w++) begin : g_way
    a_count_range :
    assert property (@(posedge clk) disable iff (!rst_n) way_count[w] <= (SET_W + 1)'(SETS))
    else $error("sfx_filter_chk: way %0d count %0d out of range", w, way_count[w]);
  end

  // ---------------------------------------------------------------------------
  // PINS
  // ---------------------------------------------------------------------------
  // The table keeps tags in its record RAM, so the checker follows each
  // slot's tag from the commits and moves.
  logic [LINE_TAG_W-1:0] slot_tag[PIN_SLOTS];

  always_ff @(posedge clk) begin
    if (move_valid && !move_drop) begin
      slot_tag[move_to] <= slot_tag[move_from];
    end
    if (commit) begin
      slot_tag[commit_pin] <= commit_tag;
    end
  end

  // the record read for a write check is the one its slot holds
  a_check_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_valid && slot_valid[check_pin] |->
      check_set == slot_set[check_pin] && check_way == slot_way[check_pin] &&
      check_tag == slot_tag[check_pin])
  else $error("sfx_filter_chk: slot %0d record differs from its pin", check_pin);

  a_hit_unique :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hit_ways))
  else $error("sfx_filter_chk: line hits in more than one way (%b)", hit_ways);

  // pins of one line share its way and a pinned way holds one line, checked
  // where a pin is taken; a foreign snoop may pin a line that an inbound
  // writeback already holds, so a line can have two slots
  always @(posedge clk) begin
    if (rst_n && commit) begin
      for (int s = 0; s < PIN_SLOTS; s++) begin
        if (slot_valid[s] && PIN_W'(s) != commit_pin && slot_set[s] == commit_set) begin
          a_line_one_way :
          assert (slot_tag[s] != commit_tag || slot_way[s] == commit_way)
          else
            $error(
                "sfx_filter_chk: line %h pinned in two ways by slots %0d and %0d",
                {
                  commit_tag, commit_set
                },
                s,
                commit_pin
            );
          a_way_one_line :
          assert (slot_way[s] != commit_way || slot_tag[s] == commit_tag)
          else
            $error(
                "sfx_filter_chk: set %0d way %0d pinned for two lines by slots %0d and %0d",
                commit_set,
                commit_way,
                s,
                commit_pin
            );
          a_victim_not_pinned :
          assert (!(reserved && victim_live && slot_tag[s] == victim_tag))
          else
            $error(
                "sfx_filter_chk: victim line %h is pinned by slot %0d", {victim_tag, commit_set}, s
            );
        end
      end
    end
  end

  // EVICTIONS BESIDE PINS
  logic set_has_pin;

  always_comb begin
    set_has_pin = 1'b0;
    for (int s = 0; s < PIN_SLOTS; s++) begin
      if (slot_valid[s] && PIN_W'(s) != commit_pin && slot_set[s] == commit_set) set_has_pin = 1'b1;
    end
  end

  c_evict_beside_pin :
  cover property (@(posedge clk) disable iff (!rst_n) commit && reserved && victim_live && set_has_pin);
  c_every_way_pinned :
  cover property (@(posedge clk) disable iff (!rst_n) all_pinned);

endmodule
