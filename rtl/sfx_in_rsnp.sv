// Remote snoop entries: snoops from remote homes serviced against the local caches.
module sfx_in_rsnp
  import sfx_pkg::*;
  import sfx_in_pkg::*;
#(
    parameter int SNOOP_ENTRIES = RSNP_ENTRIES
) (
    input logic clk,
    input logic rst_n,
    input logic isolated,
    input logic [MAX_SOCKETS-1:0] socket_usable,

    sfx_stream_if.dst link_snp_in,
    output logic [MAX_SOCKETS-1:0] snp_credit_return,
    sfx_search_if.requester ot_search,
    sfx_stream_if.src fab_snp_out,

    // COMBINED ANSWERS, ALREADY DECODED TO THIS POOL
    input  logic     answer_valid,
    input  fab_rsp_t answer,        // op and tag only
    output logic     answer_ok,
    input  logic     data_valid,    // head of the fabric data queue
    input  fab_dat_t data,          // header only, the buffer takes the data
    output logic     data_ok,
    input  logic     data_pop,

    // REPLIES
    output logic                          rsp_valid,
    input  logic                          rsp_ready,
    output link_msg_t                     rsp,
    output logic                          job_valid,
    input  logic                          job_ready,
    output in_link_job_t                  job,
    input  logic                          job_done_valid,
    input  logic         [IN_INDEX_W-1:0] job_done_index
);

  localparam int BACKOFF = 8;  // cycles between searches of a busy writeback
  localparam int BACKOFF_W = $clog2(BACKOFF + 1);

  typedef enum logic [3:0] {
    RS_FREE,
    RS_SEARCH,
    RS_SEARCH_WAIT,
    RS_SNOOP,
    RS_ANSWER_WAIT,
    RS_BACKOFF,
    RS_RESEARCH,
    RS_RESEARCH_WAIT,
    RS_RELEASE,
    RS_REPLY_RSP,
    RS_REPLY_DATA,
    RS_REPLY_BUSY,
    RS_DONE
  } rsnp_state_e;

  typedef struct packed {
    rsnp_state_e state;
    socket_t socket;  // home that sent the snoop
    logic [OP_W-1:0] op;
    line_addr_t addr;
    tag_t src_tag;
    logic data_taken;  // the first search holds writeback data for the answer
    logic answer_shared;
    logic answer_poison;
    logic answer_data;
    logic beat0_seen;
    logic [BACKOFF_W-1:0] backoff;
  } rsnp_entry_t;

  rsnp_entry_t                    entry_q      [SNOOP_ENTRIES];
  rsnp_entry_t                    entry_d      [SNOOP_ENTRIES];

  // ---------------------------------------------------------------------------
  // SELECTION
  // ---------------------------------------------------------------------------
  logic                           accept;
  logic                           free_found;
  logic        [RSNP_INDEX_W-1:0] free_index;
  logic                           search_found;
  logic        [RSNP_INDEX_W-1:0] search_index;
  logic                           done_found;
  logic        [RSNP_INDEX_W-1:0] done_index;

  function automatic logic [RSNP_INDEX_W:0] lowest(logic [SNOOP_ENTRIES-1:0] vec);
    logic [RSNP_INDEX_W:0] result;
    result = '0;
    for (int s = SNOOP_ENTRIES - 1; s >= 0; s--) begin
      if (vec[s]) begin
        result = {1'b1, RSNP_INDEX_W'(s)};
      end
    end
    return result;
  endfunction

  // first requesting entry at or after the pointer, in wrapping order
  function automatic logic [RSNP_INDEX_W:0] rotate(logic [SNOOP_ENTRIES-1:0] vec,
                                                   logic [RSNP_INDEX_W-1:0] pointer);
    logic [SNOOP_ENTRIES-1:0] upper;
    upper = vec & ~((SNOOP_ENTRIES'(1) << pointer) - 1'b1);
    return (|upper) ? lowest(upper) : lowest(vec);
  endfunction

  function automatic logic [SNOOP_ENTRIES-1:0] one_hot(logic [RSNP_INDEX_W:0] sel);
    return sel[RSNP_INDEX_W] ? SNOOP_ENTRIES'(1) << sel[RSNP_INDEX_W-1:0] : '0;
  endfunction

  logic [SNOOP_ENTRIES-1:0] is_free;
  logic [SNOOP_ENTRIES-1:0] is_done;
  logic [SNOOP_ENTRIES-1:0] want_search;
  logic [SNOOP_ENTRIES-1:0] lost;  // the snoop's home is unreachable

  always_comb begin
    for (int s = 0; s < SNOOP_ENTRIES; s++) begin
      lost[s] = isolated || !socket_usable[entry_q[s].socket];
      is_free[s] = entry_q[s].state == RS_FREE;
      is_done[s] = entry_q[s].state == RS_DONE;
      want_search[s] = entry_q[s].state == RS_SEARCH || entry_q[s].state == RS_RESEARCH ||
          (entry_q[s].state == RS_RELEASE && entry_q[s].data_taken && !lost[s]);
    end
  end

  function automatic logic [1:0] answer_meta(logic poison, logic shared);
    if (poison) return DMETA_POISON;
    if (shared) return DMETA_SNP_S;
    return DMETA_SNP_I;
  endfunction

  // The free entry and the retiring entry are picked a cycle ahead, so the
  // ready and the credit returns leave from flops. Entries leave the free
  // state only by acceptance and enter it only by retirement, so this cycle's
  // free entries less the accepted one and plus the retired one are exactly
  // the next cycle's.
  logic [SNOOP_ENTRIES-1:0] free_next;
  logic [   RSNP_INDEX_W:0] free_pick_q;
  logic [   RSNP_INDEX_W:0] done_pick_q;

  always_comb begin
    free_next = is_free;
    if (accept) begin
      free_next[free_index] = 1'b0;
    end
    if (done_found) begin
      free_next[done_index] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_pick_q <= '0;
      done_pick_q <= '0;
    end else begin
      free_pick_q <= lowest(free_next);
      done_pick_q <= lowest(is_done & ~one_hot(done_pick_q));
    end
  end

  assign {free_found, free_index} = free_pick_q;
  assign {done_found, done_index} = done_pick_q;

  // The search port takes a request every cycle, so its pick rotates on
  // every grant.
  logic [RSNP_INDEX_W-1:0] search_pointer_q;

  assign {search_found, search_index} = rotate(want_search, search_pointer_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      search_pointer_q <= '0;
    end else if (search_found) begin
      search_pointer_q <= search_index + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // PICKS ONE CYCLE AHEAD
  // ---------------------------------------------------------------------------
  // The snoop, reply and data job ports serve an entry picked in the cycle
  // before, so their outputs come from the pick flops and the entry flops.
  // A pick stays until its port takes it, and the next pick leaves out the
  // entry being served. A reply or job is withdrawn when its home becomes
  // unreachable, and that entry leaves the port's state on its own.
  typedef enum int {
    RSNP_PORT_SNOOP,
    RSNP_PORT_REPLY,
    RSNP_PORT_JOB,
    RSNP_PORTS
  } port_e;

  logic [SNOOP_ENTRIES-1:0] want        [RSNP_PORTS];
  logic [ RSNP_INDEX_W-1:0] pointer_q   [RSNP_PORTS];
  logic [   RSNP_INDEX_W:0] pick_q      [RSNP_PORTS];
  logic [   RSNP_INDEX_W:0] pick_next   [RSNP_PORTS];
  logic [   RSNP_PORTS-1:0] pick_live;
  logic [   RSNP_PORTS-1:0] granted;
  logic [   RSNP_PORTS-1:0] stalled;
  logic [ RSNP_INDEX_W-1:0] snoop_index;
  logic [ RSNP_INDEX_W-1:0] rsp_index;
  logic [ RSNP_INDEX_W-1:0] job_index;

  always_comb begin
    for (int s = 0; s < SNOOP_ENTRIES; s++) begin
      want[RSNP_PORT_SNOOP][s] = entry_q[s].state == RS_SNOOP;
      want[RSNP_PORT_REPLY][s] = entry_q[s].state == RS_REPLY_RSP;
      want[RSNP_PORT_JOB][s]   = entry_q[s].state == RS_REPLY_DATA;
    end
    for (int p = 0; p < RSNP_PORTS; p++) begin
      pick_live[p] = pick_q[p][RSNP_INDEX_W] && want[p][pick_q[p][RSNP_INDEX_W-1:0]];
      pick_next[p] = rotate(want[p] & ~(pick_live[p] ? one_hot(pick_q[p]) : '0), pointer_q[p]);
    end
  end

  assign snoop_index = pick_q[RSNP_PORT_SNOOP][RSNP_INDEX_W-1:0];
  assign rsp_index   = pick_q[RSNP_PORT_REPLY][RSNP_INDEX_W-1:0];
  assign job_index   = pick_q[RSNP_PORT_JOB][RSNP_INDEX_W-1:0];

  always_comb begin
    granted[RSNP_PORT_SNOOP] = fab_snp_out.valid && fab_snp_out.ready;
    granted[RSNP_PORT_REPLY] = rsp_valid && rsp_ready;
    granted[RSNP_PORT_JOB]   = job_valid && job_ready;
    stalled[RSNP_PORT_SNOOP] = fab_snp_out.valid && !fab_snp_out.ready;
    stalled[RSNP_PORT_REPLY] = rsp_valid && !rsp_ready;
    stalled[RSNP_PORT_JOB]   = job_valid && !job_ready;
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < RSNP_PORTS; p++) begin
      if (!rst_n) begin
        pick_q[p]    <= '0;
        pointer_q[p] <= '0;
      end else begin
        if (!pick_live[p] || granted[p]) begin
          pick_q[p] <= pick_next[p];
        end
        if (granted[p]) begin
          pointer_q[p] <= pick_q[p][RSNP_INDEX_W-1:0] + 1'b1;
        end else if (stalled[p]) begin
          pointer_q[p] <= pick_q[p][RSNP_INDEX_W-1:0];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PORTS
  // ---------------------------------------------------------------------------
  tag_t answer_tag;
  tag_t data_tag;

  assign link_snp_in.ready = rst_n && free_found;
  assign accept = link_snp_in.valid && link_snp_in.ready;

  // The search request leaves from flops, a cycle after the pick, and its
  // answer comes back in the cycle after that.
  logic                          search_issue_q;
  logic       [RSNP_INDEX_W-1:0] search_issue_index_q;
  line_addr_t                    search_addr_q;
  socket_t                       search_socket_q;
  tag_t                          search_tag_q;
  search_hand_e                  search_hand_q;
  logic       [             1:0] search_meta_q;
  logic                          search_wait_q;
  logic       [RSNP_INDEX_W-1:0] search_wait_index_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      search_issue_q       <= 1'b0;
      search_issue_index_q <= '0;
      search_wait_q        <= 1'b0;
      search_wait_index_q  <= '0;
    end else begin
      search_issue_q       <= search_found;
      search_issue_index_q <= search_index;
      search_wait_q        <= search_issue_q;
      search_wait_index_q  <= search_issue_index_q;
    end
  end

  // The first search takes writeback data and holds it, and a release after
  // the combined response sends it with the broadcast's state. The data must
  // not leave earlier, because the home could then grant the line again while
  // the broadcast is still queued, and the late broadcast would hit that copy.
  always_ff @(posedge clk) begin
    if (search_found) begin
      search_addr_q   <= entry_q[search_index].addr;
      search_socket_q <= entry_q[search_index].socket;
      search_tag_q    <= entry_q[search_index].src_tag;
      search_meta_q   <= answer_meta(entry_q[search_index].answer_poison,
                                     entry_q[search_index].answer_shared);
      unique case (entry_q[search_index].state)
        RS_SEARCH:  search_hand_q <= HAND_HOLD;
        RS_RELEASE: search_hand_q <= entry_q[search_index].answer_data ? HAND_DROP : HAND_SEND;
        default:    search_hand_q <= HAND_AT_ONCE;
      endcase
    end
  end

  assign ot_search.req_valid  = search_issue_q;
  assign ot_search.req_addr   = search_addr_q;
  assign ot_search.req_take   = 1'b1;
  assign ot_search.req_hand   = search_hand_q;
  assign ot_search.req_socket = search_socket_q;
  assign ot_search.req_tag    = search_tag_q;
  assign ot_search.req_meta   = search_meta_q;

  always_comb begin
    fab_snp_out.valid = pick_live[RSNP_PORT_SNOOP];
    fab_snp_out.data.op = (entry_q[snoop_index].op == OP_W'(LSNP_INV)) ? FSNP_INV : FSNP_SHARED;
    fab_snp_out.data.addr = entry_q[snoop_index].addr;
    fab_snp_out.data.self_snoop = 1'b0;
    fab_snp_out.data.req_node = NODE_BRIDGE;
    fab_snp_out.data.req_txn = '0;
    fab_snp_out.data.home_node = NODE_BRIDGE;
    fab_snp_out.data.home_tag = HOME_TAG_W'({TAG_SNP, ENTRY_W'(snoop_index)});
  end

  // A reply to a home whose link went down is withdrawn even while stalled,
  // because the entry then frees without sending it.
  always_comb begin
    rsp_valid = pick_live[RSNP_PORT_REPLY] && !isolated && socket_usable[entry_q[rsp_index].socket];
    rsp.socket = entry_q[rsp_index].socket;
    rsp.vc = VC_RSP;
    rsp.op        = entry_q[rsp_index].answer_poison ? OP_W'(LRSP_SNP_POISON) :
                    entry_q[rsp_index].answer_shared ? OP_W'(LRSP_SNP_S) : OP_W'(LRSP_SNP_I);
    rsp.addr = entry_q[rsp_index].addr;
    rsp.src_tag = '{space: TAG_SNP, index: ENTRY_W'(rsp_index)};
    rsp.dst_tag = entry_q[rsp_index].src_tag;
    rsp.state = (rsp.op == OP_W'(LRSP_SNP_S)) ? 2'(SNPST_S) : 2'(SNPST_I);
    rsp.poison = entry_q[rsp_index].answer_poison;
  end

  always_comb begin
    job_valid = pick_live[RSNP_PORT_JOB] && !isolated && socket_usable[entry_q[job_index].socket];
    job.buffer = BUF_SNP;
    job.index = IN_INDEX_W'(job_index);
    job.socket = entry_q[job_index].socket;
    job.tag = entry_q[job_index].src_tag;
    job.meta = answer_meta(entry_q[job_index].answer_poison, entry_q[job_index].answer_shared);
  end

  assign answer_tag = tag_t'(answer.tag);
  assign data_tag = tag_t'(data.tag);
  assign answer_ok  = answer_valid && answer_tag.space == TAG_SNP &&
                      answer_tag.index < ENTRY_W'(SNOOP_ENTRIES) &&
                      entry_q[answer_tag.index[RSNP_INDEX_W-1:0]].state == RS_ANSWER_WAIT &&
                      (answer.op == FRSP_SNP_I || answer.op == FRSP_SNP_S ||
                       answer.op == FRSP_SNP_POISON);
  assign data_ok    = data_valid && data_tag.space == TAG_SNP &&
                      data_tag.index < ENTRY_W'(SNOOP_ENTRIES) && data.op == FDAT_SNP_DATA &&
                      entry_q[data_tag.index[RSNP_INDEX_W-1:0]].state == RS_ANSWER_WAIT;

  // ---------------------------------------------------------------------------
  // ENTRY UPDATE
  // ---------------------------------------------------------------------------
  always_comb begin
    snp_credit_return = '0;
    for (int s = 0; s < SNOOP_ENTRIES; s++) begin
      entry_d[s] = entry_q[s];

      // The outbound tracker drops held data while the home is unreachable,
      // so the entry forgets it as well and sends no release.
      if (lost[s]) begin
        entry_d[s].data_taken = 1'b0;
      end

      unique case (entry_q[s].state)
        RS_FREE: begin
          if (accept && free_index == RSNP_INDEX_W'(s)) begin
            entry_d[s].state         = RS_SEARCH;
            entry_d[s].socket        = link_snp_in.data.socket;
            entry_d[s].op            = link_snp_in.data.op;
            entry_d[s].addr          = link_snp_in.data.addr;
            entry_d[s].src_tag       = link_snp_in.data.src_tag;
            entry_d[s].data_taken    = 1'b0;
            entry_d[s].answer_shared = 1'b0;
            entry_d[s].answer_poison = 1'b0;
            entry_d[s].answer_data   = 1'b0;
            entry_d[s].beat0_seen    = 1'b0;
            entry_d[s].backoff       = '0;
          end
        end
        RS_SEARCH, RS_RESEARCH: begin
          if (search_found && search_index == RSNP_INDEX_W'(s)) begin
            entry_d[s].state = (entry_q[s].state == RS_SEARCH) ? RS_SEARCH_WAIT : RS_RESEARCH_WAIT;
          end
        end
        RS_SEARCH_WAIT: begin
          if (search_wait_q && search_wait_index_q == RSNP_INDEX_W'(s)) begin
            // The broadcast goes out even when the writeback data was taken,
            // because another cache of the socket may still hold the line.
            entry_d[s].state      = RS_SNOOP;
            entry_d[s].data_taken = ot_search.rsp_state == SRCH_DATA;
          end
        end
        RS_SNOOP: begin
          if (granted[RSNP_PORT_SNOOP] && snoop_index == RSNP_INDEX_W'(s)) begin
            entry_d[s].state = RS_ANSWER_WAIT;
          end
        end
        RS_ANSWER_WAIT: begin
          if (answer_ok && answer_tag.index[RSNP_INDEX_W-1:0] == RSNP_INDEX_W'(s)) begin
            entry_d[s].answer_shared = answer.op == FRSP_SNP_S;
            entry_d[s].answer_poison = answer.op == FRSP_SNP_POISON;
            // A writeback that was still queued when the first search ran may
            // have taken the agent's data meanwhile, so search again.
            if (entry_q[s].data_taken) begin
              entry_d[s].state = RS_RELEASE;
            end else if (answer.op == FRSP_SNP_POISON) begin
              entry_d[s].state = RS_REPLY_RSP;
            end else begin
              entry_d[s].state = RS_RESEARCH;
            end
          end
          if (data_ok && data_pop && data_tag.index[RSNP_INDEX_W-1:0] == RSNP_INDEX_W'(s)) begin
            entry_d[s].answer_shared = data.state == 2'(SNPST_S);
            entry_d[s].answer_poison = data.poison;
            entry_d[s].beat0_seen    = 1'b1;
            if (entry_q[s].beat0_seen) begin
              entry_d[s].answer_data = 1'b1;
              entry_d[s].state       = entry_q[s].data_taken ? RS_RELEASE : RS_REPLY_DATA;
            end
          end
        end
        // Dirty data from the broadcast is newer than the held writeback
        // data, so the held data is dropped and the broadcast's is sent.
        RS_RELEASE: begin
          if (!entry_q[s].data_taken ||
              (search_found && search_index == RSNP_INDEX_W'(s))) begin
            entry_d[s].state = entry_q[s].answer_data ? RS_REPLY_DATA : RS_DONE;
          end
        end
        RS_BACKOFF: begin
          entry_d[s].backoff = entry_q[s].backoff - 1'b1;
          if (entry_q[s].backoff == '0) begin
            entry_d[s].state = RS_RESEARCH;
          end
        end
        RS_RESEARCH_WAIT: begin
          if (search_wait_q && search_wait_index_q == RSNP_INDEX_W'(s)) begin
            unique case (ot_search.rsp_state)
              SRCH_DATA: entry_d[s].state = RS_DONE;
              SRCH_BUSY: begin
                entry_d[s].state   = RS_BACKOFF;
                entry_d[s].backoff = BACKOFF_W'(BACKOFF);
              end
              default:   entry_d[s].state = RS_REPLY_RSP;
            endcase
          end
        end
        RS_REPLY_RSP: begin
          if (isolated || !socket_usable[entry_q[s].socket]) begin
            entry_d[s].state = RS_DONE;
          end else if (granted[RSNP_PORT_REPLY] && rsp_index == RSNP_INDEX_W'(s)) begin
            entry_d[s].state = RS_DONE;
          end
        end
        RS_REPLY_DATA: begin
          if (isolated || !socket_usable[entry_q[s].socket]) begin
            entry_d[s].state = RS_DONE;
          end else if (granted[RSNP_PORT_JOB] && job_index == RSNP_INDEX_W'(s)) begin
            entry_d[s].state = RS_REPLY_BUSY;
          end
        end
        RS_REPLY_BUSY: begin
          if (job_done_valid && job_done_index == IN_INDEX_W'(s)) begin
            entry_d[s].state = RS_DONE;
          end
        end
        RS_DONE: begin
          if (done_found && done_index == RSNP_INDEX_W'(s)) begin
            entry_d[s].state = RS_FREE;
            snp_credit_return[entry_q[s].socket] = 1'b1;
          end
        end
        default: entry_d[s].state = RS_FREE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SNOOP_ENTRIES; s++) begin
      if (!rst_n) begin
        entry_q[s].state <= RS_FREE;
      end else begin
        entry_q[s] <= entry_d[s];
      end
    end
  end

endmodule
