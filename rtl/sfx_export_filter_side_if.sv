// Between the export snoop contexts and their filter port.
interface sfx_export_filter_side_if #(
    parameter int EVICTION_ENTRIES = sfx_pkg::EVICT_ENTRIES
);
  import sfx_pkg::*;
  import sfx_export_pkg::*;

  localparam int EVICT_INDEX_W = $clog2(EVICTION_ENTRIES);

  // CONTEXTS TO PORT
  ctx_sel_t lookup_sel;
  ctx_sel_t write_sel;
  ctx_sel_t fresh_sel;  // snoop accepted this cycle for the filter
  line_addr_t fresh_addr;
  logic [EVICTION_ENTRIES-1:0] evict_free_clear;
  logic [EVICTION_ENTRIES-1:0] evict_free_owing;
  line_addr_t evict_owed_line[EVICTION_ENTRIES];
  logic [EVICTION_ENTRIES-1:0] evict_active;
  logic [EVICTION_ENTRIES-1:0] evict_lent;
  line_addr_t evict_addr[EVICTION_ENTRIES];

  // PORT TO CONTEXTS
  logic accept;
  logic write;
  logic lookup;  // FOP_LOOKUP, else FOP_CHECK
  ctx_sel_t sel;
  logic rsp_mine;
  logic [CTX_W-1:0] rsp_ctx;
  logic rsp_evict_match;
  logic [EVICT_INDEX_W-1:0] rsp_evict_index;
  presence_t rsp_holders;
  logic rsp_hit;
  logic rsp_reserved;
  logic rsp_evicting;
  logic [FILTER_WAY_W-1:0] rsp_way;
  filter_entry_t rsp_entry;
  logic evict_create;
  logic create_reserved;
  logic [EVICT_INDEX_W-1:0] create_reserved_index;
  logic [EVICTION_ENTRIES-1:0] evict_reserved;
  line_addr_t victim_addr;
  filter_entry_t victim_entry;

  modport contexts(
      output lookup_sel,
      output write_sel,
      output fresh_sel,
      output fresh_addr,
      output evict_free_clear,
      output evict_free_owing,
      output evict_owed_line,
      output evict_active,
      output evict_lent,
      output evict_addr,
      input accept,
      input write,
      input lookup,
      input sel,
      input rsp_mine,
      input rsp_ctx,
      input rsp_evict_match,
      input rsp_evict_index,
      input rsp_holders,
      input rsp_hit,
      input rsp_reserved,
      input rsp_evicting,
      input rsp_way,
      input rsp_entry,
      input evict_create,
      input create_reserved,
      input create_reserved_index,
      input evict_reserved,
      input victim_addr,
      input victim_entry
  );

  modport port(
      input lookup_sel,
      input write_sel,
      input fresh_sel,
      input fresh_addr,
      input evict_free_clear,
      input evict_free_owing,
      input evict_owed_line,
      input evict_active,
      input evict_lent,
      input evict_addr,
      output accept,
      output write,
      output lookup,
      output sel,
      output rsp_mine,
      output rsp_ctx,
      output rsp_evict_match,
      output rsp_evict_index,
      output rsp_holders,
      output rsp_hit,
      output rsp_reserved,
      output rsp_evicting,
      output rsp_way,
      output rsp_entry,
      output evict_create,
      output create_reserved,
      output create_reserved_index,
      output evict_reserved,
      output victim_addr,
      output victim_entry
  );

endinterface
