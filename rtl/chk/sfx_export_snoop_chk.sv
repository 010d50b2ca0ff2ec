// Checker for sfx_export_snoop: eviction victims and entries, self-snoop contexts, waiters and holder answers.
module sfx_export_snoop_chk
  import sfx_pkg::*;
#(
    parameter int CONTEXTS         = IN_ENTRIES + XSNP_ENTRIES,
    parameter int EVICTION_ENTRIES = EVICT_ENTRIES,
    parameter int LINKS            = 1
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              evict_create,
    input logic                              evict_free_found,
    input logic       [                 4:0] create_index,
    input logic       [EVICTION_ENTRIES-1:0] evict_free,
    input logic       [EVICTION_ENTRIES-1:0] evict_owing,
    input line_addr_t                        evict_owed_line [EVICTION_ENTRIES],
    input line_addr_t                        lookup_addr,
    input line_addr_t                        victim_addr,
    input logic       [        CONTEXTS-1:0] ctx_busy,
    input logic       [        CONTEXTS-1:0] ctx_pinned,
    input line_addr_t                        ctx_addr        [        CONTEXTS],
    input logic       [        CONTEXTS-1:0] ctx_evict_wait,
    input logic       [                 4:0] ctx_evict_index [        CONTEXTS],
    input logic                              accept_self,
    input logic                              accept_self_ok,
    input logic                              fab_snp_ready,
    input logic                              filter_ready,
    input logic                              isolated,
    input logic                              link_snp_valid,
    input logic                              fab_rsp_valid,
    input logic                              fab_req_valid,
    input logic                              release_valid,

    // OUTPUT STREAMS
    input logic             [LINKS-1:0] link_usable,
    input logic                         link_snp_ready,
    input link_msg_t                    link_snp_data,
    input logic                         fab_req_ready,
    input fab_req_t                     fab_req_data,
    input logic                         fab_rsp_ready,
    input fab_rsp_t                     fab_rsp_data,
    input logic                         fab_dat_valid,
    input logic                         fab_dat_ready,
    input fab_dat_t                     fab_dat_data,
    input logic                         done_valid,
    input logic                         done_ready,
    input self_snoop_done_t             done_data,

    // HOLDER ANSWERS
    input socket_t                                 socket_id,
    input logic             [     MAX_SOCKETS-1:0] socket_usable,
    input logic                                    link_rsp_valid,
    input link_msg_t                               link_rsp_data,
    input logic                                    link_dat_valid,
    input link_dat_t                               link_dat_data,
    input logic                                    self_data_valid,
    input self_snoop_data_t                        self_data_data,
    input logic             [        CONTEXTS-1:0] ctx_snooping,
    input presence_t                               ctx_owed       [        CONTEXTS],
    input presence_t                               ctx_sent       [        CONTEXTS],
    input presence_t                               ctx_send       [        CONTEXTS],
    input logic             [EVICTION_ENTRIES-1:0] evict_snooping,
    input presence_t                               evict_owed     [EVICTION_ENTRIES]
);

  logic victim_pinned;
  logic two_waiters;

  always_comb begin
    victim_pinned = 1'b0;
    two_waiters   = 1'b0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (ctx_busy[c] && ctx_pinned[c] && ctx_addr[c] == victim_addr) begin
        victim_pinned = 1'b1;
      end
      for (int d = c + 1; d < CONTEXTS; d++) begin
        if (ctx_evict_wait[c] && ctx_evict_wait[d] && ctx_evict_index[c] == ctx_evict_index[d]) begin
          two_waiters = 1'b1;
        end
      end
    end
  end

  // the inbound and CompAck pins are checked by the filter and the testbench
  a_victim_not_pinned :
  assert property (@(posedge clk) disable iff (!rst_n) evict_create |-> !victim_pinned)
  else $error("sfx_export_snoop_chk: eviction victim is pinned by a snoop context");

  a_eviction_entry_kept :
  assert property (@(posedge clk) disable iff (!rst_n) evict_create |-> evict_free_found)
  else $error("sfx_export_snoop_chk: lookup answered with a victim and no eviction entry");

  a_eviction_in_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) evict_create |-> evict_free[create_index])
  else $error("sfx_export_snoop_chk: eviction created in a busy entry %0d", create_index);

  // An entry that owes a WbCancel takes only the victim of a lookup of the owed line.
  a_owing_entry_for_owed_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      evict_create && evict_owing[create_index] |->
      lookup_addr == evict_owed_line[create_index])
  else
    $error(
        "sfx_export_snoop_chk: victim of a lookup of line %h put in entry %0d, which owes a WbCancel for %h",
        lookup_addr,
        create_index,
        evict_owed_line[create_index]
    );

  a_self_snoop_context_free :
  assert property (@(posedge clk) disable iff (!rst_n) accept_self |-> accept_self_ok)
  else $error("sfx_export_snoop_chk: self-snoop for a busy inbound context");

  a_one_waiter_per_eviction :
  assert property (@(posedge clk) disable iff (!rst_n) !two_waiters)
  else $error("sfx_export_snoop_chk: two snoops wait on one eviction");

  a_no_link_traffic_isolated :
  assert property (@(posedge clk) disable iff (!rst_n) isolated |-> !link_snp_valid)
  else $error("sfx_export_snoop_chk: snoop sent on the link while isolated");

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {link_snp_valid, fab_rsp_valid, fab_req_valid, release_valid, fab_snp_ready}
  ))
  else $error("sfx_export_snoop_chk: unknown valid");

  // A snoop to a holder behind a link that went down is withdrawn, so the
  // hold checks pause while a link is unusable or the bridge is isolated.
  logic link_exception;

  assign link_exception = isolated || !(&link_usable);

  localparam int HOLD_W = $bits(fab_dat_t);  // widest stream, the others are extended

  property p_hold(logic valid, logic ready, logic [HOLD_W-1:0] data);
    @(posedge clk) disable iff (!rst_n || link_exception) valid && !ready |=> valid && $stable(
        data
    );
  endproperty

  a_link_snp_hold :
  assert property (p_hold(link_snp_valid, link_snp_ready, HOLD_W'(link_snp_data)))
  else $error("sfx_export_snoop_chk: link snoop changed while stalled");

  a_fab_req_hold :
  assert property (p_hold(fab_req_valid, fab_req_ready, HOLD_W'(fab_req_data)))
  else $error("sfx_export_snoop_chk: fabric request changed while stalled");

  a_fab_rsp_hold :
  assert property (p_hold(fab_rsp_valid, fab_rsp_ready, HOLD_W'(fab_rsp_data)))
  else $error("sfx_export_snoop_chk: fabric response changed while stalled");

  a_fab_dat_hold :
  assert property (p_hold(fab_dat_valid, fab_dat_ready, HOLD_W'(fab_dat_data)))
  else $error("sfx_export_snoop_chk: fabric data changed while stalled");

  a_done_hold :
  assert property (p_hold(done_valid, done_ready, HOLD_W'(done_data)))
  else $error("sfx_export_snoop_chk: self-snoop report changed while stalled");

  // flops take their reset at the first edge, so the check starts at the second
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !(link_snp_valid || fab_rsp_valid || fab_req_valid))
  else $error("sfx_export_snoop_chk: output valid during reset");

  // ---------------------------------------------------------------------------
  // HOLDER ANSWERS
  // ---------------------------------------------------------------------------
  localparam int SOCKETS = LINKS + 1;
  localparam int FOREIGN_ENTRIES = CONTEXTS - IN_ENTRIES;

  function automatic logic [SOCKET_W-1:0] remote_index(socket_t s, socket_t self);
    return SOCKET_W'((s - self - 1'b1) & SOCKET_W'(SOCKETS - 1));
  endfunction

  function automatic socket_t holder_socket(logic [SOCKET_W-1:0] remote, socket_t self);
    return socket_t'((self + remote + 1'b1) & SOCKET_W'(SOCKETS - 1));
  endfunction

  // Whether the context or eviction entry that a tag names still owes an
  // answer from the holder at remote index j.
  function automatic logic owes(tag_t tag, logic [SOCKET_W-1:0] j, logic [CONTEXTS-1:0] snooping,
                                presence_t owed[CONTEXTS], logic [EVICTION_ENTRIES-1:0] evicting,
                                presence_t evict_owed_of[EVICTION_ENTRIES]);
    int c;
    int v;
    c = int'(tag.index);
    v = int'(tag.index) & (EVICTION_ENTRIES - 1);
    unique case (tag.space)
      TAG_IN: return snooping[c] && owed[c][j];
      TAG_SNP: return c < FOREIGN_ENTRIES && snooping[IN_ENTRIES+c] && owed[IN_ENTRIES+c][j];
      TAG_EVICT: return evicting[v] && evict_owed_of[v][j];
      default: return 1'b0;
    endcase
  endfunction

  // Answers from a socket behind a link that fell, and anything after a
  // bridge-only reset, are left out because the engine drops them as errors.
  logic rsp_answer;
  logic dat_answer;
  logic self_answer;
  logic rsp_owed;
  logic dat_owed;
  logic self_owed;

  always_comb begin
    rsp_answer = link_rsp_valid && !isolated && socket_usable[link_rsp_data.socket] &&
        link_rsp_data.dst_tag.space inside {TAG_IN, TAG_SNP, TAG_EVICT} &&
        link_rsp_data.op inside {OP_W'(LRSP_SNP_I), OP_W'(LRSP_SNP_S), OP_W'(LRSP_SNP_POISON)};
    rsp_owed = owes(
      link_rsp_data.dst_tag,
      remote_index(
        link_rsp_data.socket, socket_id
      ),
      ctx_snooping,
      ctx_owed,
      evict_snooping,
      evict_owed
    );
    dat_answer = link_dat_valid && !isolated && socket_usable[link_dat_data.socket] &&
        link_dat_data.tag.space inside {TAG_SNP, TAG_EVICT};
    dat_owed = owes(
      link_dat_data.tag,
      remote_index(
        link_dat_data.socket, socket_id
      ),
      ctx_snooping,
      ctx_owed,
      evict_snooping,
      evict_owed
    );
    self_answer = self_data_valid && !isolated && socket_usable[self_data_data.socket];
    self_owed = owes(
      '{space: TAG_IN, index: self_data_data.index},
      remote_index(
        self_data_data.socket, socket_id
      ),
      ctx_snooping,
      ctx_owed,
      evict_snooping,
      evict_owed
    );
  end

  a_rsp_from_owing_holder :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_answer |-> rsp_owed)
  else $error("sfx_export_snoop_chk: snoop response from a holder that owes none");

  a_dat_from_owing_holder :
  assert property (@(posedge clk) disable iff (!rst_n) dat_answer |-> dat_owed)
  else $error("sfx_export_snoop_chk: snoop data from a holder that owes none");

  a_self_dat_from_owing_holder :
  assert property (@(posedge clk) disable iff (!rst_n) self_answer |-> self_owed)
  else $error("sfx_export_snoop_chk: self-snoop data from a holder that owes none");

  // Owed answers exist only while snooping, every one for a snoop sent and
  // none for a snoop still to send. A holder whose link was already down a
  // cycle ago is owed nothing.
  presence_t down;
  presence_t down_q;
  logic      owed_outside_snoop;
  logic      owed_not_sent;
  logic      owed_down;

  always_comb begin
    for (int j = 0; j < PRESENCE_W; j++) begin
      down[j] = !socket_usable[holder_socket(SOCKET_W'(j), socket_id)];
    end
    owed_outside_snoop = 1'b0;
    owed_not_sent = 1'b0;
    owed_down = 1'b0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (!ctx_snooping[c] && ctx_owed[c] != '0) begin
        owed_outside_snoop = 1'b1;
      end
      if ((ctx_owed[c] & ~ctx_sent[c]) != '0 || (ctx_owed[c] & ctx_send[c]) != '0) begin
        owed_not_sent = 1'b1;
      end
      if ((ctx_owed[c] & down & down_q) != '0) begin
        owed_down = 1'b1;
      end
    end
    for (int v = 0; v < EVICTION_ENTRIES; v++) begin
      if (!evict_snooping[v] && evict_owed[v] != '0) begin
        owed_outside_snoop = 1'b1;
      end
      if ((evict_owed[v] & down & down_q) != '0) begin
        owed_down = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      down_q <= '0;
    end else begin
      down_q <= down;
    end
  end

  a_nothing_owed_outside_snoop :
  assert property (@(posedge clk) disable iff (!rst_n) !owed_outside_snoop)
  else $error("sfx_export_snoop_chk: answer owed to an entry that is not snooping");

  a_owed_only_when_sent :
  assert property (@(posedge clk) disable iff (!rst_n) !owed_not_sent)
  else $error("sfx_export_snoop_chk: answer owed for a snoop not sent");

  a_nothing_owed_by_lost_socket :
  assert property (@(posedge clk) disable iff (!rst_n) !owed_down)
  else $error("sfx_export_snoop_chk: answer still owed by a socket whose link is down");

  // filter_ready is only used by the bind for the cover below
  c_snoop_before_ready :
  cover property (@(posedge clk) disable iff (!rst_n) !filter_ready && fab_snp_ready);

  // A lookup of an owed line puts its victim in the entry that owes the cancel.
  c_victim_in_owing_entry :
  cover property (@(posedge clk) disable iff (!rst_n) evict_create && evict_owing[create_index]);

  // A self-snoop for a remote read finds its line under back-invalidation.
  c_read_meets_back_invalidation :
  cover property (@(posedge clk) disable iff (!rst_n) ctx_evict_wait != '0);

endmodule
