// Answer port of the export snoop engine: home-agent answers, data jobs and self-snoop reports.
module sfx_export_answer
  import sfx_pkg::*;
  import sfx_export_pkg::*;
#(
    parameter int EVICTION_ENTRIES = sfx_pkg::EVICT_ENTRIES,
    parameter int LINE_INDEX_W = $clog2(EVICTION_ENTRIES) + 1,
    localparam int EVICT_INDEX_W = $clog2(EVICTION_ENTRIES)
) (
    input logic clk,
    input logic rst_n,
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

  assign answer_ctx = ctx.ctx[side.answer_pick[CTX_W-1:0]];
  assign data_ctx = ctx.ctx[side.data_sel[CTX_W-1:0]];
  assign report_ctx = ctx.ctx[side.report_pick[CTX_W-1:0]];
  assign evict_ctx = ctx.ctx[side.evict_sel[CTX_W-1:0]];
  assign done_ctx = ctx.ctx[side.done_owner[CTX_W-1:0]];

  assign data_evict_index = data_ctx.evict_index[EVICT_INDEX_W-1:0];
  assign done_evict_index = done_ctx.evict_index[EVICT_INDEX_W-1:0];
  assign wait_evict_index = evict_ctx.evict_index[EVICT_INDEX_W-1:0];

  // ---------------------------------------------------------------------------
  // ANSWERS WITHOUT DATA
  // ---------------------------------------------------------------------------
  // The answer and the self-snoop report are picked a cycle before they are
  // offered and built into their output registers. A context stays in its
  // state until served and its fields do not change there, and a stalled
  // output is held.
  ctx_sel_t answer_sel_q;
  fab_rsp_t answer_q;
  fab_rsp_t answer_next;

  always_comb begin
    answer_next.dst  = answer_ctx.home_node;
    answer_next.src  = NODE_BRIDGE;
    answer_next.tag  = answer_ctx.home_tag;
    answer_next.addr = answer_ctx.addr;
    if (answer_ctx.poison) begin
      answer_next.op = FRSP_SNP_POISON;
    end else if (!answer_ctx.force_miss && |answer_ctx.left) begin
      answer_next.op = FRSP_SNP_S;
    end else begin
      answer_next.op = FRSP_SNP_I;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_sel_q <= '0;
    end else if (!answer_sel_q[CTX_W] || fab_rsp_out.ready) begin
      answer_sel_q <= side.answer_pick;
    end
  end

  always_ff @(posedge clk) begin
    if (!answer_sel_q[CTX_W] || fab_rsp_out.ready) begin
      answer_q <= answer_next;
    end
  end

  assign side.answer_sel   = answer_sel_q;
  assign fab_rsp_out.valid = answer_sel_q[CTX_W];
  assign fab_rsp_out.data  = answer_q;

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
  ctx_sel_t         report_sel_q;
  self_snoop_done_t report_q;
  self_snoop_done_t report_next;

  always_comb begin
    report_next.index = ENTRY_W'(side.report_pick[CTX_W-1:0]);
    report_next.pinned = report_ctx.pinned;
    report_next.way = report_ctx.way;
    report_next.presence = report_ctx.left;
    report_next.owner_valid = report_ctx.owner_valid && report_ctx.sent_mask == '0 &&
        |report_ctx.left;
    report_next.owner = report_ctx.owner;
    report_next.forward_data = report_ctx.data && !report_ctx.poison && !report_ctx.evict_data;
    report_next.snoop_state = (|report_ctx.left) ? 2'(SNPST_S) : 2'(SNPST_I);
    report_next.home_node = report_ctx.home_node;
    report_next.home_tag = report_ctx.home_tag;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_sel_q <= '0;
    end else if (!report_sel_q[CTX_W] || self_snoop_done.ready) begin
      report_sel_q <= side.report_pick;
    end
  end

  always_ff @(posedge clk) begin
    if (!report_sel_q[CTX_W] || self_snoop_done.ready) begin
      report_q <= report_next;
    end
  end

  assign side.report_sel       = report_sel_q;
  assign self_snoop_done.valid = report_sel_q[CTX_W];
  assign self_snoop_done.data  = report_q;

endmodule
