// Answer port of the export snoop engine: home-agent answers, data jobs and self-snoop reports.
module sfx_export_answer
  import sfx_pkg::*;
  import sfx_export_pkg::*;
#(
    parameter int EVICTION_ENTRIES = sfx_pkg::EVICT_ENTRIES,
    parameter int LINE_INDEX_W = $clog2(EVICTION_ENTRIES) + 1,
    localparam int EVICT_INDEX_W = $clog2(EVICTION_ENTRIES)
) (
    sfx_export_ctx_if.reader ctx,
    sfx_export_answer_side_if.port side,
    sfx_stream_if.src fab_rsp_out,
    sfx_stream_if.src self_snoop_done
);

  // a selected context is read field by field, so some bits stay unused
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t answer_ctx;
  ctx_t data_ctx;
  ctx_t report_ctx;
  ctx_t evict_ctx;
  ctx_t done_ctx;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [EVICT_INDEX_W-1:0] data_evict_index;
  logic [EVICT_INDEX_W-1:0] done_evict_index;
  logic [EVICT_INDEX_W-1:0] wait_evict_index;

  assign answer_ctx = ctx.ctx[side.answer_sel[CTX_W-1:0]];
  assign data_ctx = ctx.ctx[side.data_sel[CTX_W-1:0]];
  assign report_ctx = ctx.ctx[side.report_sel[CTX_W-1:0]];
  assign evict_ctx = ctx.ctx[side.evict_sel[CTX_W-1:0]];
  assign done_ctx = ctx.ctx[side.done_owner[CTX_W-1:0]];

  assign data_evict_index = data_ctx.evict_index[EVICT_INDEX_W-1:0];
  assign done_evict_index = done_ctx.evict_index[EVICT_INDEX_W-1:0];
  assign wait_evict_index = evict_ctx.evict_index[EVICT_INDEX_W-1:0];

  // ---------------------------------------------------------------------------
  // ANSWERS WITHOUT DATA
  // ---------------------------------------------------------------------------
  always_comb begin
    fab_rsp_out.valid     = side.answer_sel[CTX_W];
    fab_rsp_out.data.dst  = answer_ctx.home_node;
    fab_rsp_out.data.src  = NODE_BRIDGE;
    fab_rsp_out.data.tag  = answer_ctx.home_tag;
    fab_rsp_out.data.addr = answer_ctx.addr;
    if (answer_ctx.poison) begin
      fab_rsp_out.data.op = FRSP_SNP_POISON;
    end else if (!answer_ctx.force_miss && |answer_ctx.left) begin
      fab_rsp_out.data.op = FRSP_SNP_S;
    end else begin
      fab_rsp_out.data.op = FRSP_SNP_I;
    end
  end

  // ---------------------------------------------------------------------------
  // DATA JOBS
  // ---------------------------------------------------------------------------
  // context data ahead of eviction writebacks
  always_comb begin
    side.job_valid  = side.data_sel[CTX_W] || side.evict_job_valid;
    side.job_header = side.evict_job_header;
    side.job_line   = LINE_INDEX_W'(side.evict_job_index);
    side.job_owner  = {1'b1, CTX_W'(side.evict_job_index)};
    if (side.data_sel[CTX_W]) begin
      side.job_header = '0;
      side.job_header.op = FDAT_SNP_DATA;
      side.job_header.dst = data_ctx.home_node;
      side.job_header.src = NODE_BRIDGE;
      side.job_header.tag = data_ctx.home_tag;
      side.job_header.home_tag = data_ctx.home_tag;
      side.job_header.state = (|data_ctx.left) ? 2'(SNPST_S) : 2'(SNPST_I);
      side.job_header.addr = data_ctx.addr;
      side.job_owner = {1'b0, side.data_sel[CTX_W-1:0]};
      side.job_line = data_ctx.evict_data ? LINE_INDEX_W'(data_evict_index) :
          {1'b1, (LINE_INDEX_W - 1)'(side.data_sel[CTX_W-1:0] - CTX_W'(IN_ENTRIES))};
    end
  end

  assign side.evict_job_ready = !side.data_sel[CTX_W] && side.job_ready;
  assign side.lend_done_valid = side.done_valid && !side.done_owner[CTX_W] && done_ctx.evict_data;
  assign side.lend_done_index = done_evict_index;

  // a snoop waiting on an eviction borrows its dirty data
  assign side.evict_take = side.evict_sel[CTX_W] && side.evict_active[wait_evict_index] &&
      side.evict_addr[wait_evict_index] == evict_ctx.addr &&
      side.evict_lendable[wait_evict_index];

  // ---------------------------------------------------------------------------
  // SELF-SNOOP REPORTS
  // ---------------------------------------------------------------------------
  always_comb begin
    self_snoop_done.valid = side.report_sel[CTX_W];
    self_snoop_done.data.index = ENTRY_W'(side.report_sel[CTX_W-1:0]);
    self_snoop_done.data.pinned = report_ctx.pinned;
    self_snoop_done.data.way = report_ctx.way;
    self_snoop_done.data.presence = report_ctx.left;
    self_snoop_done.data.owner_valid = report_ctx.owner_valid &&
        report_ctx.sent_mask == '0 && |report_ctx.left;
    self_snoop_done.data.owner = report_ctx.owner;
    self_snoop_done.data.forward_data = report_ctx.data && !report_ctx.poison &&
        !report_ctx.evict_data;
    self_snoop_done.data.snoop_state = (|report_ctx.left) ? 2'(SNPST_S) : 2'(SNPST_I);
    self_snoop_done.data.home_node = report_ctx.home_node;
    self_snoop_done.data.home_tag = report_ctx.home_tag;
  end

endmodule
