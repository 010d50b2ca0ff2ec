// Checker for sfx_export_snoop: eviction victims, self-snoop contexts and waiters.
module sfx_export_snoop_chk
  import sfx_pkg::*;
#(
    parameter int CONTEXTS = IN_ENTRIES + XSNP_ENTRIES,
    parameter int LINKS    = 1
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      evict_create,
    input logic                      evict_free_found,
    input line_addr_t                victim_addr,
    input logic       [CONTEXTS-1:0] ctx_busy,
    input logic       [CONTEXTS-1:0] ctx_pinned,
    input line_addr_t                ctx_addr        [CONTEXTS],
    input logic       [CONTEXTS-1:0] ctx_evict_wait,
    input logic       [         4:0] ctx_evict_index [CONTEXTS],
    input logic                      accept_self,
    input logic                      accept_self_ok,
    input logic                      fab_snp_ready,
    input logic                      filter_ready,
    input logic                      isolated,
    input logic                      link_snp_valid,
    input logic                      fab_rsp_valid,
    input logic                      fab_req_valid,
    input logic                      release_valid,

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
    input self_snoop_done_t             done_data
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

  // filter_ready is only used by the bind for the cover below
  c_snoop_before_ready :
  cover property (@(posedge clk) disable iff (!rst_n) !filter_ready && fab_snp_ready);

endmodule
