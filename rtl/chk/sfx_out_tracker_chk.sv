// Assertions on the outbound tracker: CAM uniqueness, wake lists, allocation, fairness and handshakes.
module sfx_out_tracker_chk
  import sfx_pkg::*;
  import sfx_out_pkg::*;
#(
    parameter int ENTRIES = OUT_ENTRIES
) (
    input logic                      clk,
    input logic                      rst_n,
    input out_info_t                 info_q           [ENTRIES],
    input out_ctrl_t                 ctrl_q           [ENTRIES],
    input out_ctrl_t                 ctrl_next        [ENTRIES],
    input logic                      info_write       [ENTRIES],
    input out_alloc_t                alloc,
    input out_retire_t               retire,
    input logic        [ GROUPS-1:0] group_req,
    input logic                      all_links_usable,
    input logic        [        6:0] free_count,
    input logic                      fab_rsp_out_valid,
    input logic                      fab_rsp_out_ready,
    input fab_rsp_t                  fab_rsp_out_data,
    input logic                      fab_dat_out_valid,
    input logic                      fab_dat_out_ready,
    input fab_dat_t                  fab_dat_out_data,
    input logic                      link_req_valid,
    input logic                      link_req_ready,
    input link_msg_t                 link_req_data,
    input logic                      link_rsp_valid,
    input logic                      link_rsp_ready,
    input link_msg_t                 link_rsp_data,
    input logic                      link_dat_valid,
    input logic                      link_dat_ready,
    input link_dat_t                 link_dat_data,
    input logic                      link_rsp_in_ready,
    input logic                      link_dat_in_ready,
    input logic                      wb_fifo_push,
    input logic        [        1:0] wb_fifo_count,
    input logic                      search_valid,
    input line_addr_t                search_addr,
    input logic        [ENTRIES-1:0] link_req_want,
    input logic                      link_req_pick,
    input out_index_t                link_req_entry,
    input logic        [ENTRIES-1:0] link_rsp_want,
    input logic                      link_rsp_pick,
    input out_index_t                link_rsp_entry,
    input logic        [ENTRIES-1:0] fab_rsp_want,
    input logic                      fab_rsp_pick,
    input out_index_t                fab_rsp_entry,
    input logic        [ENTRIES-1:0] fab_dat_want,
    input logic                      fab_dat_pick,
    input out_index_t                fab_dat_entry,
    input logic        [ENTRIES-1:0] link_dat_want,
    input logic                      link_dat_pick,
    input out_index_t                link_dat_entry,
    input logic        [ENTRIES-1:0] retire_want,
    input logic                      retire_pick,
    input out_index_t                retire_entry
);

  // Reset edges seen so far. Checker state starts from its initial value
  // because the first reset edge has not yet cleared the design.
  int reset_edges = 0;

  always @(posedge clk) begin
    if (!rst_n) reset_edges <= reset_edges + 1;
    else reset_edges <= 0;
  end

  localparam int GROUP_ENTRIES = (ENTRIES >= GROUPS) ? ENTRIES / GROUPS : 1;

  function automatic int group_of(out_index_t entry);
    return int'(entry) / GROUP_ENTRIES;
  endfunction

  logic cam_unique;
  logic changes_ok;
  logic lists_ok;
  logic [3:0] list_lengths;  // a list of one, two, three, four or more waiters exists
  logic [ENTRIES-1:0] active;
  logic [ENTRIES-1:0] parked;
  int free_entries;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      active[e] = ctrl_q[e].state != OS_FREE && ctrl_q[e].state != OS_PARKED;
      parked[e] = ctrl_q[e].state == OS_PARKED;
    end
  end

  // CAM UNIQUENESS
  always_comb begin
    cam_unique = 1'b1;
    for (int a = 0; a < ENTRIES; a++) begin
      for (int b = a + 1; b < ENTRIES; b++) begin
        if (active[a] && active[b] && info_q[a].addr == info_q[b].addr) cam_unique = 1'b0;
      end
    end
  end

  // WAKE LISTS
  // Walk every active owner's list. Each parked entry must be reached once,
  // from an owner of its own line, and the owner's tail must be the last
  // entry reached. A list longer than the pool has a loop.
  always_comb begin
    int reached[ENTRIES];
    lists_ok = 1'b1;
    list_lengths = '0;
    for (int e = 0; e < ENTRIES; e++) reached[e] = 0;
    for (int o = 0; o < ENTRIES; o++) begin
      if (active[o] && ctrl_q[o].next_valid) begin
        int current;
        int steps;
        current = o;
        steps   = 0;
        while (ctrl_q[current].next_valid && steps < ENTRIES) begin
          current = int'(ctrl_q[current].next);
          steps++;
          reached[current]++;
          if (!parked[current] || info_q[current].addr != info_q[o].addr) lists_ok = 1'b0;
        end
        if (steps >= ENTRIES || current != int'(ctrl_q[o].tail)) lists_ok = 1'b0;
        list_lengths[(steps>4?4 : steps)-1] = 1'b1;
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      if (parked[e] && reached[e] != 1) lists_ok = 1'b0;
      if (!parked[e] && reached[e] != 0) lists_ok = 1'b0;
    end
  end

  always_comb begin
    free_entries = 0;
    for (int e = 0; e < ENTRIES; e++) free_entries += int'(ctrl_q[e].state == OS_FREE);
  end

  // INVARIANTS
  a_cam_unique :
  assert property (@(posedge clk) disable iff (!rst_n) cam_unique)
  else $error("two active outbound entries hold one line");

  a_wake_lists :
  assert property (@(posedge clk) disable iff (!rst_n) lists_ok)
  else $error("wake list lost, duplicated or parked behind an inactive owner");

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(free_count) == free_entries)
  else $error("free entry count differs from the entry states");

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   alloc.valid |-> ctrl_q[alloc.entry].state == OS_FREE)
  else $error("allocation into an entry in use");

  a_retire_done :
  assert property (@(posedge clk) disable iff (!rst_n)
                   retire.valid |-> ctrl_q[retire.entry].state == OS_DONE)
  else $error("retirement of an entry that is not done");

  a_handover_parked :
  assert property (@(posedge clk) disable iff (!rst_n)
                   retire.valid && retire.next_valid |-> ctrl_q[retire.next].state == OS_PARKED)
  else $error("hand-over to an entry that is not parked");

  // SNOOP HAND-OVER
  // Data held for a snoop belongs to a stale writeback and is not owed to the
  // link engine until the release, and its entry cannot retire before.
  logic held_ok;
  logic held_send;
  logic held_end;
  logic held_done;

  always_comb begin
    held_ok   = 1'b1;
    held_send = 1'b0;
    held_end  = 1'b0;
    held_done = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (ctrl_q[e].snoop_held &&
          (ctrl_q[e].snoop_pending || !ctrl_q[e].stale || !info_q[e].is_wb)) begin
        held_ok = 1'b0;
      end
      if (ctrl_q[e].snoop_held && !ctrl_next[e].snoop_held) begin
        if (ctrl_next[e].snoop_pending) held_send = 1'b1;
        else held_end = 1'b1;
      end
      if (ctrl_q[e].snoop_held && ctrl_q[e].state == OS_DONE) held_done = 1'b1;
    end
  end

  a_snoop_held :
  assert property (@(posedge clk) disable iff (!rst_n) held_ok)
  else $error("held snoop data also owed, or held outside a stale writeback");

  a_retire_no_snoop_data :
  assert property (@(posedge clk) disable iff (!rst_n)
                   retire.valid |-> !ctrl_q[retire.entry].snoop_held &&
                                    !ctrl_q[retire.entry].snoop_pending)
  else $error("retirement of an entry that owes snoop data");

  c_snoop_release_send :
  cover property (@(posedge clk) disable iff (!rst_n) held_send);
  c_snoop_release_drop :
  cover property (@(posedge clk) disable iff (!rst_n) held_end);
  c_snoop_held_after_completion :
  cover property (@(posedge clk) disable iff (!rst_n) held_done);

  // GROUP CLOCK REQUESTS
  a_group_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) alloc.valid |-> group_req[group_of(
      alloc.entry
  )])
  else $error("allocation into a group whose clock is off");

  a_group_retire :
  assert property (@(posedge clk) disable iff (!rst_n) retire.valid |-> group_req[group_of(
      retire.entry
  )])
  else $error("retirement in a group whose clock is off");

  a_group_handover :
  assert property (@(posedge clk) disable iff (!rst_n)
                   retire.valid && retire.next_valid |-> group_req[group_of(
      retire.next
  )])
  else $error("hand-over into a group whose clock is off");

  // Every change of an entry must find its group's clock running.
  always_comb begin
    changes_ok = 1'b1;
    for (int e = 0; e < ENTRIES; e++) begin
      if ((info_write[e] || ctrl_next[e] != ctrl_q[e]) && !group_req[group_of(
              OUT_INDEX_W'(e)
          )]) begin
        changes_ok = 1'b0;
      end
    end
  end

  a_group_change :
  assert property (@(posedge clk) disable iff (!rst_n) changes_ok)
  else $error("entry changes in a group whose clock is off");

  a_group_reset :
  assert property (@(posedge clk) !rst_n |-> &group_req)
  else $error("group clocks off during reset");

  // HANDSHAKES
  // Link outputs may drop a message whose link has died, so their checks
  // hold while every link stays usable.
  a_fab_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fab_rsp_out_valid && !fab_rsp_out_ready |=>
                   fab_rsp_out_valid && $stable(
      fab_rsp_out_data
  ))
  else $error("fabric response changed before it was taken");

  a_fab_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fab_dat_out_valid && !fab_dat_out_ready |=>
                   fab_dat_out_valid && $stable(
      fab_dat_out_data
  ))
  else $error("fabric data changed before it was taken");

  a_link_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !all_links_usable)
                   link_req_valid && !link_req_ready |=>
                   !all_links_usable || (link_req_valid && $stable(
      link_req_data
  )))
  else $error("link request changed before it was taken");

  a_link_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !all_links_usable)
                   link_rsp_valid && !link_rsp_ready |=>
                   !all_links_usable || (link_rsp_valid && $stable(
      link_rsp_data
  )))
  else $error("link response changed before it was taken");

  a_link_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !all_links_usable)
                   link_dat_valid && !link_dat_ready |=>
                   !all_links_usable || (link_dat_valid && $stable(
      link_dat_data
  )))
  else $error("link data changed before it was taken");

  a_link_sinks :
  assert property (@(posedge clk) disable iff (!rst_n) link_rsp_in_ready && link_dat_in_ready)
  else $error("link responses or data not sunk");

  a_wb_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) wb_fifo_push |-> wb_fifo_count < 2'd2)
  else $error("writeback data FIFO overflow");

  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n && reset_edges != 0 |-> !fab_rsp_out_valid && !fab_dat_out_valid && !link_req_valid && !link_rsp_valid &&
      !link_dat_valid)
  else $error("tracker output valid during reset");

  // PICK FAIRNESS
  // A pick may pass over an entry that waits for it at most ENTRIES - 1
  // times, which is what a round-robin pick gives.
  localparam int PICKS = 6;

  logic [ENTRIES-1:0] pick_want[PICKS];
  logic pick_valid[PICKS];
  out_index_t pick_entry[PICKS];
  logic [7:0] passed[PICKS][ENTRIES];
  logic [PICKS-1:0] pick_fair;

  always_comb begin
    pick_want[0]  = link_req_want;
    pick_valid[0] = link_req_pick;
    pick_entry[0] = link_req_entry;
    pick_want[1]  = link_rsp_want;
    pick_valid[1] = link_rsp_pick;
    pick_entry[1] = link_rsp_entry;
    pick_want[2]  = fab_rsp_want;
    pick_valid[2] = fab_rsp_pick;
    pick_entry[2] = fab_rsp_entry;
    pick_want[3]  = fab_dat_want;
    pick_valid[3] = fab_dat_pick;
    pick_entry[3] = fab_dat_entry;
    pick_want[4]  = link_dat_want;
    pick_valid[4] = link_dat_pick;
    pick_entry[4] = link_dat_entry;
    pick_want[5]  = retire_want;
    pick_valid[5] = retire_pick;
    pick_entry[5] = retire_entry;
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PICKS; p++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (!rst_n || !pick_want[p][e] || (pick_valid[p] && pick_entry[p] == OUT_INDEX_W'(e))) begin
          passed[p][e] <= '0;
        end else if (pick_valid[p] && passed[p][e] != '1) begin
          passed[p][e] <= passed[p][e] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < PICKS; p++) begin
      pick_fair[p] = 1'b1;
      for (int e = 0; e < ENTRIES; e++) begin
        if (int'(passed[p][e]) >= ENTRIES) pick_fair[p] = 1'b0;
      end
    end
  end

  function automatic string pick_name(int p);
    case (p)
      0: return "link request";
      1: return "link response";
      2: return "fabric response";
      3: return "fabric data";
      4: return "link data";
      default: return "retire";
    endcase
  endfunction

  for (genvar p = 0; p < PICKS; p++) begin : g_pick
    a_pick_fair :
    assert property (@(posedge clk) disable iff (!rst_n) pick_fair[p])
    else $error("%s pick passed over a waiting entry %0d times", pick_name(p), ENTRIES);
  end

  // CROSSING SNOOPS
  logic crosses_read;
  logic crosses_upgrade;
  logic crosses_writeback;

  always_comb begin
    crosses_read = 1'b0;
    crosses_upgrade = 1'b0;
    crosses_writeback = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (search_valid && active[e] && info_q[e].addr == search_addr) begin
        if (ctrl_q[e].state == OS_RD_ISSUE || ctrl_q[e].state == OS_RD_WAIT) begin
          if (info_q[e].op == FREQ_UPGRADE) crosses_upgrade = 1'b1;
          else crosses_read = 1'b1;
        end
        if (info_q[e].is_wb) crosses_writeback = 1'b1;
      end
    end
  end

  c_snoop_crosses_read :
  cover property (@(posedge clk) disable iff (!rst_n) crosses_read);
  c_snoop_crosses_upgrade :
  cover property (@(posedge clk) disable iff (!rst_n) crosses_upgrade);
  c_snoop_crosses_writeback :
  cover property (@(posedge clk) disable iff (!rst_n) crosses_writeback);

  // WAKE LIST LENGTHS
  c_wake_list_one :
  cover property (@(posedge clk) disable iff (!rst_n) list_lengths[0]);
  c_wake_list_two :
  cover property (@(posedge clk) disable iff (!rst_n) list_lengths[1]);
  c_wake_list_four :
  cover property (@(posedge clk) disable iff (!rst_n) list_lengths[3]);

  // COVERAGE OF THE BYPASS CASES
  c_park :
  cover property (@(posedge clk) disable iff (!rst_n) alloc.valid && alloc.park);
  c_handover :
  cover property (@(posedge clk) disable iff (!rst_n) retire.valid && retire.next_valid);

endmodule
