// Context types shared by the parts of the export snoop engine.
package sfx_export_pkg;
  import sfx_pkg::*;

  // Contexts 0 to 63 are the self-snoops of the inbound entries with the same
  // index, the foreign snoop entries follow. The index and the eviction index
  // have room for 64 foreign snoop and 64 eviction entries, the tag limit.
  localparam int CTX_W = ENTRY_W + 1;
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
    logic owner_valid;  // of the hit entry
    logic [SOCKET_W-1:0] owner;
    presence_t send_mask;
    presence_t sent_mask;
    presence_t owed;  // holders whose answer is still due
    presence_t left;  // holders left after the snoops
    logic data;
    logic beat0;
    logic evict_done;  // the eviction of the line was waited for
    logic evict_data;  // answer from the eviction buffer
    logic evict_seen;  // the waited eviction answered or freed in an earlier cycle
    logic checked;  // self-snoop checked the filter without a kept eviction entry
    logic lookup_after;  // self-snoop answers first and then looks the line up
    logic [ENTRY_W-1:0] evict_index;
    logic [BACKOFF_W-1:0] backoff;
  } ctx_t;

  typedef logic [CTX_W:0] ctx_sel_t;  // {found, index}

endpackage
