// Port picks of the export snoop engine: which context each port serves next.
module sfx_export_picks
  import sfx_pkg::*;
  import sfx_export_pkg::*;
#(
    parameter  int FOREIGN_ENTRIES  = sfx_pkg::XSNP_ENTRIES,
    parameter  int EVICTION_ENTRIES = sfx_pkg::EVICT_ENTRIES,
    localparam int CONTEXTS         = IN_ENTRIES + FOREIGN_ENTRIES,
    localparam int EVICT_INDEX_W    = $clog2(EVICTION_ENTRIES)
) (
    input logic clk,
    input logic rst_n,
    sfx_export_ctx_if.reader ctx,
    input logic [EVICTION_ENTRIES-1:0] evict_active,
    input logic [EVICTION_ENTRIES-1:0] evict_answered,

    // FILTER PORT
    input  ctx_sel_t             filter_held,   // request held at the port
    input  logic                 filter_grant,
    input  logic     [CTX_W-1:0] filter_index,
    output ctx_sel_t             lookup_sel,
    output ctx_sel_t             write_sel,

    // LINK PORT
    input  logic                 snoop_grant,
    input  logic     [CTX_W-1:0] snoop_index,
    output ctx_sel_t             snoop_sel,

    // ANSWER PORT
    input  ctx_sel_t answer_sel,    // offered this cycle
    input  logic     answer_ready,
    output ctx_sel_t answer_pick,
    output logic     answer_grant,
    input  logic     data_ready,
    output ctx_sel_t data_sel,
    output logic     data_grant,
    input  ctx_sel_t report_sel,    // offered this cycle
    input  logic     report_ready,
    output ctx_sel_t report_pick,
    output logic     report_grant,

    // EVICTION WAITERS AND FREE CONTEXTS
    output logic     [CONTEXTS-1:0] want_evict,
    output ctx_sel_t                evict_sel,        // served this cycle
    output ctx_sel_t                foreign_free_sel
);

  function automatic ctx_sel_t lowest(logic [CONTEXTS-1:0] vec);
    ctx_sel_t result;
    result = '0;
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      if (vec[c]) begin
        result = {1'b1, CTX_W'(c)};
      end
    end
    return result;
  endfunction

  // The ports rotate among the contexts, so that no snoop waits forever.
  function automatic ctx_sel_t rotate(logic [CONTEXTS-1:0] vec, logic [CTX_W-1:0] pointer);
    logic [CONTEXTS-1:0] upper;
    upper = vec & ~((CONTEXTS'(1) << pointer) - 1'b1);
    return (|upper) ? lowest(upper) : lowest(vec);
  endfunction

  function automatic logic [CONTEXTS-1:0] decode(ctx_sel_t sel);
    return sel[CTX_W] ? CONTEXTS'(1) << sel[CTX_W-1:0] : '0;
  endfunction

  // ---------------------------------------------------------------------------
  // STATE CLASSES
  // ---------------------------------------------------------------------------
  logic [        CONTEXTS-1:0] is_free;
  logic [        CONTEXTS-1:0] want_lookup;
  logic [        CONTEXTS-1:0] want_write;
  logic [        CONTEXTS-1:0] want_snoop;
  logic [        CONTEXTS-1:0] want_answer;
  logic [        CONTEXTS-1:0] want_data;
  logic [        CONTEXTS-1:0] want_report;
  logic [EVICTION_ENTRIES-1:0] evict_released;

  // An eviction entry keeps its line until it is free again, so a waiter needs
  // no address compare. Once its eviction has answered or freed, a waiter
  // stays ready until it is served, even if the entry is taken again.
  assign evict_released = ~evict_active | evict_answered;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      is_free[c] = ctx.ctx[c].state == CX_FREE;
      want_lookup[c] = ctx.ctx[c].state == CX_FILTER;
      want_write[c] = ctx.ctx[c].state == CX_WRITE;
      want_snoop[c] = ctx.ctx[c].state == CX_SNOOP && |ctx.ctx[c].send_mask;
      want_answer[c] = ctx.ctx[c].state == CX_ANSWER && !(ctx.ctx[c].evict_data) &&
                       !(ctx.ctx[c].data && !ctx.ctx[c].poison && !ctx.ctx[c].force_miss);
      want_data[c] = ctx.ctx[c].state == CX_ANSWER_DATA;
      want_report[c] = ctx.ctx[c].state == CX_REPORT;
      want_evict[c] = ctx.ctx[c].state == CX_EVICT_WAIT && (ctx.ctx[c].evict_seen ||
          evict_released[ctx.ctx[c].evict_index[EVICT_INDEX_W-1:0]]);
    end
  end

  // ---------------------------------------------------------------------------
  // SELECTIONS
  // ---------------------------------------------------------------------------
  typedef enum int {
    PORT_FILTER,
    PORT_SNOOP,
    PORT_ANSWER,
    PORT_DATA,
    PORT_REPORT,
    PORTS
  } port_e;

  logic     [CTX_W-1:0] pointer_q                                      [PORTS];
  logic     [PORTS-1:0] granted;
  logic     [PORTS-1:0] stalled;  // offered on an output and not taken
  logic     [CTX_W-1:0] granted_index                                  [PORTS];
  ctx_sel_t             evict_pick;

  // the context of the request held at the filter port is left out
  assign lookup_sel = rotate(want_lookup & ~decode(filter_held), pointer_q[PORT_FILTER]);
  assign write_sel = rotate(want_write & ~decode(filter_held), pointer_q[PORT_FILTER]);
  assign snoop_sel = rotate(want_snoop, pointer_q[PORT_SNOOP]);
  assign answer_pick = rotate(want_answer & ~decode(answer_sel), pointer_q[PORT_ANSWER]);
  assign data_sel = rotate(want_data, pointer_q[PORT_DATA]);
  assign report_pick = rotate(want_report & ~decode(report_sel), pointer_q[PORT_REPORT]);
  assign evict_pick = lowest(want_evict & ~decode(evict_sel));
  assign foreign_free_sel = lowest(is_free & {{FOREIGN_ENTRIES{1'b1}}, {IN_ENTRIES{1'b0}}});

  // A waiter is picked one cycle before it is served, which keeps the pick
  // out of the eviction take and the context update. It stays in its waiting
  // state until served, so the next pick leaves it out.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evict_sel <= '0;
    end else begin
      evict_sel <= evict_pick;
    end
  end

  // ---------------------------------------------------------------------------
  // ARBITRATION POINTERS
  // ---------------------------------------------------------------------------
  assign answer_grant = answer_sel[CTX_W] && answer_ready;
  assign data_grant   = data_sel[CTX_W] && data_ready;
  assign report_grant = report_sel[CTX_W] && report_ready;

  always_comb begin
    granted[PORT_FILTER]       = filter_grant;
    granted_index[PORT_FILTER] = filter_index;
    granted[PORT_SNOOP]        = snoop_grant;
    granted_index[PORT_SNOOP]  = snoop_index;
    granted[PORT_ANSWER]       = answer_grant;
    granted_index[PORT_ANSWER] = answer_sel[CTX_W-1:0];
    granted[PORT_DATA]         = data_grant;
    granted_index[PORT_DATA]   = data_sel[CTX_W-1:0];
    granted[PORT_REPORT]       = report_grant;
    granted_index[PORT_REPORT] = report_sel[CTX_W-1:0];
    stalled                    = '0;
    stalled[PORT_ANSWER]       = answer_sel[CTX_W] && !answer_ready;
    stalled[PORT_REPORT]       = report_sel[CTX_W] && !report_ready;
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (!rst_n) begin
        pointer_q[p] <= '0;
      end else if (granted[p]) begin
        pointer_q[p] <= (granted_index[p] == CTX_W'(CONTEXTS - 1)) ? '0 : granted_index[p] + 1'b1;
      end else if (stalled[p]) begin
        pointer_q[p] <= granted_index[p];
      end
    end
  end

endmodule
