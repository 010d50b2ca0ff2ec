// CompAcks to the home agents: from the CompAck table, and for unmatched data while isolated.
module sfx_in_home_ack
  import sfx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic isolated,

    // UNMATCHED HOME DATA
    input  logic     candidate,  // head matches no entry, popped or not
    input  logic     unmatched,
    input  fab_dat_t data,       // header only
    output logic     data_hold,  // keep the head until the queue has room

    // COMPACK TABLE
    input  logic     ack_rsp_valid,
    output logic     ack_rsp_ready,
    input  fab_rsp_t ack_rsp,

    sfx_stream_if.src fab_rsp_out
);

  localparam int SINK_DEPTH = 4;

  typedef struct packed {
    node_t dst;
    home_tag_t tag;
    line_addr_t addr;
  } sink_t;

  // While isolated, home data that matches no entry still gets its CompAck so
  // that the home agent unlocks the line. A first beat that finds the queue
  // full stays at the head of the data queue until an entry drains.
  logic  sink_want;
  logic  sink_push;
  sink_t sink_head;
  logic  sink_empty;
  logic  sink_full;
  logic  ack_hold_q;
  logic  sink_first;

  assign sink_want = isolated && data.op == FDAT_DATA && !data.beat;
  assign sink_push = unmatched && sink_want;
  assign data_hold = candidate && sink_want && sink_full;

  sfx_in_fifo #(
      .T    (sink_t),
      .DEPTH(SINK_DEPTH)
  ) u_sink_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (sink_push),
      .push_data('{dst: data.src, tag: data.home_tag, addr: data.addr}),
      .pop      (sink_first && fab_rsp_out.ready),
      .head     (sink_head),
      .empty    (sink_empty),
      .full     (sink_full),
      .count    ()
  );

  // a stalled table CompAck keeps the port ahead of a later sink entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_hold_q <= 1'b0;
    end else begin
      ack_hold_q <= fab_rsp_out.valid && !fab_rsp_out.ready && !sink_first;
    end
  end

  assign sink_first = !sink_empty && !ack_hold_q;

  always_comb begin
    fab_rsp_out.valid = !sink_empty || ack_rsp_valid;
    fab_rsp_out.data  = ack_rsp;
    if (sink_first) begin
      fab_rsp_out.data.op   = FRSP_COMP_ACK;
      fab_rsp_out.data.dst  = sink_head.dst;
      fab_rsp_out.data.src  = NODE_BRIDGE;
      fab_rsp_out.data.tag  = sink_head.tag;
      fab_rsp_out.data.addr = sink_head.addr;
    end
  end

  assign ack_rsp_ready = !sink_first && fab_rsp_out.ready;

endmodule
