// Crossing-snoop search port of the outbound tracker.
module sfx_out_search
  import sfx_pkg::*;
  import sfx_out_pkg::*;
#(
    parameter int ENTRIES = OUT_ENTRIES
) (
    input logic clk,
    input logic rst_n,

    input  out_info_t                info_q     [ENTRIES],
    input  out_ctrl_t                ctrl_q     [ENTRIES],
    output logic       [ENTRIES-1:0] snoop_mask,
    output line_addr_t               snoop_addr,
    input  logic       [ENTRIES-1:0] snoop_match,
    input  out_index_t               snoop_index,

    input logic [ENTRIES-1:0] pull_hit,  // pull acting on the entry in this cycle
    input logic [ENTRIES-1:0] end_hit,   // completion acting on the entry in this cycle

    input logic       retire_valid,
    input out_index_t retire_entry,

    output logic             take_valid,
    output out_index_t       take_entry,
    output socket_t          take_socket,
    output tag_t             take_tag,
    output logic       [1:0] take_meta,
    output search_hand_e     take_hand,

    sfx_search_if.responder search
);

  logic [ENTRIES-1:0] take_hit;
  logic [ENTRIES-1:0] fresh;
  logic [ENTRIES-1:0] class_busy;
  logic [ENTRIES-1:0] class_data;
  logic [ENTRIES-1:0] class_sent;
  logic [ENTRIES-1:0] class_held;
  logic found_busy;
  logic found_data;
  logic found_sent;
  logic found_held;
  logic release_req;
  search_state_e state;
  logic take_now;

  // WRITEBACK OWNERS
  // Only the active writeback of a line answers. Read entries and parked
  // writebacks are not a crossing.
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      snoop_mask[e] = info_q[e].is_wb && ctrl_q[e].state != OS_FREE && ctrl_q[e].state != OS_PARKED;
    end
  end

  assign snoop_addr = search.req_addr;

  // ANSWER CLASS OF EVERY ENTRY
  // The take is applied one cycle after the search, so the class reflects
  // the events that act in the search cycle. A take still in flight counts
  // as stale, and a pull in this cycle counts as already sent, because the
  // take would reach the entry after the pull. A link response acts one
  // cycle after it arrives, so a completion acting now has arrived before
  // the search and its entry no longer answers.
  assign take_hit   = ENTRIES'(take_valid) << take_entry;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      fresh[e] = !ctrl_q[e].stale && !take_hit[e] && !end_hit[e];
      class_busy[e] = ctrl_q[e].state == OS_WB_GO || ctrl_q[e].state == OS_WB_DATA_WAIT;
      class_data[e] = fresh[e] && !pull_hit[e] &&
          (ctrl_q[e].state == OS_WB_ISSUE || ctrl_q[e].state == OS_WB_PULL_WAIT);
      class_sent[e] = fresh[e] &&
          (ctrl_q[e].state == OS_WB_SEND || ctrl_q[e].state == OS_WB_COMP_WAIT ||
           (ctrl_q[e].state == OS_WB_PULL_WAIT && pull_hit[e]));
      class_held[e] = ctrl_q[e].snoop_held && ctrl_q[e].snoop_socket == search.req_socket;
    end
  end

  // At most one writeback owner matches, so each class is a plain OR.
  assign found_busy = |(snoop_match & class_busy);
  assign found_data = |(snoop_match & class_data);
  assign found_sent = |(snoop_match & class_sent);
  assign found_held = |(snoop_match & class_held);

  always_comb begin
    if (found_busy) state = SRCH_BUSY;
    else if (found_data) state = SRCH_DATA;
    else if (found_sent) state = SRCH_SENT;
    else state = SRCH_NONE;
  end

  // TAKE, APPLIED NEXT CYCLE
  // A release names the line again and acts on the data that the snoop's
  // first search holds. The held writeback is stale, so it is not found as
  // data, and it cannot retire before the release.
  assign release_req = search.req_hand == HAND_SEND || search.req_hand == HAND_DROP;
  assign take_now = search.req_valid && search.req_take && (release_req ? found_held : found_data);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_valid <= 1'b0;
    end else begin
      take_valid <= take_now;
    end
  end

  always_ff @(posedge clk) begin
    if (take_now) begin
      take_entry  <= snoop_index;
      take_socket <= search.req_socket;
      take_tag    <= search.req_tag;
      take_meta   <= search.req_meta;
      take_hand   <= search.req_hand;
    end
  end

  // ANSWER, NEXT CYCLE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      search.rsp_valid <= 1'b0;
      search.rsp_hit   <= 1'b0;
      search.rsp_index <= '0;
      search.rsp_tag   <= '0;
      search.rsp_state <= SRCH_NONE;
    end else begin
      search.rsp_valid <= search.req_valid;
      search.rsp_hit   <= search.req_valid && state != SRCH_NONE;
      search.rsp_index <= snoop_index;
      search.rsp_tag   <= '{space: TAG_OUT, index: snoop_index};
      search.rsp_state <= search.req_valid ? state : SRCH_NONE;
    end
  end

  // RELEASE OF A WRITEBACK
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      search.release_valid <= 1'b0;
      search.release_tag   <= '0;
    end else begin
      search.release_valid <= retire_valid && info_q[retire_entry].is_wb;
      search.release_tag   <= '{space: TAG_OUT, index: retire_entry};
    end
  end

endmodule
