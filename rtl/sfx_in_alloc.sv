// Inbound allocation pipeline: line CAM stage, then allocation with the retire bypass.
module sfx_in_alloc
  import sfx_pkg::*;
  import sfx_in_pkg::*;
#(
    parameter int ENTRIES   = IN_ENTRIES,
    parameter int ACK_SLOTS = ACK_ENTRIES
) (
    input logic clk,
    input logic rst_n,
    sfx_cfg_if.user cfg,
    input logic filter_ready,
    input logic hold,  // the export search port is wanted by a woken entry

    sfx_stream_if.dst link_req_in,

    // LINE CAM CONTENTS
    input logic [ENTRIES-1:0] req_cam_valid,
    input logic [ENTRIES-1:0] req_cam_has_next,
    input line_addr_t req_cam_addr[ENTRIES],
    input logic [ACK_SLOTS-1:0] ack_cam_valid,
    input logic [ACK_SLOTS-1:0] ack_cam_has_next,
    input line_addr_t ack_cam_addr[ACK_SLOTS],

    // OWNERSHIP EVENTS OF THIS CYCLE
    input logic req_retire_valid,
    input logic [IN_INDEX_W-1:0] req_retire_index,
    input logic ack_retire_valid,
    input logic [ACK_INDEX_W-1:0] ack_retire_index,
    input logic move_valid,
    input logic [IN_INDEX_W-1:0] move_req_index,
    input logic [ACK_INDEX_W-1:0] move_ack_index,

    // EXPORT SEARCH
    output logic search_valid,
    output line_addr_t search_addr,
    input logic xs_rsp_hit,
    input tag_t xs_rsp_tag,
    input logic release_valid,
    input tag_t release_tag,

    // FREE ENTRY
    input logic free_found,
    input logic [IN_INDEX_W-1:0] free_index,

    // DECISION
    output logic alloc_valid,
    output logic [IN_INDEX_W-1:0] alloc_index,
    output link_msg_t alloc_msg,
    output logic alloc_not_home,
    output logic alloc_park,  // joins a wake list
    output logic alloc_tail_is_ack,
    output logic [IN_INDEX_W-1:0] alloc_tail_index,
    output logic alloc_xs_busy,  // export context of the line active
    output logic alloc_xs_released,  // and released in this cycle
    output tag_t alloc_xs_tag,
    output logic [ENTRIES-1:0] alloc_tail_hits  // registered, before this cycle's events
);

  // ---------------------------------------------------------------------------
  // STAGE 1: ACCEPT AND CAM COMPARE
  // ---------------------------------------------------------------------------
  logic s1_valid_q;
  link_msg_t s1_msg_q;
  logic [ENTRIES-1:0] s1_tail_req;
  logic [ACK_SLOTS-1:0] s1_tail_ack;
  logic s1_decode_hit;
  socket_t s1_decode_home;

  assign link_req_in.ready = rst_n && filter_ready && !hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= link_req_in.valid && link_req_in.ready;
    end
  end

  always_ff @(posedge clk) begin
    if (link_req_in.valid && link_req_in.ready) begin
      s1_msg_q <= link_req_in.data;
    end
  end

  for (genvar i = 0; i < ENTRIES; i++) begin : g_req_cam
    assign s1_tail_req[i] = req_cam_valid[i] && !req_cam_has_next[i] &&
                            req_cam_addr[i] == s1_msg_q.addr;
  end

  for (genvar k = 0; k < ACK_SLOTS; k++) begin : g_ack_cam
    assign s1_tail_ack[k] = ack_cam_valid[k] && !ack_cam_has_next[k] &&
                            ack_cam_addr[k] == s1_msg_q.addr;
  end

  sfx_addr_decode u_decode (
      .map (cfg.addr_map),
      .addr(s1_msg_q.addr),
      .hit (s1_decode_hit),
      .home(s1_decode_home)
  );

  assign search_valid = s1_valid_q;
  assign search_addr  = s1_msg_q.addr;

  // ---------------------------------------------------------------------------
  // EVENTS AS ONE-HOT VECTORS
  // ---------------------------------------------------------------------------
  logic [  ENTRIES-1:0] retire_req_vec;
  logic [  ENTRIES-1:0] move_req_vec;
  logic [ACK_SLOTS-1:0] retire_ack_vec;
  logic [ACK_SLOTS-1:0] move_ack_vec;

  assign retire_req_vec = req_retire_valid ? ENTRIES'(1) << req_retire_index : '0;
  assign move_req_vec   = move_valid ? ENTRIES'(1) << move_req_index : '0;
  assign retire_ack_vec = ack_retire_valid ? ACK_SLOTS'(1) << ack_retire_index : '0;
  assign move_ack_vec   = move_valid ? ACK_SLOTS'(1) << move_ack_index : '0;

  // ---------------------------------------------------------------------------
  // STAGE 2: ALLOCATION
  // ---------------------------------------------------------------------------
  logic s2_valid_q;
  link_msg_t s2_msg_q;
  logic s2_not_home_q;
  logic [ENTRIES-1:0] s2_tail_req_q;
  logic [ACK_SLOTS-1:0] s2_tail_ack_q;
  logic [ENTRIES-1:0] s2_tail_req;
  logic [ACK_SLOTS-1:0] s2_tail_ack;
  logic s2_moved_tail;
  logic same_line_alloc;
  logic [ENTRIES-1:0] s1_tail_req_next;
  logic [ACK_SLOTS-1:0] s1_tail_ack_next;

  // The CAM result of stage 1 misses the ownership events of its own cycle and
  // of the allocation cycle, so both are applied to the tail vector here.
  assign s2_moved_tail = |(s2_tail_req_q & move_req_vec);
  assign s2_tail_req = s2_tail_req_q & ~retire_req_vec & ~move_req_vec;
  assign s2_tail_ack = (s2_tail_ack_q & ~retire_ack_vec) | (s2_moved_tail ? move_ack_vec : '0);

  assign same_line_alloc = alloc_valid && !alloc_not_home && s2_msg_q.addr == s1_msg_q.addr;
  assign s1_tail_req_next = same_line_alloc ? ENTRIES'(1) << alloc_index :
                            s1_tail_req & ~retire_req_vec & ~move_req_vec;
  assign s1_tail_ack_next = same_line_alloc ? '0 :
                            (s1_tail_ack & ~retire_ack_vec) |
                            (|(s1_tail_req & move_req_vec) ? move_ack_vec : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_msg_q      <= s1_msg_q;
      s2_not_home_q <= !s1_decode_hit || s1_decode_home != cfg.socket_id;
      s2_tail_req_q <= s1_tail_req_next;
      s2_tail_ack_q <= s1_tail_ack_next;
    end
  end

  assign alloc_tail_hits = s2_valid_q ? s2_tail_req_q : '0;

  always_comb begin
    alloc_valid       = s2_valid_q && free_found;
    alloc_index       = free_index;
    alloc_msg         = s2_msg_q;
    alloc_not_home    = s2_not_home_q;
    alloc_park        = !s2_not_home_q && (|s2_tail_req || |s2_tail_ack);
    alloc_tail_is_ack = !(|s2_tail_req);
    alloc_tail_index  = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (s2_tail_req[i]) begin
        alloc_tail_index = IN_INDEX_W'(i);
      end
    end
    for (int k = ACK_SLOTS - 1; k >= 0; k--) begin
      if (s2_tail_ack[k] && alloc_tail_is_ack) begin
        alloc_tail_index = IN_INDEX_W'(k);
      end
    end
    alloc_xs_busy     = xs_rsp_hit;
    alloc_xs_tag      = xs_rsp_tag;
    alloc_xs_released = xs_rsp_hit && release_valid && release_tag == xs_rsp_tag;
  end

endmodule
