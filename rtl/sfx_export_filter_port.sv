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
  logic [LOOKUP_COUNT_W-1:0] lookups_q;  // lookups in flight that take an entry owing nothing
  logic [   EVICT_INDEX_W:0] evict_free_count;
  logic                      rsp_lookup;
  logic                      rsp_reserved;  // the lookup of an owed line has answered
  logic                      req_owing_q;  // the held lookup has an owing entry kept

  always_comb begin
    evict_free_count = '0;
    for (int v = 0; v < EVICTION_ENTRIES; v++) begin
      evict_free_count = evict_free_count + (EVICT_INDEX_W + 1)'(side.evict_free_clear[v]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookups_q <= '0;
    end else begin
      lookups_q <= lookups_q + LOOKUP_COUNT_W'(side.accept && side.lookup && !req_owing_q) -
                   LOOKUP_COUNT_W'(rsp_lookup && !rsp_reserved);
    end
  end

  // ---------------------------------------------------------------------------
  // REQUEST
  // ---------------------------------------------------------------------------
  // The request is picked and read from its context one cycle before it is
  // offered, and it is held until the filter takes it. The contexts leave the
  // held one out of the next pick, so a request can follow every cycle.
  // a selected context is read field by field, so some bits stay unused
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t                              pick_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  ctx_sel_t                          pick_sel;
  logic                              pick_write;
  logic                              pick_lookup;
  logic                              fresh;
  logic                              fresh_lookup;
  logic                              load;

  logic                              pick_owing;
  logic                              owing_found;
  logic          [EVICT_INDEX_W-1:0] owing_index;

  logic                              req_valid_q;
  logic                              req_write_q;
  logic                              req_lookup_q;
  logic          [        CTX_W-1:0] req_ctx_q;
  line_addr_t                        req_addr_q;
  logic          [ FILTER_WAY_W-1:0] req_way_q;
  logic          [        PIN_W-1:0] req_pin_q;
  filter_entry_t                     req_entry_q;

  function automatic logic [PIN_W-1:0] pin_of(logic [CTX_W-1:0] c);
    return (c < CTX_W'(IN_ENTRIES)) ? PIN_W'(PIN_IN_BASE) + PIN_W'(c) :
           PIN_W'(PIN_XSNP_BASE) + PIN_W'(c - CTX_W'(IN_ENTRIES));
  endfunction

  // the held lookup counts as in flight
  assign lookup_room = evict_free_count >
      (EVICT_INDEX_W + 1)'(lookups_q) +
      (EVICT_INDEX_W + 1)'(req_valid_q && req_lookup_q && !req_owing_q);

  assign pick_write = side.write_sel[CTX_W];
  assign pick_sel = pick_write ? side.write_sel : side.lookup_sel;
  assign pick_ctx = ctx.ctx[pick_sel[CTX_W-1:0]];
  assign load = !req_valid_q || filter.req_ready;

  // A self-snoop without a kept eviction entry checks the filter instead of
  // looking it up. A hit or an eviction of its own line needs no new entry, and
  // evictions that wait for WbGo of lines held by proxy reads are then freed by
  // those reads' self-snoops.
  assign pick_lookup = !pick_write && pick_sel[CTX_W-1:0] < CTX_W'(IN_ENTRIES) &&
                       (lookup_room || owing_found);

  // OWED LINES
  // Without room, a self-snoop of a line that a free entry owes a WbCancel
  // for looks up with that entry kept for its victim. The cancel waits for
  // this snoop's proxy read, so no other lookup may take the entry.
  always_comb begin
    owing_found = 1'b0;
    owing_index = '0;
    for (int v = EVICTION_ENTRIES - 1; v >= 0; v--) begin
      if (side.evict_free_owing[v] && side.evict_owed_line[v] == pick_ctx.addr) begin
        owing_found = 1'b1;
        owing_index = EVICT_INDEX_W'(v);
      end
    end
  end

  assign pick_owing = pick_lookup && !lookup_room;

  // A snoop accepted while nothing else waits for the port goes to the
  // filter in the cycle after its acceptance, which saves the pick cycle on
  // the read path.
  assign fresh = side.fresh_sel[CTX_W] && !pick_sel[CTX_W];
  assign fresh_lookup = side.fresh_sel[CTX_W-1:0] < CTX_W'(IN_ENTRIES) && lookup_room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (load) begin
      req_valid_q <= pick_sel[CTX_W] || fresh;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      req_write_q             <= pick_write;
      req_lookup_q            <= pick_lookup;
      req_owing_q             <= pick_owing;
      req_ctx_q               <= pick_sel[CTX_W-1:0];
      req_addr_q              <= pick_ctx.addr;
      req_way_q               <= pick_ctx.way;
      req_pin_q               <= pin_of(pick_sel[CTX_W-1:0]);
      req_entry_q             <= '0;
      req_entry_q.tag         <= pick_ctx.addr[LINE_W-1:FILTER_SET_W];
      req_entry_q.presence    <= pick_ctx.left;
      req_entry_q.valid       <= |pick_ctx.left;
      req_entry_q.owner_valid <= pick_ctx.owner_valid && pick_ctx.sent_mask == '0;
      req_entry_q.owner       <= pick_ctx.owner;
      req_entry_q.nru         <= 1'b1;
      if (fresh) begin
        req_write_q  <= 1'b0;
        req_lookup_q <= fresh_lookup;
        req_owing_q  <= 1'b0;
        req_ctx_q    <= side.fresh_sel[CTX_W-1:0];
        req_addr_q   <= side.fresh_addr;
        req_way_q    <= '0;
        req_pin_q    <= pin_of(side.fresh_sel[CTX_W-1:0]);
      end
    end
  end

  // One entry per owed line is kept from the pick to the lookup's answer.
  logic [EVICTION_ENTRIES-1:0] reserved_q;
  logic [           CTX_W-1:0] reserved_ctx_q     [EVICTION_ENTRIES];
  logic [EVICTION_ENTRIES-1:0] reserved_rsp;
  logic [   EVICT_INDEX_W-1:0] reserved_rsp_index;

  always_ff @(posedge clk) begin
    for (int v = 0; v < EVICTION_ENTRIES; v++) begin
      if (!rst_n) begin
        reserved_q[v] <= 1'b0;
      end else if (load && pick_sel[CTX_W] && pick_owing && owing_index == EVICT_INDEX_W'(v)) begin
        reserved_q[v]     <= 1'b1;
        reserved_ctx_q[v] <= pick_sel[CTX_W-1:0];
      end else if (reserved_rsp[v]) begin
        reserved_q[v] <= 1'b0;
      end
    end
  end

  assign side.evict_reserved = reserved_q;

  assign side.sel    = {req_valid_q, req_ctx_q};
  assign side.write  = req_write_q;
  assign side.lookup = req_lookup_q;
  assign side.accept = req_valid_q && filter.req_ready;

  always_comb begin
    filter.req_valid = req_valid_q;
    filter.req_op    = req_write_q ? FOP_WRITE : (req_lookup_q ? FOP_LOOKUP : FOP_CHECK);
    filter.req_addr  = req_addr_q;
    filter.req_way   = req_way_q;
    filter.req_pin   = req_pin_q;
    filter.req_entry = req_entry_q;
  end

  // no pin moves
  assign filter.move_valid  = 1'b0;
  assign filter.move_addr   = '0;
  assign filter.move_pin    = '0;
  assign filter.move_pin_to = '0;


  // ---------------------------------------------------------------------------
  // RESPONSE
  // ---------------------------------------------------------------------------
  // The response is registered before it is decoded into the contexts, which
  // keeps the filter's response pins out of the context update.
  logic                             rsp_self;
  logic                             rsp_mine;
  logic                             rsp_mine_q;
  logic                             rsp_self_q;
  logic          [       CTX_W-1:0] rsp_ctx_q;
  logic                             rsp_hit_q;
  logic                             rsp_reserved_q;
  logic                             rsp_evicting_q;
  logic          [FILTER_WAY_W-1:0] rsp_way_q;
  filter_entry_t                    rsp_entry_q;
  logic                             victim_valid_q;
  line_addr_t                       victim_addr_q;
  filter_entry_t                    victim_entry_q;

  assign rsp_self = filter.rsp_pin < PIN_W'(PIN_ACK_BASE);
  assign rsp_mine = filter.rsp_valid && (rsp_self || (filter.rsp_pin >= PIN_W'(PIN_XSNP_BASE) &&
      filter.rsp_pin < PIN_W'(PIN_XSNP_BASE + FOREIGN_ENTRIES)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_mine_q <= 1'b0;
    end else begin
      rsp_mine_q <= rsp_mine;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_mine) begin
      rsp_self_q <= rsp_self;
      rsp_ctx_q      <= rsp_self ? CTX_W'(filter.rsp_pin) :
          CTX_W'(IN_ENTRIES) + CTX_W'(filter.rsp_pin - PIN_W'(PIN_XSNP_BASE));
      rsp_hit_q <= filter.rsp_hit;
      rsp_reserved_q <= filter.rsp_reserved;
      rsp_evicting_q <= filter.rsp_evicting;
      rsp_way_q <= filter.rsp_way;
      rsp_entry_q <= filter.rsp_entry;
      victim_valid_q <= filter.rsp_victim_valid;
      victim_addr_q <= filter.rsp_victim_addr;
      victim_entry_q <= filter.rsp_victim_entry;
    end
  end

  assign side.rsp_mine     = rsp_mine_q;
  assign side.rsp_ctx      = rsp_ctx_q;
  assign side.rsp_hit      = rsp_hit_q;
  assign side.rsp_reserved = rsp_reserved_q;
  assign side.rsp_evicting = rsp_evicting_q;
  assign side.rsp_way      = rsp_way_q;
  assign side.rsp_entry    = rsp_entry_q;
  assign side.victim_addr  = victim_addr_q;
  assign side.victim_entry = victim_entry_q;

  // An eviction whose data a snoop already took has nothing left to wait for.
  // It can still be active beside a newer eviction of the same line.
  always_comb begin
    side.rsp_evict_match = 1'b0;
    side.rsp_evict_index = '0;
    for (int v = EVICTION_ENTRIES - 1; v >= 0; v--) begin
      if (side.evict_active[v] && !side.evict_lent[v] &&
          side.evict_addr[v] == ctx.ctx[rsp_ctx_q].addr) begin
        side.rsp_evict_match = 1'b1;
        side.rsp_evict_index = EVICT_INDEX_W'(v);
      end
    end
  end

  // writeback checks of the inbound tracker answer on the same pin slots
  assign rsp_lookup = rsp_mine_q && rsp_self_q &&
      ctx.ctx[rsp_ctx_q].state == CX_FILTER_WAIT && !ctx.ctx[rsp_ctx_q].checked;

  // the answer of a lookup with a kept entry ends its reservation
  always_comb begin
    reserved_rsp_index = '0;
    for (int v = EVICTION_ENTRIES - 1; v >= 0; v--) begin
      reserved_rsp[v] = rsp_lookup && reserved_q[v] && reserved_ctx_q[v] == rsp_ctx_q;
      if (reserved_rsp[v]) begin
        reserved_rsp_index = EVICT_INDEX_W'(v);
      end
    end
  end

  assign rsp_reserved = |reserved_rsp;
  assign side.evict_create = rsp_mine_q && rsp_self_q && victim_valid_q;
  assign side.create_reserved = rsp_reserved;
  assign side.create_reserved_index = reserved_rsp_index;
  assign side.rsp_holders = (rsp_hit_q && rsp_entry_q.valid) ? rsp_entry_q.presence : '0;

endmodule
