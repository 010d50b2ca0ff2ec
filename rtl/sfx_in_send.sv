// Inbound tracker outputs: proxy requests, link responses and the data jobs of the request entries.
module sfx_in_send
  import sfx_pkg::*;
  import sfx_in_pkg::*;
#(
    parameter int ENTRIES = IN_ENTRIES
) (
    input logic                         clk,
    input logic                         rst_n,
    input req_entry_t                   entry_q      [ENTRIES],
    input logic       [MAX_SOCKETS-1:0] socket_usable,

    // SELECTED ENTRIES
    input logic [IN_INDEX_W:0] fab_req_sel,
    input logic [IN_INDEX_W:0] link_rsp_sel,
    input logic [IN_INDEX_W:0] send_sel,
    input logic [IN_INDEX_W:0] fab_job_sel,

    // FABRIC REQUESTS
    sfx_stream_if.src fab_req_out,

    // LINK RESPONSES, SHARED WITH THE REMOTE SNOOP ENTRIES
           sfx_stream_if.dst rsnp_rsp,
           sfx_stream_if.src link_rsp,
    output logic             req_link_rsp, // a request entry drives the port

    // DATA JOBS
           sfx_stream_if.dst rsnp_job,
           sfx_stream_if.src link_job,
           sfx_stream_if.src fab_job,
    input  logic             ack_alloc_ready,
    output logic             ack_alloc_valid,
    output logic             ack_alloc_link_ok,
    output logic             send_accept,
    output logic             send_usable
);

  // ---------------------------------------------------------------------------
  // FABRIC REQUESTS
  // ---------------------------------------------------------------------------
  req_entry_t fab_req_entry;
  assign fab_req_entry = entry_q[fab_req_sel[IN_INDEX_W-1:0]];

  always_comb begin
    fab_req_out.valid = fab_req_sel[IN_INDEX_W];
    fab_req_out.data.op         = fab_req_entry.wb ? FREQ_WB :
                                  fab_req_entry.own ? FREQ_RD_OWN : FREQ_RD_SHARED;
    fab_req_out.data.addr = fab_req_entry.addr;
    fab_req_out.data.src = NODE_BRIDGE;
    fab_req_out.data.txn = '{space: TAG_IN, index: fab_req_sel[IN_INDEX_W-1:0]};
    fab_req_out.data.self_snoop = !fab_req_entry.wb;
  end

  // ---------------------------------------------------------------------------
  // LINK RESPONSES
  // ---------------------------------------------------------------------------
  logic       rsnp_link_priority_q;
  req_entry_t link_rsp_entry;
  link_msg_t  req_link_msg;

  assign link_rsp_entry = entry_q[link_rsp_sel[IN_INDEX_W-1:0]];
  assign req_link_rsp   = link_rsp_sel[IN_INDEX_W] && !(rsnp_rsp.valid && rsnp_link_priority_q);

  always_comb begin
    req_link_msg.socket  = link_rsp_entry.socket;
    req_link_msg.vc      = VC_RSP;
    req_link_msg.addr    = link_rsp_entry.addr;
    req_link_msg.src_tag = '{space: TAG_IN, index: link_rsp_sel[IN_INDEX_W-1:0]};
    req_link_msg.dst_tag = link_rsp_entry.src_tag;
    req_link_msg.state   = '0;
    req_link_msg.poison  = 1'b0;
    unique case (link_rsp_entry.state)
      RQ_WB_PULL: req_link_msg.op = OP_W'(LRSP_WB_PULL);
      RQ_WB_COMP: req_link_msg.op = OP_W'(LRSP_WB_COMP);
      default: begin
        req_link_msg.op      = OP_W'(LRSP_ERR_COMP);
        req_link_msg.src_tag = '0;
        req_link_msg.poison  = 1'b1;
      end
    endcase
  end

  assign link_rsp.valid = req_link_rsp || rsnp_rsp.valid;
  assign link_rsp.data  = req_link_rsp ? req_link_msg : rsnp_rsp.data;
  assign rsnp_rsp.ready = !req_link_rsp && link_rsp.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsnp_link_priority_q <= 1'b0;
    end else if (link_rsp.valid) begin
      // a stalled message keeps the port, a taken one passes the turn
      rsnp_link_priority_q <= req_link_rsp ? link_rsp.ready : !link_rsp.ready;
    end
  end

  // ---------------------------------------------------------------------------
  // LINK DATA JOBS
  // ---------------------------------------------------------------------------
  logic       rsnp_job_priority_q;
  logic       req_link_job;
  req_entry_t send_entry;

  assign send_entry = entry_q[send_sel[IN_INDEX_W-1:0]];
  assign send_usable = socket_usable[send_entry.socket];
  assign req_link_job = send_sel[IN_INDEX_W] && send_usable && ack_alloc_ready &&
                        !(rsnp_job.valid && rsnp_job_priority_q);

  always_comb begin
    link_job.valid = req_link_job || rsnp_job.valid;
    link_job.data  = rsnp_job.data;
    if (req_link_job) begin
      link_job.data.buffer = BUF_REQ;
      link_job.data.index  = send_sel[IN_INDEX_W-1:0];
      link_job.data.socket = send_entry.socket;
      link_job.data.tag    = send_entry.src_tag;
      link_job.data.meta   = send_entry.grant;
    end
  end

  assign rsnp_job.ready = !req_link_job && link_job.ready;

  // An entry whose requester cannot be reached still passes through the
  // CompAck table, which acknowledges the home without waiting.
  assign send_accept       = send_sel[IN_INDEX_W] && ack_alloc_ready &&
                             (send_usable ? (req_link_job && link_job.ready) : 1'b1);
  assign ack_alloc_valid = send_accept;
  assign ack_alloc_link_ok = send_usable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsnp_job_priority_q <= 1'b0;
    end else if (link_job.valid) begin
      rsnp_job_priority_q <= req_link_job ? link_job.ready : !link_job.ready;
    end
  end

  // ---------------------------------------------------------------------------
  // FABRIC DATA JOBS
  // ---------------------------------------------------------------------------
  req_entry_t fab_job_entry;

  assign fab_job_entry = entry_q[fab_job_sel[IN_INDEX_W-1:0]];

  always_comb begin
    fab_job.valid         = fab_job_sel[IN_INDEX_W];
    fab_job.data.index    = fab_job_sel[IN_INDEX_W-1:0];
    fab_job.data.addr     = fab_job_entry.addr;
    fab_job.data.poison   = 1'b0;
    fab_job.data.state    = '0;
    fab_job.data.dst      = fab_job_entry.home_node;
    fab_job.data.tag      = HOME_TAG_W'({TAG_IN, ENTRY_W'(fab_job_sel[IN_INDEX_W-1:0])});
    fab_job.data.home_tag = '0;
    unique case (fab_job_entry.state)
      RQ_RD_FWD: begin
        fab_job.data.op    = FDAT_SNP_DATA;
        fab_job.data.dst   = fab_job_entry.snoop_home;
        fab_job.data.tag   = fab_job_entry.snoop_home_tag;
        fab_job.data.state = fab_job_entry.snoop_state;
      end
      RQ_WB_SEND: fab_job.data.op = FDAT_WB_DATA;
      default:    fab_job.data.op = FDAT_WB_CANCEL;
    endcase
  end

endmodule
