// Types shared by the inbound tracker and its sub-modules.
package sfx_in_pkg;
  import sfx_pkg::*;

  localparam int IN_INDEX_W = 6;  // request entry index
  localparam int ACK_INDEX_W = $clog2(ACK_ENTRIES);  // CompAck table index
  localparam int RSNP_INDEX_W = 5;  // remote snoop entry index

  typedef enum logic {
    BUF_REQ = 1'b0,  // request entry buffers, one line per entry
    BUF_SNP = 1'b1   // remote snoop entry buffers
  } in_buffer_e;

  // two data flits from a buffer toward the link
  typedef struct packed {
    in_buffer_e buffer;
    logic [IN_INDEX_W-1:0] index;
    socket_t socket;
    tag_t tag;
    logic [1:0] meta;
  } in_link_job_t;

  // data beats (or one cancel beat) from a request buffer toward the fabric
  typedef struct packed {
    logic [IN_INDEX_W-1:0] index;
    fab_dat_op_e op;
    node_t dst;
    logic [HOME_TAG_W-1:0] tag;
    logic [HOME_TAG_W-1:0] home_tag;
    logic [1:0] state;
    logic poison;
    line_addr_t addr;
  } in_fab_job_t;

  // filter write of a CompAck table entry
  typedef struct packed {
    line_addr_t addr;
    logic [FILTER_WAY_W-1:0] way;
    filter_entry_t entry;
    logic [PIN_W-1:0] pin;
  } in_filter_write_t;

  localparam int STATE_W = 6;


  typedef enum logic [STATE_W-1:0] {
    RQ_FREE,
    RQ_PARK,  // on the wake list of the line owner
    RQ_XS_SEARCH,  // search the export engine before issuing
    RQ_XS_WAIT,
    RQ_XS_PARK,  // behind an export snoop or eviction of the line
    RQ_ERR_RSP,  // line not homed here
    RQ_RD_ISSUE,
    RQ_RD_WAIT,  // self-snoop result and home data
    RQ_RD_FWD,
    RQ_RD_FWD_BUSY,
    RQ_RD_SEND,
    RQ_RD_SEND_BUSY,
    RQ_RD_MOVE,
    RQ_RD_ERR_RSP,
    RQ_RD_ERR_RELEASE,
    RQ_WB_CHECK,
    RQ_WB_CHECK_WAIT,
    RQ_WB_SEARCH,
    RQ_WB_SEARCH_WAIT,
    RQ_WB_RELEASE,
    RQ_WB_REQ,
    RQ_WB_GO_WAIT,
    RQ_WB_PULL,
    RQ_WB_DATA_WAIT,
    RQ_WB_SEND,
    RQ_WB_SEND_BUSY,
    RQ_WB_WRITE,
    RQ_WB_CANCEL_RELEASE,  // pulled writeback cancelled, drop the pin
    RQ_WB_CANCEL_SEND,
    RQ_WB_CANCEL_BUSY,
    RQ_WB_COMP,
    RQ_DONE
  } req_state_e;

  typedef struct packed {
    req_state_e state;
    socket_t socket;  // requester
    logic wb;
    logic own;
    line_addr_t addr;
    tag_t src_tag;
    logic in_cam;
    logic has_next;
    logic [IN_INDEX_W-1:0] next;
    tag_t xs_tag;
    // self-snoop result, or the holders that the writeback check read
    logic done_seen;
    logic pinned;
    logic [FILTER_WAY_W-1:0] way;
    presence_t presence;
    logic owner_valid;
    socket_t owner;
    logic [1:0] snoop_state;
    node_t snoop_home;
    home_tag_t snoop_home_tag;
    // home data or writeback go
    logic data_beat0;
    logic data_seen;
    grant_e grant;
    node_t home_node;
    home_tag_t home_tag;
    logic [ACK_INDEX_W-1:0] ack_index;
  } req_entry_t;

  // ports of the request entries, each served by a pick made a cycle ahead
  typedef enum int {
    PORT_SEARCH,
    PORT_FAB_REQ,
    PORT_LINK_RSP,
    PORT_SEND,
    PORT_FAB_JOB,
    PORT_WRITE,
    PORT_CHECK,
    PORT_MOVE,
    PORTS
  } in_port_e;

  // requester socket as a remote index, the presence bit of the socket
  function automatic logic [SOCKET_W-1:0] remote_index(socket_t s, socket_t self, int sockets);
    return SOCKET_W'((s - self - 1'b1) & SOCKET_W'(sockets - 1));
  endfunction

endpackage
