// Line search into the foreign snoops and evictions, and their releases.
module sfx_export_search
  import sfx_pkg::*;
#(
    parameter int FOREIGN_ENTRIES = sfx_pkg::XSNP_ENTRIES,
    parameter int EVICTION_ENTRIES = sfx_pkg::EVICT_ENTRIES,
    localparam int XSNP_INDEX_W = (FOREIGN_ENTRIES > 1) ? $clog2(FOREIGN_ENTRIES) : 1,
    localparam int EVICT_INDEX_W = $clog2(EVICTION_ENTRIES)
) (
    input logic clk,
    input logic rst_n,
    sfx_search_if.responder search,

    input logic       [FOREIGN_ENTRIES-1:0] foreign_busy,
    input line_addr_t                       foreign_addr        [FOREIGN_ENTRIES],
    input logic                             foreign_create,
    input line_addr_t                       foreign_create_addr,
    input logic       [   XSNP_INDEX_W-1:0] foreign_create_index,
    input logic       [FOREIGN_ENTRIES-1:0] foreign_freed,

    input logic       [EVICTION_ENTRIES-1:0] evict_active,
    input line_addr_t                        evict_addr         [EVICTION_ENTRIES],
    input logic                              evict_create,
    input line_addr_t                        evict_create_addr,
    input logic       [   EVICT_INDEX_W-1:0] evict_create_index,
    input logic                              evict_release_valid,
    input logic       [   EVICT_INDEX_W-1:0] evict_release_index
);

  localparam int RELEASES = FOREIGN_ENTRIES + EVICTION_ENTRIES;

  logic                search_hit;
  tag_t                search_tag;
  logic [RELEASES-1:0] release_pending_q;
  logic [RELEASES-1:0] release_set;
  logic [RELEASES-1:0] release_clear;

  // A context created in the cycle of the search counts as active.
  always_comb begin
    search_hit = 1'b0;
    search_tag = '0;
    for (int v = EVICTION_ENTRIES - 1; v >= 0; v--) begin
      if (evict_active[v] && evict_addr[v] == search.req_addr) begin
        search_hit = 1'b1;
        search_tag = '{space: TAG_EVICT, index: ENTRY_W'(v)};
      end
    end
    if (evict_create && evict_create_addr == search.req_addr) begin
      search_hit = 1'b1;
      search_tag = '{space: TAG_EVICT, index: ENTRY_W'(evict_create_index)};
    end
    for (int j = FOREIGN_ENTRIES - 1; j >= 0; j--) begin
      if (foreign_busy[j] && foreign_addr[j] == search.req_addr) begin
        search_hit = 1'b1;
        search_tag = '{space: TAG_SNP, index: ENTRY_W'(j)};
      end
    end
    if (foreign_create && foreign_create_addr == search.req_addr) begin
      search_hit = 1'b1;
      search_tag = '{space: TAG_SNP, index: ENTRY_W'(foreign_create_index)};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      search.rsp_valid <= 1'b0;
      search.rsp_hit   <= 1'b0;
    end else begin
      search.rsp_valid <= search.req_valid;
      search.rsp_hit   <= search.req_valid && search_hit;
    end
  end

  always_ff @(posedge clk) begin
    search.rsp_tag   <= search_tag;
    search.rsp_index <= search_tag.index;
    search.rsp_state <= search_hit ? SRCH_BUSY : SRCH_NONE;
  end

  // The free of a context sets a pending release, so a release can follow its
  // free by a few cycles. A parked request only searches again when woken.
  always_comb begin
    release_set = '0;
    release_set[FOREIGN_ENTRIES-1:0] = foreign_freed;
    if (evict_release_valid) begin
      release_set[FOREIGN_ENTRIES+int'(evict_release_index)] = 1'b1;
    end
    release_clear = '0;
    search.release_valid = 1'b0;
    search.release_tag = '0;
    for (int r = RELEASES - 1; r >= 0; r--) begin
      if (release_pending_q[r]) begin
        release_clear = RELEASES'(1) << r;
        search.release_valid = 1'b1;
        search.release_tag = (r < FOREIGN_ENTRIES) ?
        '{space: TAG_SNP, index: ENTRY_W'(r)}
        :
        '{space: TAG_EVICT, index: ENTRY_W'(r - FOREIGN_ENTRIES)};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_pending_q <= '0;
    end else begin
      release_pending_q <= (release_pending_q & ~release_clear) | release_set;
    end
  end

endmodule
