// Link port of the export snoop engine: snoops to remote holders and their answers.
module sfx_export_link_port
  import sfx_pkg::*;
  import sfx_export_pkg::*;
#(
    parameter int SOCKETS         = 2,
    parameter int FOREIGN_ENTRIES = sfx_pkg::XSNP_ENTRIES
) (
    input logic clk,
    input logic rst_n,
    input socket_t socket_id,
    input logic [MAX_SOCKETS-1:0] socket_usable,
    sfx_export_ctx_if.reader ctx,
    sfx_export_link_side_if.port side,
    sfx_stream_if.src link_snp,
    sfx_stream_if.dst link_rsp_in,
    sfx_stream_if.dst link_dat_in,
    sfx_stream_if.dst self_snoop_data
);

  function automatic socket_t holder_socket(logic [SOCKET_W-1:0] remote, socket_t self);
    return socket_t'((self + remote + 1'b1) & SOCKET_W'(SOCKETS - 1));
  endfunction

  function automatic logic [SOCKET_W-1:0] remote_index(socket_t s, socket_t self);
    return SOCKET_W'((s - self - 1'b1) & SOCKET_W'(SOCKETS - 1));
  endfunction

  // ---------------------------------------------------------------------------
  // SNOOPS
  // ---------------------------------------------------------------------------
  // The snoop is picked into an output register, and a context or eviction
  // entry counts its snoop as sent when the register takes it. A registered
  // snoop to a socket whose link went down is dropped, because its sender has
  // already stopped waiting for the answer.
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t      snoop_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  link_msg_t snoop_pick;
  logic      snoop_load;
  logic      out_valid_q;
  link_msg_t out_q;
  logic      out_live;

  assign out_live         = out_valid_q && socket_usable[out_q.socket];
  assign snoop_load       = !out_live || link_snp.ready;
  assign side.snoop_index = side.snoop_sel[CTX_W-1:0];
  assign snoop_ctx        = ctx.ctx[side.snoop_index];
  assign side.snoop_valid = side.snoop_sel[CTX_W] && snoop_load;

  always_comb begin
    side.snoop_remote = '0;
    for (int j = PRESENCE_W - 1; j >= 0; j--) begin
      if (snoop_ctx.send_mask[j]) begin
        side.snoop_remote = SOCKET_W'(j);
      end
    end
  end

  // context snoops ahead of back-invalidations
  always_comb begin
    snoop_pick = side.evict_snoop;
    if (side.snoop_sel[CTX_W]) begin
      snoop_pick.socket = holder_socket(side.snoop_remote, socket_id);
      snoop_pick.vc = VC_SNP;
      snoop_pick.op = (snoop_ctx.op == FSNP_INV) ? OP_W'(LSNP_INV) : OP_W'(LSNP_SHARED);
      snoop_pick.addr = snoop_ctx.addr;
      snoop_pick.src_tag = (side.snoop_index < CTX_W'(IN_ENTRIES)) ?
      '{space: TAG_IN, index: ENTRY_W'(side.snoop_index)}
      :
      '{space: TAG_SNP, index: ENTRY_W'(side.snoop_index - CTX_W'(IN_ENTRIES))};
      snoop_pick.dst_tag = '0;
      snoop_pick.state = '0;
      snoop_pick.poison = 1'b0;
    end
  end

  assign side.evict_snoop_ready = !side.snoop_sel[CTX_W] && snoop_load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (snoop_load) begin
      out_valid_q <= side.snoop_sel[CTX_W] || side.evict_snoop_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (snoop_load) begin
      out_q <= snoop_pick;
    end
  end

  assign link_snp.valid = out_live;
  assign link_snp.data  = out_q;

  // ---------------------------------------------------------------------------
  // RESPONSES FROM THE HOLDERS
  // ---------------------------------------------------------------------------
  tag_t                rsp_tag;
  tag_t                dat_tag;
  logic [SOCKET_W-1:0] rsp_remote;
  logic [SOCKET_W-1:0] dat_remote;
  logic [SOCKET_W-1:0] self_data_remote;

  assign link_rsp_in.ready     = 1'b1;
  assign link_dat_in.ready     = 1'b1;
  assign self_snoop_data.ready = 1'b1;
  assign rsp_tag               = link_rsp_in.data.dst_tag;
  assign dat_tag               = link_dat_in.data.tag;
  assign rsp_remote            = remote_index(link_rsp_in.data.socket, socket_id);
  assign dat_remote            = remote_index(link_dat_in.data.socket, socket_id);
  assign self_data_remote      = remote_index(self_snoop_data.data.socket, socket_id);

  always_comb begin
    side.rsp_valid = 1'b0;
    side.rsp_index = '0;
    if (link_rsp_in.valid && rsp_tag.space == TAG_IN) begin
      side.rsp_valid = 1'b1;
      side.rsp_index = CTX_W'(rsp_tag.index);
    end else if (link_rsp_in.valid && rsp_tag.space == TAG_SNP &&
                 int'(rsp_tag.index) < FOREIGN_ENTRIES) begin
      side.rsp_valid = 1'b1;
      side.rsp_index = CTX_W'(IN_ENTRIES) + CTX_W'(rsp_tag.index);
    end
    // an answer is taken only from a holder that still owes it
    side.rsp_valid = side.rsp_valid && ctx.ctx[side.rsp_index].state == CX_SNOOP &&
        ctx.ctx[side.rsp_index].owed[rsp_remote] &&
        (link_rsp_in.data.op == OP_W'(LRSP_SNP_I) ||
         link_rsp_in.data.op == OP_W'(LRSP_SNP_S) ||
         link_rsp_in.data.op == OP_W'(LRSP_SNP_POISON));

    // beat 1 only after beat 0, and each beat once
    side.dat_index = CTX_W'(IN_ENTRIES) + CTX_W'(dat_tag.index);
    side.dat_valid = link_dat_in.valid && dat_tag.space == TAG_SNP &&
        int'(dat_tag.index) < FOREIGN_ENTRIES &&
        ctx.ctx[side.dat_index].state == CX_SNOOP && ctx.ctx[side.dat_index].owed[dat_remote] &&
        link_dat_in.data.beat == ctx.ctx[side.dat_index].beat0;

    side.self_data_index = CTX_W'(self_snoop_data.data.index);
    side.self_data_valid = self_snoop_data.valid &&
        ctx.ctx[side.self_data_index].state == CX_SNOOP &&
        ctx.ctx[side.self_data_index].owed[self_data_remote];
  end

endmodule
