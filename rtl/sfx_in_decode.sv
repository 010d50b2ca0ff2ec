// Inbound tracker message decode: arriving data and responses matched to request entries.
module sfx_in_decode
  import sfx_pkg::*;
  import sfx_in_pkg::*;
#(
    parameter  int ENTRIES    = IN_ENTRIES,
    localparam int ERR_EVENTS = 6            // one per error condition
) (
    input logic       isolated,
    input req_entry_t entry_q [ENTRIES],

    // LINK DATA
    input  logic      link_write_valid,
    input  link_dat_t link_write,        // header only
    output logic      link_write_ok,
    output logic      link_write_snoop,  // self-snoop data, not writeback data
    output tag_t      link_write_tag,

    // FABRIC DATA
    input  logic     fab_write_valid,
    input  fab_dat_t fab_write,            // header only
    input  logic     fab_write_pop,
    input  logic     rsnp_data_ok,
    output logic     fab_write_mine,
    output logic     fab_write_ok,
    output logic     fab_write_unmatched,
    output tag_t     fab_write_tag,

    // LINK RESPONSES
    input  logic      link_rsp_valid,
    input  link_msg_t link_rsp,
    input  logic      ack_in_ok,
    output logic      ack_in_valid,
    output logic      link_cancel_ok,
    output tag_t      link_rsp_tag,

    // FABRIC RESPONSES
    input  logic     fab_rsp_valid,
    input  fab_rsp_t fab_rsp,
    input  logic     rsnp_answer_ok,
    output logic     rsnp_answer_valid,
    output logic     fab_rsp_mine,
    output tag_t     fab_rsp_tag,

    // SELF-SNOOP RESULTS
    input  logic                  done_valid,
    input  logic [IN_INDEX_W-1:0] done_data_index,
    output logic                  done_ok,
    output logic [IN_INDEX_W-1:0] done_index,

    // ALLOCATION OF A LINE NOT HOMED HERE
    input  logic       alloc_valid,
    input  logic       alloc_not_home,
    input  line_addr_t alloc_addr,
    output err_event_t err           [ERR_EVENTS]
);

  req_entry_t link_write_entry;
  req_entry_t fab_write_entry;
  req_entry_t fab_rsp_entry;

  // a smaller build has no entry behind the upper tag indexes
  function automatic logic in_range(logic [IN_INDEX_W-1:0] index);
    return {1'b0, index} < (IN_INDEX_W + 1)'(ENTRIES);
  endfunction

  // Each tag names a request entry of this build or none.
  logic link_write_known;
  logic fab_write_known;
  logic link_rsp_known;
  logic fab_rsp_known;
  logic done_known;

  // ---------------------------------------------------------------------------
  // DATA
  // ---------------------------------------------------------------------------
  assign link_write_tag = link_write.tag;
  assign link_write_entry = entry_q[link_write_tag.index];
  assign link_write_snoop = link_write.meta != DMETA_WB_DATA;
  assign link_write_known = link_write_tag.space == TAG_IN && in_range(link_write_tag.index);
  assign link_write_ok    = link_write_valid && link_write_known &&
                            ((link_write_snoop && link_write_entry.state == RQ_RD_WAIT &&
                              !link_write_entry.done_seen) ||
                             (!link_write_snoop && link_write_entry.state == RQ_WB_DATA_WAIT));

  assign fab_write_tag = tag_t'(fab_write.tag);
  assign fab_write_entry = entry_q[fab_write_tag.index];
  assign fab_write_known = fab_write_tag.space == TAG_IN && in_range(fab_write_tag.index);
  assign fab_write_mine  = fab_write_valid && fab_write_known &&
                           fab_write.op == FDAT_DATA && fab_write_entry.state == RQ_RD_WAIT &&
                           !fab_write_entry.data_seen;
  assign fab_write_ok = fab_write_mine || rsnp_data_ok;
  assign fab_write_unmatched = fab_write_valid && fab_write_pop && !fab_write_ok;

  // ---------------------------------------------------------------------------
  // RESPONSES
  // ---------------------------------------------------------------------------
  assign link_rsp_tag = link_rsp.dst_tag;
  assign link_rsp_known = link_rsp_tag.space == TAG_IN && in_range(link_rsp_tag.index);
  assign ack_in_valid = link_rsp_valid && link_rsp.op == OP_W'(LRSP_COMP_ACK);
  assign link_cancel_ok    = link_rsp_valid && link_rsp.op == OP_W'(LRSP_WB_CANCEL) &&
                             link_rsp_known &&
                             entry_q[link_rsp_tag.index].state == RQ_WB_DATA_WAIT;

  assign fab_rsp_entry = entry_q[fab_rsp_tag.index];
  assign fab_rsp_tag = tag_t'(fab_rsp.tag);
  assign fab_rsp_known = fab_rsp_tag.space == TAG_IN && in_range(fab_rsp_tag.index);
  assign rsnp_answer_valid = fab_rsp_valid;
  assign fab_rsp_mine      = fab_rsp_valid && fab_rsp_known &&
                             ((fab_rsp.op == FRSP_WB_GO && fab_rsp_entry.state == RQ_WB_GO_WAIT) ||
                              (fab_rsp.op == FRSP_ERR_COMP &&
                               (fab_rsp_entry.state == RQ_RD_WAIT || fab_rsp_entry.state == RQ_WB_GO_WAIT)));

  assign done_index = done_data_index;
  assign done_known = in_range(done_index);
  assign done_ok    = done_valid && done_known &&
                      entry_q[done_index].state == RQ_RD_WAIT && !entry_q[done_index].done_seen;

  // ---------------------------------------------------------------------------
  // ERRORS
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int e = 0; e < ERR_EVENTS; e++) begin
      err[e]        = '0;
      err[e].code   = ERR_NO_ENTRY;
      err[e].source = SRC_IN_TRACKER;
    end

    // request for a line not homed here
    err[0].valid = alloc_valid && alloc_not_home;
    err[0].code  = ERR_NOT_HOME;
    err[0].addr  = alloc_addr;

    // unmatched link data
    err[1].valid = link_write_valid && !link_write_ok;

    // unmatched link response
    err[2].valid = link_rsp_valid && !ack_in_ok && !link_cancel_ok;
    err[2].addr  = link_rsp.addr;

    // unmatched fabric response
    err[3].valid = fab_rsp_valid && !fab_rsp_mine && !rsnp_answer_ok && !isolated;
    err[3].addr  = fab_rsp.addr;

    // unmatched fabric data
    err[4].valid = fab_write_unmatched && !isolated;
    err[4].addr  = fab_write.addr;

    // unmatched self-snoop result
    err[5].valid = done_valid && !done_ok;
  end

endmodule
