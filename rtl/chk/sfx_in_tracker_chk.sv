// Checker for sfx_in_tracker: wake lists, allocation and credits.
module sfx_in_tracker_chk
  import sfx_pkg::*;
  import sfx_in_pkg::*;
#(
    parameter int LINKS = 1,
    parameter int DEAD_LINK_BOUND = 1024  // cycles
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         filter_ready,
    input logic                         req_valid,
    input logic                         req_ready,
    input logic                         alloc_pending,                   // stage 2 holds a request
    input logic                         free_found,
    input logic       [ IN_ENTRIES-1:0] cam_valid,
    input logic       [ IN_ENTRIES-1:0] cam_has_next,
    input logic       [            5:0] cam_next         [ IN_ENTRIES],
    input line_addr_t                   cam_addr         [ IN_ENTRIES],
    input logic       [ IN_ENTRIES-1:0] parked,
    input logic       [ACK_ENTRIES-1:0] ack_valid,
    input logic       [ACK_ENTRIES-1:0] ack_has_next,
    input logic       [            5:0] ack_next         [ACK_ENTRIES],
    input line_addr_t                   ack_addr         [ACK_ENTRIES],
    input logic       [MAX_SOCKETS-1:0] req_credit_return,
    input logic       [MAX_SOCKETS-1:0] snp_credit_return,
    input socket_t                      socket_id,
    input logic                         link_rsp_valid,
    input logic                         link_dat_valid,
    input logic                         fab_req_valid,
    input logic                         fab_snp_valid,
    input logic                         fab_rsp_valid,
    input logic                         fab_dat_valid,
    input logic                         report_push,
    input logic                         report_full,
    input req_entry_t                   entry_q          [ IN_ENTRIES],
    input logic       [MAX_SOCKETS-1:0] socket_usable,

    // OUTPUT STREAMS
    input logic      [LINKS-1:0] link_usable,
    input logic                  isolated,
    input logic                  link_rsp_ready,
    input link_msg_t             link_rsp_data,
    input logic                  link_dat_ready,
    input link_dat_t             link_dat_data,
    input logic                  fab_req_ready,
    input fab_req_t              fab_req_data,
    input logic                  fab_snp_ready,
    input fab_snp_t              fab_snp_data,
    input logic                  fab_rsp_ready,
    input fab_rsp_t              fab_rsp_data,
    input logic                  fab_dat_ready,
    input fab_dat_t              fab_dat_data
);

  // ---------------------------------------------------------------------------
  // WAKE LISTS
  // ---------------------------------------------------------------------------
  logic [IN_ENTRIES-1:0] has_owner;  // a parked entry is named by exactly one predecessor
  logic                  two_owners;

  always_comb begin
    for (int p = 0; p < IN_ENTRIES; p++) begin
      int named;
      named = 0;
      for (int i = 0; i < IN_ENTRIES; i++) begin
        if (cam_valid[i] && cam_has_next[i] && cam_next[i] == 6'(p) && cam_addr[i] == cam_addr[p]) begin
          named++;
        end
      end
      for (int k = 0; k < ACK_ENTRIES; k++) begin
        if (ack_valid[k] && ack_has_next[k] && ack_next[k] == 6'(p) && ack_addr[k] == cam_addr[p]) begin
          named++;
        end
      end
      has_owner[p] = named == 1;
    end
  end

  // one line owner among the request entries and the CompAck table
  always_comb begin
    two_owners = 1'b0;
    for (int i = 0; i < IN_ENTRIES; i++) begin
      for (int j = i + 1; j < IN_ENTRIES; j++) begin
        if (cam_valid[i] && cam_valid[j] && !parked[i] && !parked[j] && cam_addr[i] == cam_addr[j]) begin
          two_owners = 1'b1;
        end
      end
      for (int k = 0; k < ACK_ENTRIES; k++) begin
        if (cam_valid[i] && ack_valid[k] && !parked[i] && cam_addr[i] == ack_addr[k]) begin
          two_owners = 1'b1;
        end
      end
    end
  end

  for (genvar p = 0; p < IN_ENTRIES; p++) begin : g_parked
    a_parked_has_owner :
    assert property (@(posedge clk) disable iff (!rst_n) parked[p] |-> has_owner[p])
    else $error("sfx_in_tracker_chk: parked entry %0d is on no active wake list", p);
  end

  a_one_owner_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !two_owners)
  else $error("sfx_in_tracker_chk: two active transactions on one line");

  // waiters per owner, counted by line
  logic [3:0] list_lengths;  // a list of one, two, three, four or more waiters exists

  always_comb begin
    list_lengths = '0;
    for (int i = 0; i < IN_ENTRIES + ACK_ENTRIES; i++) begin
      logic owner;
      line_addr_t line;
      int waiters;
      owner = i < IN_ENTRIES ? cam_valid[i] && !parked[i] : ack_valid[i-IN_ENTRIES];
      line = i < IN_ENTRIES ? cam_addr[i] : ack_addr[i-IN_ENTRIES];
      waiters = 0;
      for (int p = 0; p < IN_ENTRIES; p++) begin
        if (owner && cam_valid[p] && parked[p] && cam_addr[p] == line) waiters++;
      end
      if (waiters > 0) list_lengths[(waiters>4?4 : waiters)-1] = 1'b1;
    end
  end

  c_wake_list_one :
  cover property (@(posedge clk) disable iff (!rst_n) list_lengths[0]);
  c_wake_list_two :
  cover property (@(posedge clk) disable iff (!rst_n) list_lengths[1]);
  c_wake_list_four :
  cover property (@(posedge clk) disable iff (!rst_n) list_lengths[3]);

  // ---------------------------------------------------------------------------
  // DRAIN AFTER A FATAL LINK ERROR
  // ---------------------------------------------------------------------------
  // An entry that waits on the link of a lost socket must free. The count
  // starts when the entry is seen in a link wait state and runs until the
  // entry frees, so it covers the filter move and fabric ports the drain
  // passes through afterwards. The bound is far above their waits in the
  // testbenches and far below the completion bound.
  localparam int DEAD_COUNT_W = $clog2(DEAD_LINK_BOUND + 1);

  logic [  IN_ENTRIES-1:0] link_wait;
  logic [  IN_ENTRIES-1:0] dead_wait_q;
  logic [DEAD_COUNT_W-1:0] dead_count_q[IN_ENTRIES];

  always_comb begin
    for (int i = 0; i < IN_ENTRIES; i++) begin
      unique case (entry_q[i].state)
        RQ_ERR_RSP, RQ_RD_ERR_RSP, RQ_RD_SEND_BUSY, RQ_WB_PULL, RQ_WB_DATA_WAIT, RQ_WB_COMP:
        link_wait[i] = !socket_usable[entry_q[i].socket];
        default: link_wait[i] = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < IN_ENTRIES; i++) begin
      if (!rst_n || entry_q[i].state == RQ_FREE || socket_usable[entry_q[i].socket]) begin
        dead_wait_q[i]  <= 1'b0;
        dead_count_q[i] <= '0;
      end else if (dead_wait_q[i] || link_wait[i]) begin
        dead_wait_q[i] <= 1'b1;
        if (dead_count_q[i] != DEAD_COUNT_W'(DEAD_LINK_BOUND)) begin
          dead_count_q[i] <= dead_count_q[i] + 1'b1;
        end
      end
    end
  end

  for (genvar i = 0; i < IN_ENTRIES; i++) begin : g_dead_link
    a_dead_link_entry_frees :
    assert property (@(posedge clk) disable iff (!rst_n)
                     dead_count_q[i] != DEAD_COUNT_W'(DEAD_LINK_BOUND))
    else
      $error(
          "sfx_in_tracker_chk: entry %0d waits on a lost link for %0d cycles", i, DEAD_LINK_BOUND
      );
  end

  // ---------------------------------------------------------------------------
  // ALLOCATION AND CREDITS
  // ---------------------------------------------------------------------------
  a_no_request_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && req_ready |-> filter_ready)
  else $error("sfx_in_tracker_chk: request accepted before the filter is ready");

  a_entry_for_every_request :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_pending |-> free_found)
  else $error("sfx_in_tracker_chk: request reached allocation with no free entry");

  a_credit_not_own_socket :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !req_credit_return[socket_id] && !snp_credit_return[socket_id])
  else $error("sfx_in_tracker_chk: credit returned to the own socket");

  a_report_room :
  assert property (@(posedge clk) disable iff (!rst_n) report_push |-> !report_full)
  else $error("sfx_in_tracker_chk: self-snoop data report queue overflow");

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {link_rsp_valid, link_dat_valid, fab_req_valid, fab_snp_valid, fab_rsp_valid, fab_dat_valid}
  ))
  else $error("sfx_in_tracker_chk: unknown valid");

  // A reply to a socket whose link went down is withdrawn, so the hold
  // checks pause while a link is unusable or the bridge is isolated.
  logic link_exception;

  assign link_exception = isolated || !(&link_usable);

  localparam int HOLD_W = $bits(fab_dat_t);  // widest stream, the others are extended

  property p_hold(logic valid, logic ready, logic [HOLD_W-1:0] data);
    @(posedge clk) disable iff (!rst_n || link_exception) valid && !ready |=> valid && $stable(
        data
    );
  endproperty

  a_link_rsp_hold :
  assert property (p_hold(link_rsp_valid, link_rsp_ready, HOLD_W'(link_rsp_data)))
  else $error("sfx_in_tracker_chk: link response changed while stalled");

  a_link_dat_hold :
  assert property (p_hold(link_dat_valid, link_dat_ready, HOLD_W'(link_dat_data)))
  else $error("sfx_in_tracker_chk: link data changed while stalled");

  a_fab_req_hold :
  assert property (p_hold(fab_req_valid, fab_req_ready, HOLD_W'(fab_req_data)))
  else $error("sfx_in_tracker_chk: fabric request changed while stalled");

  a_fab_snp_hold :
  assert property (p_hold(fab_snp_valid, fab_snp_ready, HOLD_W'(fab_snp_data)))
  else $error("sfx_in_tracker_chk: fabric snoop changed while stalled");

  a_fab_rsp_hold :
  assert property (p_hold(fab_rsp_valid, fab_rsp_ready, HOLD_W'(fab_rsp_data)))
  else $error("sfx_in_tracker_chk: fabric response changed while stalled");

  a_fab_dat_hold :
  assert property (p_hold(fab_dat_valid, fab_dat_ready, HOLD_W'(fab_dat_data)))
  else $error("sfx_in_tracker_chk: fabric data changed while stalled");

  // flops take their reset at the first edge, so the check starts at the second
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !(req_credit_return || snp_credit_return))
  else $error("sfx_in_tracker_chk: credit pulse during reset");

endmodule
