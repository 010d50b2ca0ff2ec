// Context types shared by the parts of the export snoop engine.
package sfx_export_pkg;
  import sfx_pkg::*;

  // Contexts 0 to 63 are the self-snoops of the inbound entries with the same
  // index, contexts 64 to 79 the foreign snoop entries.
  localparam int CONTEXTS = IN_ENTRIES + XSNP_ENTRIES;
  localparam int CTX_W = $clog2(CONTEXTS);
  localparam int EVICT_INDEX_W = $clog2(EVICT_ENTRIES);
  localparam int LINE_INDEX_W = EVICT_INDEX_W + 1;  // {foreign, index} in the data buffer
  localparam int PENDING_W = 2;
  localparam int BACKOFF_W = 3;

  typedef enum logic [3:0] {
    CX_FREE,
    CX_FILTER,
    CX_FILTER_WAIT,
    CX_RETRY,  // every way of the set pinned
    CX_EVICT_WAIT,  // line under back-invalidation
    CX_SNOOP,
    CX_WRITE,
    CX_ANSWER,
    CX_ANSWER_DATA,
    CX_ANSWER_BUSY,
    CX_REPORT
  } ctx_state_e;

  typedef struct packed {
    ctx_state_e state;
    fab_snp_op_e op;
    line_addr_t addr;
    node_t home_node;
    home_tag_t home_tag;
    logic force_miss;  // filter not ready yet
    logic poison;
    logic pinned;
    logic [FILTER_WAY_W-1:0] way;
    filter_entry_t entry;
    presence_t send_mask;
    presence_t sent_mask;
    logic [PENDING_W-1:0] pending;
    presence_t left;  // holders left after the snoops
    logic data;
    logic beat0;
    logic evict_done;  // the eviction of the line was waited for
    logic evict_data;  // answer from the eviction buffer
    logic checked;  // self-snoop checked the filter without a kept eviction entry
    logic lookup_after;  // self-snoop answers first and then looks the line up
    logic [EVICT_INDEX_W-1:0] evict_index;
    logic [BACKOFF_W-1:0] backoff;
  } ctx_t;

  typedef logic [CTX_W:0] ctx_sel_t;  // {found, index}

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

endpackage
