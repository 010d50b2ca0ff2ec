// Shared widths, opcodes, message structs and the link flit format of the bridge.
package sfx_pkg;

  // ---------------------------------------------------------------------------
  // ADDRESSES AND LINES
  // ---------------------------------------------------------------------------
  localparam int PA_W = 48;  // physical address bits
  localparam int LINE_OFFSET_W = 6;  // 64-byte lines
  localparam int LINE_W = PA_W - LINE_OFFSET_W;  // line address bits
  localparam int BEAT_W = 256;  // one fabric beat or one flit payload
  localparam int BEATS_PER_LINE = 2;
  localparam int LINE_DATA_W = BEAT_W * BEATS_PER_LINE;

  typedef logic [LINE_W-1:0] line_addr_t;
  typedef logic [BEAT_W-1:0] beat_t;

  // ---------------------------------------------------------------------------
  // SOCKETS AND FABRIC NODES
  // ---------------------------------------------------------------------------
  localparam int MAX_SOCKETS = 4;
  localparam int SOCKET_W = 2;
  localparam int MAX_LINKS = MAX_SOCKETS - 1;
  localparam int PRESENCE_W = MAX_SOCKETS - 1;  // one bit per remote socket

  typedef logic [SOCKET_W-1:0] socket_t;
  typedef logic [PRESENCE_W-1:0] presence_t;

  localparam int NODE_W = 5;
  localparam int REQUESTERS = 16;  // caching agents, node ids 0 to 15
  localparam int REQUESTER_W = 4;
  localparam logic [NODE_W-1:0] NODE_HOME_BASE = 5'd16;  // home agents 16 to 23
  localparam logic [NODE_W-1:0] NODE_BRIDGE = 5'd31;

  typedef logic [NODE_W-1:0] node_t;

  // ---------------------------------------------------------------------------
  // ENTRY COUNTS
  // ---------------------------------------------------------------------------
  localparam int OUT_ENTRIES = 64;
  localparam int IN_ENTRIES = 64;
  localparam int ACK_ENTRIES = 40;  // inbound CompAck table
  localparam int RSNP_ENTRIES = 32;  // remote snoop entries of the inbound tracker
  localparam int XSNP_ENTRIES = 16;  // foreign snoop entries of the export snoop engine
  localparam int EVICT_ENTRIES = 32;
  localparam int ENTRY_W = 6;  // index width of the largest entry pool

  localparam int GROUPS = 8;  // clock-gated groups per tracker
  localparam int GROUP_SIZE = 8;

  localparam int REQ_QUEUE_DEPTH = 2;  // per-requester request queue at the fabric port

  // ---------------------------------------------------------------------------
  // CONTEXT TAGS
  // ---------------------------------------------------------------------------
  // A tag names a context inside the bridge that will receive a response. The
  // space of TAG_SNP is the snoop entry of the unit that issued the snoop: the
  // export snoop engine's foreign snoop entry on the link, the inbound
  // tracker's remote snoop entry on the fabric.
  typedef enum logic [1:0] {
    TAG_OUT   = 2'd0,
    TAG_IN    = 2'd1,
    TAG_SNP   = 2'd2,
    TAG_EVICT = 2'd3
  } tag_space_e;

  typedef struct packed {
    tag_space_e space;
    logic [ENTRY_W-1:0] index;
  } tag_t;

  localparam int TAG_W = $bits(tag_t);  // 8

  localparam int HOME_TAG_W = 8;  // home agent's own transaction tag, echoed
  typedef logic [HOME_TAG_W-1:0] home_tag_t;

  // ---------------------------------------------------------------------------
  // CACHE STATES
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    ST_I = 3'd0,
    ST_S = 3'd1,
    ST_E = 3'd2,
    ST_O = 3'd3,
    ST_M = 3'd4
  } moesi_e;

  // granted state carried with read data
  typedef enum logic [1:0] {
    GRANT_S = 2'd0,
    GRANT_E = 2'd1,
    GRANT_M = 2'd2,
    GRANT_ERR = 2'd3  // error completion, data poisoned
  } grant_e;

  // state left in the snooped agent or socket
  typedef enum logic [1:0] {
    SNPST_I = 2'd0,
    SNPST_S = 2'd1
  } snoop_state_e;

  // ---------------------------------------------------------------------------
  // FABRIC OPCODES
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    FREQ_RD_SHARED = 2'd0,
    FREQ_RD_OWN    = 2'd1,
    FREQ_UPGRADE   = 2'd2,
    FREQ_WB        = 2'd3
  } fab_req_op_e;

  typedef enum logic [0:0] {
    FSNP_SHARED = 1'b0,
    FSNP_INV    = 1'b1
  } fab_snp_op_e;

  typedef enum logic [2:0] {
    FRSP_COMP_ACK  = 3'd0,
    FRSP_WB_GO     = 3'd1,
    FRSP_SNP_I     = 3'd2,  // snoop response without data, now invalid
    FRSP_SNP_S     = 3'd3,  // snoop response without data, kept shared
    FRSP_COMP      = 3'd4,  // completion without data
    FRSP_ERR_COMP  = 3'd5,
    FRSP_SNP_POISON = 3'd6  // snoop response from an isolated or drained bridge
  } fab_rsp_op_e;

  typedef enum logic [1:0] {
    FDAT_DATA      = 2'd0,  // read data with granted state
    FDAT_SNP_DATA  = 2'd1,  // snoop response with dirty data
    FDAT_WB_DATA   = 2'd2,
    FDAT_WB_CANCEL = 2'd3   // one beat, no data
  } fab_dat_op_e;

  // ---------------------------------------------------------------------------
  // FABRIC MESSAGES
  // ---------------------------------------------------------------------------
  typedef struct packed {
    fab_req_op_e op;
    line_addr_t addr;
    node_t src;  // requester node
    tag_t txn;  // requester's context, echoed as tag in the responses
    logic self_snoop;  // set on the bridge's proxy requests
  } fab_req_t;

  typedef struct packed {
    fab_snp_op_e op;
    line_addr_t addr;
    logic self_snoop;  // snoop of the bridge for its own proxy request
    node_t req_node;  // requester, skipped by the broadcast
    tag_t req_txn;  // requester's context, the inbound entry on a self-snoop
    node_t home_node;  // issuer of the snoop
    home_tag_t home_tag;  // issuer's context, echoed in the response
  } fab_snp_t;

  typedef struct packed {
    fab_rsp_op_e op;
    node_t dst;
    node_t src;
    logic [HOME_TAG_W-1:0] tag;  // destination's context (tag_t toward the bridge)
    line_addr_t addr;
  } fab_rsp_t;

  typedef struct packed {
    fab_dat_op_e op;
    node_t dst;
    node_t src;
    logic [HOME_TAG_W-1:0] tag;  // destination's context (tag_t toward the bridge)
    logic [HOME_TAG_W-1:0] home_tag;  // issuer's context for the CompAck of a grant
    logic [1:0] state;  // grant_e on FDAT_DATA, snoop_state_e on FDAT_SNP_DATA
    logic poison;
    logic beat;  // 0 for the lower half of the line
    line_addr_t addr;
    beat_t data;
  } fab_dat_t;

  localparam int FAB_REQ_W = $bits(fab_req_t);
  localparam int FAB_SNP_W = $bits(fab_snp_t);
  localparam int FAB_RSP_W = $bits(fab_rsp_t);
  localparam int FAB_DAT_W = $bits(fab_dat_t);

  // ---------------------------------------------------------------------------
  // LINK VIRTUAL CHANNELS AND OPCODES
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    VC_REQ = 2'd0,
    VC_SNP = 2'd1,
    VC_RSP = 2'd2,
    VC_DAT = 2'd3
  } vc_e;

  localparam int VCS = 4;
  localparam int OP_W = 4;

  typedef enum logic [OP_W-1:0] {
    LREQ_RD_SHARED = 4'd0,
    LREQ_RD_OWN    = 4'd1,  // a local Upgrade travels as RdOwn
    LREQ_WB        = 4'd2   // writeback request, data pulled by LRSP_WB_PULL
  } link_req_op_e;

  typedef enum logic [OP_W-1:0] {
    LSNP_SHARED = 4'd0,
    LSNP_INV    = 4'd1
  } link_snp_op_e;

  typedef enum logic [OP_W-1:0] {
    LRSP_COMP_ACK   = 4'd0,  // matched by line address in the CompAck table
    LRSP_SNP_I      = 4'd1,
    LRSP_SNP_S      = 4'd2,
    LRSP_SNP_POISON = 4'd3,
    LRSP_WB_PULL    = 4'd4,  // home asks for the writeback data, src_tag names its inbound entry
    LRSP_WB_CANCEL  = 4'd5,  // writeback data was taken by a crossing snoop
    LRSP_WB_COMP    = 4'd6,  // writeback finished or found stale, requester frees its buffer
    LRSP_ERR_COMP   = 4'd7   // request for a line not homed at the receiver, or drained
  } link_rsp_op_e;

  // ---------------------------------------------------------------------------
  // LINK MESSAGES BETWEEN THE UNITS AND THE LINK SWITCH
  // ---------------------------------------------------------------------------
  typedef struct packed {
    socket_t socket;  // destination on transmit, source on receive
    vc_e vc;  // VC_REQ, VC_SNP or VC_RSP
    logic [OP_W-1:0] op;
    line_addr_t addr;
    tag_t src_tag;
    tag_t dst_tag;
    logic [1:0] state;
    logic poison;
  } link_msg_t;

  // data flit content: self-describing, no header
  typedef struct packed {
    socket_t socket;
    tag_t tag;  // destination context at the receiver
    logic beat;
    logic [1:0] meta;  // grant_e toward TAG_OUT, data_meta_e otherwise
    beat_t data;
  } link_dat_t;

  // meta of data flits toward TAG_IN, TAG_SNP and TAG_EVICT
  typedef enum logic [1:0] {
    DMETA_WB_DATA = 2'd0,
    DMETA_SNP_I   = 2'd1,  // snoop data, responder now invalid
    DMETA_SNP_S   = 2'd2,  // snoop data, responder now shared
    DMETA_POISON  = 2'd3
  } data_meta_e;

  localparam int LINK_MSG_W = $bits(link_msg_t);
  localparam int LINK_DAT_W = $bits(link_dat_t);

  // ---------------------------------------------------------------------------
  // FLIT FORMAT
  // ---------------------------------------------------------------------------
  localparam int FLIT_PAYLOAD_W = 256;
  localparam int FLIT_TRAILER_W = 48;
  localparam int FLIT_W = FLIT_PAYLOAD_W + FLIT_TRAILER_W;  // 304
  localparam int HDRS_PER_FLIT = 3;
  localparam int HDR_W = 84;
  localparam int SEQ_W = 7;
  localparam int REPLAY_DEPTH = 64;
  localparam int CREDIT_COUNT_W = 3;  // up to 7 credits of one VC per flit
  localparam int CRC_W = 16;
  localparam logic [CRC_W-1:0] CRC_POLY = 16'h1021;  // x^16 + x^12 + x^5 + 1
  localparam logic [CRC_W-1:0] CRC_INIT = 16'hFFFF;
  localparam int CRC_MSG_W = FLIT_PAYLOAD_W + 32;  // payload and trailer bits 31:0

  typedef enum logic [1:0] {
    FLIT_IDLE    = 2'd0,  // unsequenced, no credits
    FLIT_CONTROL = 2'd1,  // sequenced, 0 to 3 headers; 0 headers is a credit flit
    FLIT_DATA    = 2'd2,  // sequenced, one half line
    FLIT_LINK    = 2'd3   // unsequenced link control: replay request or power handshake
  } flit_kind_e;

  typedef enum logic [2:0] {
    LCTL_REPLAY_REQ = 3'd0,
    LCTL_PM_REQ     = 3'd1,
    LCTL_PM_ACK     = 3'd2,
    LCTL_PM_NAK     = 3'd3,
    LCTL_PM_WAKE    = 3'd4
  } link_ctl_e;

  typedef struct packed {
    logic [15:0] reserved;  // zero
    logic poison;
    logic [1:0] state;
    tag_t dst_tag;
    tag_t src_tag;
    line_addr_t addr;
    logic [OP_W-1:0] op;
    vc_e vc;
    logic valid;
  } flit_hdr_t;  // header i sits in payload bits 84*i+83:84*i, bits 255:252 are zero

  typedef struct packed {
    logic [1:0] meta;
    logic beat;
    tag_t tag;
  } data_tag_t;  // kind field of a data flit

  localparam int KIND_FIELD_W = 11;

  typedef struct packed {
    logic [CRC_W-1:0] crc;  // 47:32
    logic [KIND_FIELD_W-1:0] kind_field;  // 31:21, data_tag_t or link_ctl_e in 2:0
    logic [CREDIT_COUNT_W-1:0] credit_count;  // 20:18
    vc_e credit_vc;  // 17:16
    logic [SEQ_W-1:0] ack;  // 15:9, last sequence number received in order
    logic [SEQ_W-1:0] seq;  // 8:2
    flit_kind_e kind;  // 1:0
  } flit_trailer_t;

  typedef struct packed {
    flit_trailer_t trailer;  // 303:256
    logic [FLIT_PAYLOAD_W-1:0] payload;  // 255:0
  } flit_t;

  // ---------------------------------------------------------------------------
  // LINK CREDITS
  // ---------------------------------------------------------------------------
  // REQ credits stand for inbound entries and SNP credits for remote snoop
  // entries, split evenly over the links. RSP and DAT credits are receive slots.
  function automatic int link_req_credits(int sockets);
    return IN_ENTRIES / (sockets - 1);
  endfunction

  function automatic int link_snp_credits(int sockets);
    return RSNP_ENTRIES / (sockets - 1);
  endfunction

  localparam int LINK_RSP_CREDITS = 64;
  localparam int LINK_DAT_CREDITS = 64;
  localparam int LINK_CREDIT_W = 7;

  localparam int PHY_LATENCY_MAX = 24;  // cycles each way covered by the replay buffer

  // ---------------------------------------------------------------------------
  // POWER STATES
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    PM_ACTIVE  = 2'd0,
    PM_STANDBY = 2'd1,
    PM_SLEEP   = 2'd2
  } pm_state_e;

  // ---------------------------------------------------------------------------
  // SHARER FILTER
  // ---------------------------------------------------------------------------
  localparam int FILTER_SETS = 2048;
  localparam int FILTER_SET_W = 11;
  localparam int FILTER_WAYS = 16;
  localparam int FILTER_WAY_W = 4;
  localparam int FILTER_TAG_W = LINE_W - FILTER_SET_W;  // 31

  typedef struct packed {
    logic [FILTER_TAG_W-1:0] tag;
    logic valid;
    presence_t presence;
    logic owner_valid;
    logic [SOCKET_W-1:0] owner;  // remote index of the owning socket
    logic nru;  // not-recently-used bit, set when the entry is written
  } filter_entry_t;

  localparam int FILTER_ENTRY_W = $bits(filter_entry_t);  // 39

  // pin slots: one per context that holds a line in flight at the home bridge
  localparam int PIN_IN_BASE = 0;  // inbound entries 0 to 63
  localparam int PIN_ACK_BASE = IN_ENTRIES;  // CompAck table 64 to 103
  localparam int PIN_XSNP_BASE = IN_ENTRIES + ACK_ENTRIES;  // foreign snoops 104 to 119
  localparam int PIN_SLOTS = IN_ENTRIES + ACK_ENTRIES + XSNP_ENTRIES;
  localparam int PIN_W = 7;
  localparam logic [PIN_W-1:0] PIN_RELEASE = '1;  // FOP_MOVE destination that drops the pin

  typedef enum logic [1:0] {
    FOP_LOOKUP = 2'd0,  // read all ways, pin the hit way or reserve a victim way
    FOP_CHECK  = 2'd1,  // read all ways, pin the hit way, never reserve
    FOP_WRITE  = 2'd2,  // write one way and release the pin
    FOP_MOVE   = 2'd3   // move a pin to another slot, no array access
  } filter_op_e;

  // ---------------------------------------------------------------------------
  // ADDRESS MAP
  // ---------------------------------------------------------------------------
  localparam int ADDR_RANGES = 8;
  localparam int RANGE_GRAIN_W = 20;  // ranges are 1 MiB aligned
  localparam int RANGE_ADDR_W = PA_W - RANGE_GRAIN_W;  // 28

  typedef struct packed {
    logic valid;
    socket_t home;
    logic [RANGE_ADDR_W-1:0] base;  // first 1 MiB block
    logic [RANGE_ADDR_W-1:0] limit;  // last 1 MiB block, inclusive
  } addr_range_t;

  // ---------------------------------------------------------------------------
  // ERRORS
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    ERR_NONE          = 4'd0,
    ERR_UNMAPPED      = 4'd1,  // fabric request to a local or unmapped address
    ERR_NOT_HOME      = 4'd2,  // link request for a line not homed here
    ERR_CRC           = 4'd3,  // counted, not fatal
    ERR_REPLAY_LIMIT  = 4'd4,
    ERR_LINK_DOWN     = 4'd5,
    ERR_NO_ENTRY      = 4'd6,  // message with no matching entry or in a wrong state
    ERR_ISOLATED      = 4'd7,  // bridge came out of a bridge-only reset
    ERR_REMOTE_ERROR  = 4'd8   // request completed with an error from the peer
  } err_code_e;

  typedef enum logic [3:0] {
    SRC_FABRIC_PORT = 4'd0,
    SRC_OUT_TRACKER = 4'd1,
    SRC_IN_TRACKER  = 4'd2,
    SRC_EXPORT      = 4'd3,
    SRC_FILTER      = 4'd4,
    SRC_LINK0       = 4'd5,
    SRC_LINK1       = 4'd6,
    SRC_LINK2       = 4'd7,
    SRC_POWER       = 4'd8
  } err_source_e;

  typedef struct packed {
    logic valid;
    err_code_e code;
    err_source_e source;
    line_addr_t addr;
  } err_event_t;

  // ---------------------------------------------------------------------------
  // UNIT TO UNIT
  // ---------------------------------------------------------------------------
  // answer of a search into the outbound tracker or the export snoop engine
  typedef enum logic [1:0] {
    SRCH_NONE      = 2'd0,  // no context for the line
    SRCH_BUSY      = 2'd1,  // context active: export snoop or eviction, or a writeback awaiting its data
    SRCH_DATA      = 2'd2,  // writeback data held; taken and marked stale when req_take is set
    SRCH_SENT      = 2'd3   // writeback data already pulled by the home
  } search_state_e;

  // hand-over of writeback data claimed by a remote snoop search (req_take)
  typedef enum logic [1:0] {
    HAND_AT_ONCE = 2'd0,  // the data flits leave at once
    HAND_HOLD    = 2'd1,  // the data flits wait for the snoop's release
    HAND_SEND    = 2'd2,  // release: the held data leaves with req_meta
    HAND_DROP    = 2'd3   // release: the held data is discarded
  } search_hand_e;

  // export snoop engine to inbound tracker: a self-snoop finished
  typedef struct packed {
    logic [ENTRY_W-1:0] index;  // inbound entry of the proxy request
    logic pinned;  // way pinned (hit or reserved) under the inbound entry's pin slot
    logic [FILTER_WAY_W-1:0] way;
    presence_t presence;  // remote holders left after the snoops
    logic owner_valid;
    socket_t owner;
    logic forward_data;  // answer the home with the snoop data in the inbound buffer
    logic [1:0] snoop_state;  // snoop_state_e of the answer
    node_t home_node;
    home_tag_t home_tag;
  } self_snoop_done_t;

  // inbound tracker to export snoop engine: snoop data landed in an inbound buffer
  typedef struct packed {
    logic [ENTRY_W-1:0] index;
    socket_t socket;  // holder that sent the data
    logic [1:0] meta;  // data_meta_e
  } self_snoop_data_t;

endpackage
