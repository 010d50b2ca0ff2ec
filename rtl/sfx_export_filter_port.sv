// Filter port of the export snoop engine: lookups, checks and writes of its contexts.
module sfx_export_filter_port
  import sfx_pkg::*;
  import sfx_export_pkg::*;
#(
    parameter int FOREIGN_ENTRIES = sfx_pkg::XSNP_ENTRIES,
    parameter int EVICTION_ENTRIES = sfx_pkg::EVICT_ENTRIES,
    localparam int EVICT_INDEX_W = $clog2(EVICTION_ENTRIES)
) (
    input logic clk,
    input logic rst_n,
    sfx_export_ctx_if.reader ctx,
    sfx_export_filter_side_if.port side,
    sfx_filter_if.client filter
);

  localparam int LOOKUP_COUNT_W = 3;

  // ---------------------------------------------------------------------------
  // ROOM FOR VICTIMS
  // ---------------------------------------------------------------------------
  logic                      lookup_room;  // an eviction entry is kept for every lookup in flight
  logic [LOOKUP_COUNT_W-1:0] lookups_q;
  logic [   EVICT_INDEX_W:0] evict_free_count;
  logic                      rsp_lookup;

  always_comb begin
    evict_free_count = '0;
    for (int v = 0; v < EVICTION_ENTRIES; v++) begin
      evict_free_count = evict_free_count + (EVICT_INDEX_W + 1)'(side.evict_free[v]);
    end
  end

  assign lookup_room = evict_free_count > (EVICT_INDEX_W + 1)'(lookups_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookups_q <= '0;
    end else begin
      lookups_q <= lookups_q + LOOKUP_COUNT_W'(side.accept && side.lookup) -
                   LOOKUP_COUNT_W'(rsp_lookup);
    end
  end

  // ---------------------------------------------------------------------------
  // REQUEST
  // ---------------------------------------------------------------------------
  // a selected context is read field by field, so some bits stay unused
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t     filter_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     filter_self;

  // A request that the filter did not take is offered again unchanged.
  logic     stall_q;
  logic     stall_write_q;
  logic     stall_lookup_q;
  ctx_sel_t stall_sel_q;

  assign side.write = stall_q ? stall_write_q : side.write_sel[CTX_W];
  assign side.sel   = stall_q ? stall_sel_q : side.write ? side.write_sel : side.lookup_sel;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stall_q <= 1'b0;
    end else begin
      stall_q <= filter.req_valid && !filter.req_ready;
    end
  end

  always_ff @(posedge clk) begin
    stall_write_q  <= side.write;
    stall_lookup_q <= side.lookup;
    stall_sel_q    <= side.sel;
  end

  assign filter_ctx  = ctx.ctx[side.sel[CTX_W-1:0]];
  assign filter_self = side.sel[CTX_W-1:0] < CTX_W'(IN_ENTRIES);

  // A self-snoop without a kept eviction entry checks the filter instead of
  // looking it up. A hit or an eviction of its own line needs no new entry, and
  // evictions that wait for WbGo of lines held by proxy reads are then freed by
  // those reads' self-snoops.
  assign side.lookup = !side.write && filter_self && (stall_q ? stall_lookup_q : lookup_room);

  function automatic logic [PIN_W-1:0] pin_of(logic [CTX_W-1:0] c);
    return (c < CTX_W'(IN_ENTRIES)) ? PIN_W'(PIN_IN_BASE) + PIN_W'(c) :
           PIN_W'(PIN_XSNP_BASE) + PIN_W'(c - CTX_W'(IN_ENTRIES));
  endfunction

  always_comb begin
    filter.req_valid = side.sel[CTX_W];
    filter.req_op = side.write ? FOP_WRITE : (side.lookup ? FOP_LOOKUP : FOP_CHECK);
    filter.req_addr = filter_ctx.addr;
    filter.req_way = filter_ctx.way;
    filter.req_pin = pin_of(side.sel[CTX_W-1:0]);
    filter.req_entry = '0;
    filter.req_entry.tag = filter_ctx.addr[LINE_W-1:FILTER_SET_W];
    filter.req_entry.presence = filter_ctx.left;
    filter.req_entry.valid = |filter_ctx.left;
    filter.req_entry.owner_valid = filter_ctx.owner_valid && filter_ctx.sent_mask == '0;
    filter.req_entry.owner = filter_ctx.owner;
    filter.req_entry.nru = 1'b1;
  end

  // no pin moves
  assign filter.move_valid  = 1'b0;
  assign filter.move_addr   = '0;
  assign filter.move_pin    = '0;
  assign filter.move_pin_to = '0;

  assign side.accept = filter.req_valid && filter.req_ready;

  // ---------------------------------------------------------------------------
  // RESPONSE
  // ---------------------------------------------------------------------------
  logic rsp_self;

  always_comb begin
    rsp_self = filter.rsp_pin < PIN_W'(PIN_ACK_BASE);
    side.rsp_mine = filter.rsp_valid && (rsp_self || (filter.rsp_pin >= PIN_W'(PIN_XSNP_BASE) &&
        filter.rsp_pin < PIN_W'(PIN_XSNP_BASE + FOREIGN_ENTRIES)));
    side.rsp_ctx = rsp_self ? CTX_W'(filter.rsp_pin) :
        CTX_W'(IN_ENTRIES) + CTX_W'(filter.rsp_pin - PIN_W'(PIN_XSNP_BASE));
    side.rsp_evict_match = 1'b0;
    side.rsp_evict_index = '0;
    // An eviction whose data a snoop already took has nothing left to wait for.
    // It can still be active beside a newer eviction of the same line.
    for (int v = EVICTION_ENTRIES - 1; v >= 0; v--) begin
      if (side.evict_active[v] && !side.evict_lent[v] &&
          side.evict_addr[v] == ctx.ctx[side.rsp_ctx].addr) begin
        side.rsp_evict_match = 1'b1;
        side.rsp_evict_index = EVICT_INDEX_W'(v);
      end
    end
  end

  // writeback checks of the inbound tracker answer on the same pin slots
  assign rsp_lookup = side.rsp_mine && rsp_self &&
      ctx.ctx[side.rsp_ctx].state == CX_FILTER_WAIT && !ctx.ctx[side.rsp_ctx].checked;
  assign side.evict_create = side.rsp_mine && rsp_self && filter.rsp_victim_valid;
  assign side.rsp_holders = (filter.rsp_hit && filter.rsp_entry.valid) ?
      filter.rsp_entry.presence : '0;

endmodule
