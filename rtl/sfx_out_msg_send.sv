// Message senders of the outbound tracker: link requests, link responses and fabric responses.
module sfx_out_msg_send
  import sfx_pkg::*;
  import sfx_out_pkg::*;
#(
    parameter int SOCKETS = 2,
    parameter int ENTRIES = OUT_ENTRIES
) (
    input logic clk,
    input logic rst_n,

    input out_info_t                 info_q   [ENTRIES],
    input out_ctrl_t                 ctrl_q   [ENTRIES],
    input logic      [  ENTRIES-1:0] dead,
    input socket_t                   socket_id,
    input logic      [MAX_LINKS-1:0] usable,

    output logic                     link_req_pick_valid,
    output out_index_t               link_req_pick_entry,
    output logic                     link_rsp_pick_valid,
    output out_index_t               link_rsp_pick_entry,
    output logic                     fab_rsp_pick_valid,
    output out_index_t               fab_rsp_pick_entry,
    output logic                     link_req_room,
    output logic                     link_rsp_room,
    output logic                     fab_rsp_room,
    output logic       [ENTRIES-1:0] link_req_offered,     // read request offered to the link

    // PULL TAG RAM, READ AT THE LINK RESPONSE PICK
    output logic       cancel_tag_read,
    output out_index_t cancel_tag_entry,
    input  tag_t       cancel_pull_tag,

    sfx_stream_if.src link_req,
    sfx_stream_if.src link_rsp,
    sfx_stream_if.src fab_rsp_out
);

  localparam int FIFO_DEPTH = 2;
  localparam int RSP_FIFO_DEPTH = 3;  // one more for the message in the read stage
  localparam int COUNT_W = $clog2(RSP_FIFO_DEPTH + 1);

  logic [ENTRIES-1:0] want_link_req;
  logic [ENTRIES-1:0] want_link_rsp;
  logic [ENTRIES-1:0] want_fab_rsp;
  logic [OUT_INDEX_W:0] link_req_first;
  logic [OUT_INDEX_W:0] link_rsp_first;
  logic [OUT_INDEX_W:0] fab_rsp_first;
  out_index_t link_req_start;  // one past the last pick
  out_index_t link_rsp_start;
  out_index_t fab_rsp_start;

  link_msg_t link_req_msg;
  link_msg_t link_rsp_pick_msg;
  logic link_rsp_stage_valid;
  link_msg_t link_rsp_stage;
  link_msg_t link_rsp_msg;
  fab_rsp_t fab_rsp_msg;

  link_msg_t link_req_head;
  link_msg_t link_rsp_head;
  fab_rsp_t fab_rsp_head;
  logic link_req_empty;
  logic link_rsp_empty;
  logic fab_rsp_empty;
  logic [COUNT_W-1:0] link_req_count;
  logic [COUNT_W-1:0] link_rsp_count;
  logic [COUNT_W-1:0] fab_rsp_count;
  logic link_req_head_ok;
  logic link_rsp_head_ok;

  // WANTS
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      want_link_req[e] = !dead[e] &&
          (ctrl_q[e].state == OS_RD_ISSUE || ctrl_q[e].state == OS_WB_ISSUE);
      want_link_rsp[e] = !dead[e] &&
          (ctrl_q[e].state == OS_RD_COMP_ACK || ctrl_q[e].state == OS_WB_CANCEL);
      want_fab_rsp[e] = ctrl_q[e].state == OS_WB_GO || ctrl_q[e].state == OS_RD_ERR_COMP;
    end
  end

  // PICKS
  // Every sender picks round robin from the entry after its last pick.
  // Allocation refills the lowest free entries first, so a lowest-first pick
  // would pass over a higher entry for as long as the load lasts.
  assign link_req_first = find_next(OUT_ENTRIES'(want_link_req), link_req_start);
  assign link_rsp_first = find_next(OUT_ENTRIES'(want_link_rsp), link_rsp_start);
  assign fab_rsp_first = find_next(OUT_ENTRIES'(want_fab_rsp), fab_rsp_start);

  assign link_req_room = link_req_count < COUNT_W'(FIFO_DEPTH);
  assign link_rsp_room = link_rsp_count + COUNT_W'(link_rsp_stage_valid) < COUNT_W'(RSP_FIFO_DEPTH);
  assign fab_rsp_room = fab_rsp_count < COUNT_W'(FIFO_DEPTH);

  assign link_req_pick_valid = link_req_first[OUT_INDEX_W] && link_req_room;
  assign link_req_pick_entry = link_req_first[OUT_INDEX_W-1:0];
  assign link_rsp_pick_valid = link_rsp_first[OUT_INDEX_W] && link_rsp_room;
  assign link_rsp_pick_entry = link_rsp_first[OUT_INDEX_W-1:0];
  assign fab_rsp_pick_valid = fab_rsp_first[OUT_INDEX_W] && fab_rsp_room;
  assign fab_rsp_pick_entry = fab_rsp_first[OUT_INDEX_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_req_start <= '0;
      link_rsp_start <= '0;
      fab_rsp_start  <= '0;
    end else begin
      if (link_req_pick_valid) link_req_start <= link_req_pick_entry + 1'b1;
      if (link_rsp_pick_valid) link_rsp_start <= link_rsp_pick_entry + 1'b1;
      if (fab_rsp_pick_valid) fab_rsp_start <= fab_rsp_pick_entry + 1'b1;
    end
  end

  // LINK REQUEST
  always_comb begin
    link_req_msg         = '0;
    link_req_msg.socket  = info_q[link_req_pick_entry].home;
    link_req_msg.vc      = VC_REQ;
    link_req_msg.addr    = info_q[link_req_pick_entry].addr;
    link_req_msg.src_tag = '{space: TAG_OUT, index: link_req_pick_entry};
    case (info_q[link_req_pick_entry].op)
      FREQ_WB: link_req_msg.op = LREQ_WB;
      FREQ_RD_SHARED: link_req_msg.op = LREQ_RD_SHARED;
      default: link_req_msg.op = LREQ_RD_OWN;
    endcase
  end

  // LINK RESPONSE
  // A WbCancel names the home's pull tag, which is read from its RAM at the
  // pick, so a response is queued one cycle after its pick.
  always_comb begin
    link_rsp_pick_msg         = '0;
    link_rsp_pick_msg.socket  = info_q[link_rsp_pick_entry].home;
    link_rsp_pick_msg.vc      = VC_RSP;
    link_rsp_pick_msg.addr    = info_q[link_rsp_pick_entry].addr;
    link_rsp_pick_msg.src_tag = '{space: TAG_OUT, index: link_rsp_pick_entry};
    if (ctrl_q[link_rsp_pick_entry].state == OS_WB_CANCEL) link_rsp_pick_msg.op = LRSP_WB_CANCEL;
    else link_rsp_pick_msg.op = LRSP_COMP_ACK;
  end

  assign cancel_tag_read  = link_rsp_pick_valid;
  assign cancel_tag_entry = link_rsp_pick_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) link_rsp_stage_valid <= 1'b0;
    else link_rsp_stage_valid <= link_rsp_pick_valid;
  end

  always_ff @(posedge clk) begin
    if (link_rsp_pick_valid) link_rsp_stage <= link_rsp_pick_msg;
  end

  always_comb begin
    link_rsp_msg = link_rsp_stage;
    if (link_rsp_stage.op == LRSP_WB_CANCEL) link_rsp_msg.dst_tag = cancel_pull_tag;
  end

  // FABRIC RESPONSE
  // A writeback to a dead link or from an isolated bridge is refused before
  // any data moves.
  always_comb begin
    fab_rsp_msg = '0;
    fab_rsp_msg.op = (dead[fab_rsp_pick_entry] ||
                      ctrl_q[fab_rsp_pick_entry].state == OS_RD_ERR_COMP) ?
        FRSP_ERR_COMP : FRSP_WB_GO;
    fab_rsp_msg.dst = info_q[fab_rsp_pick_entry].src;
    fab_rsp_msg.src = NODE_BRIDGE;
    fab_rsp_msg.tag = info_q[fab_rsp_pick_entry].txn;
    fab_rsp_msg.addr = info_q[fab_rsp_pick_entry].addr;
  end

  // OUTPUT QUEUES
  // A queued link message whose link has died is dropped at the head, so
  // nothing is offered to a link that is not usable.
  assign link_req_head_ok = link_ok(usable, socket_id, link_req_head.socket, SOCKETS);
  assign link_rsp_head_ok = link_ok(usable, socket_id, link_rsp_head.socket, SOCKETS);

  sfx_fabric_fifo #(
      .T    (link_msg_t),
      .DEPTH(FIFO_DEPTH)
  ) u_link_req_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (link_req_pick_valid),
      .push_data(link_req_msg),
      .pop      (!link_req_empty && (link_req.ready || !link_req_head_ok)),
      .head     (link_req_head),
      .empty    (link_req_empty),
      .count    (link_req_count)
  );

  // OFFERED REQUESTS
  // A request queued when its link falls is dropped at the head unseen, and
  // its read must then drain with ErrComp. The bit is cleared from the entry
  // state and not from the pick to stay off the pick path. The flops run on
  // the ungated clock to keep the link status off the group clock enables.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_req_offered <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (ctrl_q[e].state == OS_RD_ISSUE) begin
          link_req_offered[e] <= 1'b0;
        end else if (link_req.valid && link_req_head.src_tag.index == ENTRY_W'(e)) begin
          link_req_offered[e] <= 1'b1;
        end
      end
    end
  end

  sfx_fabric_fifo #(
      .T    (link_msg_t),
      .DEPTH(RSP_FIFO_DEPTH)
  ) u_link_rsp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (link_rsp_stage_valid),
      .push_data(link_rsp_msg),
      .pop      (!link_rsp_empty && (link_rsp.ready || !link_rsp_head_ok)),
      .head     (link_rsp_head),
      .empty    (link_rsp_empty),
      .count    (link_rsp_count)
  );

  sfx_fabric_fifo #(
      .T    (fab_rsp_t),
      .DEPTH(FIFO_DEPTH)
  ) u_fab_rsp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fab_rsp_pick_valid),
      .push_data(fab_rsp_msg),
      .pop      (fab_rsp_out.valid && fab_rsp_out.ready),
      .head     (fab_rsp_head),
      .empty    (fab_rsp_empty),
      .count    (fab_rsp_count)
  );

  assign link_req.valid    = !link_req_empty && link_req_head_ok;
  assign link_req.data     = link_req_head;
  assign link_rsp.valid    = !link_rsp_empty && link_rsp_head_ok;
  assign link_rsp.data     = link_rsp_head;
  assign fab_rsp_out.valid = !fab_rsp_empty;
  assign fab_rsp_out.data  = fab_rsp_head;

endmodule
