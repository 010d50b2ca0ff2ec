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
    input  logic                     snoop_hit,
    input  out_index_t               snoop_index,

    input logic       retire_valid,
    input out_index_t retire_entry,

    output logic             take_valid,
    output out_index_t       take_entry,
    output socket_t          take_socket,
    output tag_t             take_tag,
    output logic       [1:0] take_meta,

    sfx_search_if.responder search
);

  out_state_e hit_state;
  logic hit_stale;
  search_state_e state;

  // WRITEBACK OWNERS
  // Only the active writeback of a line answers. Read entries and parked
  // writebacks are not a crossing.
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      snoop_mask[e] = info_q[e].is_wb && ctrl_q[e].state != OS_FREE && ctrl_q[e].state != OS_PARKED;
    end
  end

  assign snoop_addr = search.req_addr;
  assign hit_state  = ctrl_q[snoop_index].state;
  assign hit_stale  = ctrl_q[snoop_index].stale;

  always_comb begin
    state = SRCH_NONE;
    if (snoop_hit) begin
      case (hit_state)
        OS_WB_GO, OS_WB_DATA_WAIT: state = SRCH_BUSY;
        OS_WB_ISSUE, OS_WB_PULL_WAIT: state = hit_stale ? SRCH_NONE : SRCH_DATA;
        OS_WB_SEND, OS_WB_COMP_WAIT: state = hit_stale ? SRCH_NONE : SRCH_SENT;
        default: state = SRCH_NONE;
      endcase
    end
  end

  // TAKE
  assign take_valid  = search.req_valid && search.req_take && state == SRCH_DATA;
  assign take_entry  = snoop_index;
  assign take_socket = search.req_socket;
  assign take_tag    = search.req_tag;
  assign take_meta   = search.req_meta;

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
