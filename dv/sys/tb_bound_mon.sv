module tb_bound_mon
  import sfx_pkg::*;
  import tb_sys_pkg::*;
#(
    parameter int SOCKET = 0
) (
    input logic                  clk,
    input logic                  rst_n,           // this bridge's own reset
    // REQUESTS AND THEIR COMPLETIONS
    input logic                  req_in_valid,
    input logic [ FAB_REQ_W-1:0] req_in,
    input logic                  rsp_out_valid,
    input logic [ FAB_RSP_W-1:0] rsp_out,
    input logic                  dat_out_valid,
    input logic [ FAB_DAT_W-1:0] dat_out,
    // ANSWERS OF THE AGENTS
    input logic                  snp_out_valid,
    input logic [ FAB_SNP_W-1:0] snp_out,
    input logic                  rsp_in_valid,
    input logic [ FAB_RSP_W-1:0] rsp_in,
    input logic                  rsp_in_credit,
    input logic                  dat_in_valid,
    input logic [ FAB_DAT_W-1:0] dat_in,
    input logic                  dat_in_credit,
    // EGRESS CREDITS
    input logic                  req_out_valid,
    input logic [ FAB_REQ_W-1:0] req_out,
    input logic                  req_out_credit,
    input logic                  wb_out_credit,
    input logic                  snp_out_credit,
    input logic                  rsp_out_credit,
    input logic                  dat_out_credit
);
  typedef struct {
    longint start;
    line_addr_t line;
    fab_req_op_e op;
    logic [1:0] beats;
    longint deadline;  // set once its link failed, 0 before
    longint failed;  // cycle of that link error
    bit excluded;
    bit reported;
  } open_t;

  typedef struct {
    longint age;  // cycles counted against B
    string what;
  } wait_t;

  localparam int EgressClasses = 5;
  localparam string EgressName[EgressClasses] = '{"REQ", "WB", "SNP", "RSP", "DAT"};

  longint cycle = 0;
  open_t requests[int];  // by {src, txn}
  wait_t answers[int];  // answers the agents owe the bridge

  // RESULTS
  longint checked;
  longint longest;
  string longest_text = "none";
  longint drained;
  longint drained_longest;  // from the link error to the completion
  longint excluded_hold;
  longint excluded_reset;
  longint violations;
  longint answer_longest;
  longint answers_held;  // owed during a hold or its burst, not checked
  longint egress_longest;

  // credits the fabric holds toward the bridge, and the bridge toward the fabric
  int rsp_credits;
  int dat_credits;
  int egress_held[EgressClasses];
  bit egress_used[EgressClasses];
  int egress_starved[EgressClasses];
  longint holds_at_start[int];
  int events_seen = 0;

  function automatic int key_of(node_t node, logic [7:0] tag);
    return int'(node) * 256 + int'(tag);
  endfunction

  function automatic bit homed_at(line_addr_t line, int home);
    socket_t decoded;
    return tb_decode(line, decoded) && int'(decoded) == home;
  endfunction

  // LOST LINK
  // Requests for lines homed on the lost socket must complete by the drain.
  // At the far end of a replay-limit error the drain waits for the bridge's
  // own replays to run out.
  // Each request may wait behind every other open request of its line.
  function automatic void link_failed(int home, bit far_end);
    longint start;
    longint deadline;
    int on_line[line_addr_t];
    int deepest;
    string where;
    start = cycle + tb_cfg::drain_bound + (far_end ? tb_cfg::detect_bound : 0);
    deepest = 0;
    foreach (requests[k])
      if (homed_at(requests[k].line, home)) begin
        on_line[requests[k].line]++;
        if (on_line[requests[k].line] > deepest) deepest = on_line[requests[k].line];
      end
    foreach (requests[k])
      if (homed_at(requests[k].line, home)) begin
        deadline = start + (on_line[requests[k].line] - 1) * tb_cfg::drain_step;
        if (requests[k].deadline == 0 || requests[k].deadline > deadline) begin
          requests[k].deadline = deadline;
          requests[k].failed = cycle;
        end
      end
    where = far_end ? "at the far end" : "here";
    $display("[%0d] socket %0d: link to socket %0d failed %s, %0d requests open, up to %0d on one line, each must complete within %0d cycles and %0d more per request ahead",
             tb_cfg::now, SOCKET, home, where, requests.size(), deepest, start - cycle, tb_cfg::drain_step);
  endfunction

  // A later request of the line can take its entry ahead of one still
  // queued at the port, so every drained request of the line gets one more step.
  function automatic void arrived_after_failure(line_addr_t line);
    foreach (requests[k])
      if (requests[k].deadline != 0 && requests[k].line == line) requests[k].deadline += tb_cfg::drain_step;
  endfunction

  function automatic void complete(int key, string how);
    longint latency;
    open_t entry;
    entry = requests[key];
    requests.delete(key);
    latency = cycle - entry.start;
    if (entry.excluded || tb_cfg::holds_seen != holds_at_start[key]) begin
      holds_at_start.delete(key);
      excluded_hold++;
      return;
    end
    if (entry.deadline != 0) begin
      holds_at_start.delete(key);
      drained++;
      if (cycle - entry.failed > drained_longest) drained_longest = cycle - entry.failed;
      if (cycle > entry.deadline && !entry.reported) begin
        violations++;
        tb_error($sformatf("socket %0d: %s of line %h from node %0d completed %0d cycles after its link's drain limit",
                           SOCKET, entry.op.name(), entry.line, key / 256, cycle - entry.deadline));
      end
      return;
    end
    holds_at_start.delete(key);
    checked++;
    if (latency > longest) begin
      longest = latency;
      longest_text = $sformatf("%s of line %h from node %0d by %s", entry.op.name(), entry.line, key / 256, how);
    end
    if (latency > tb_cfg::request_bound && !entry.reported) begin
      violations++;
      tb_error($sformatf("socket %0d: %s of line %h from node %0d took %0d cycles, completion bound %0d (%s)", SOCKET,
                         entry.op.name(), entry.line, key / 256, latency, tb_cfg::request_bound, tb_footprint::text()));
    end
  endfunction

  function automatic void sweep();
    foreach (requests[k]) begin
      if (requests[k].excluded || requests[k].reported) continue;
      if (requests[k].deadline != 0 ? cycle > requests[k].deadline : cycle - requests[k].start > tb_cfg::request_bound) begin
        requests[k].reported = 1;
        violations++;
        tb_error($sformatf("socket %0d: %s of line %h from node %0d open for %0d cycles, past its %s", SOCKET,
                           requests[k].op.name(), requests[k].line, k / 256, cycle - requests[k].start,
                           requests[k].deadline != 0 ? "drain limit" : $sformatf("completion bound %0d", tb_cfg::request_bound)));
      end
    end
  endfunction

  // FAIR BACKPRESSURE
  // Counted in cycles in which the fabric held a credit for the answer.
  function automatic void owe(int key, string what);
    wait_t entry;
    if (tb_cfg::bound_hold) begin
      answers_held++;
      return;
    end
    entry.age = 0;
    entry.what = what;
    answers[key] = entry;
  endfunction

  function automatic void answered(int key);
    if (!answers.exists(key)) return;
    if (answers[key].age > answer_longest) answer_longest = answers[key].age;
    answers.delete(key);
  endfunction

  function automatic void age_answers(bit credit);
    int late[$];
    if (tb_cfg::bound_hold) begin
      answers_held += answers.size();
      answers.delete();
    end
    foreach (answers[k]) begin
      if (credit) answers[k].age++;
      if (answers[k].age > tb_cfg::fair) late.push_back(k);
    end
    foreach (late[n]) begin
      tb_error($sformatf("socket %0d: %s not offered within B = %0d cycles", SOCKET, answers[late[n]].what, tb_cfg::fair));
      answers.delete(late[n]);
    end
  endfunction

  function automatic void egress(int c, logic pulse, logic taken);
    egress_held[c] += int'(pulse) - int'(taken);
    if (taken) egress_used[c] = 1;
    if (egress_held[c] == 0 && egress_used[c] && !tb_cfg::bound_hold) begin
      egress_starved[c]++;
      if (egress_starved[c] > egress_longest) egress_longest = egress_starved[c];
      if (egress_starved[c] == tb_cfg::fair + 1)
        tb_error($sformatf("socket %0d: the fabric left the bridge without a %s credit for more than B = %0d cycles", SOCKET,
                           EgressName[c], tb_cfg::fair));
    end else begin
      egress_starved[c] = 0;
    end
  endfunction

  function automatic void forget();
    foreach (requests[k]) excluded_reset++;
    requests.delete();
    answers.delete();
    holds_at_start.delete();
    rsp_credits = 0;
    dat_credits = 0;
    for (int c = 0; c < EgressClasses; c++) begin
      egress_held[c] = 0;
      egress_used[c] = 0;
      egress_starved[c] = 0;
    end
  endfunction

  always @(posedge clk) begin
    fab_req_t req;
    fab_rsp_t rsp;
    fab_dat_t dat;
    fab_snp_t snp;
    int key;
    cycle++;
    if (rst_n !== 1'b1) begin
      forget();
    end else begin
      if (tb_cfg::bound_hold) foreach (requests[k]) requests[k].excluded = 1;

      // requests offered
      if (req_in_valid === 1'b1) begin
        open_t entry;
        req = fab_req_t'(req_in);
        key = key_of(req.src, req.txn);
        if (requests.exists(key))
          tb_error($sformatf("socket %0d: node %0d offered tag %h while a request with that tag was open", SOCKET, req.src,
                             req.txn));
        arrived_after_failure(req.addr);
        entry = '{start: cycle, line: req.addr, op: req.op, beats: 2'b00, deadline: 0, failed: 0,
                  excluded: tb_cfg::bound_hold, reported: 0};
        requests[key] = entry;
        holds_at_start[key] = tb_cfg::holds_seen;
      end

      // completions, and the answers they call for
      if (dat_out_valid === 1'b1) begin
        dat = fab_dat_t'(dat_out);
        key = key_of(dat.dst, dat.tag);
        if (dat.op == FDAT_DATA && requests.exists(key)) begin
          requests[key].beats[dat.beat] = 1'b1;
          if (requests[key].beats == 2'b11) begin
            complete(key, dat.state == GRANT_ERR ? "Data GRANT_ERR" : "Data");
            owe(key_of(dat.dst, dat.home_tag) + 65536, $sformatf("CompAck of node %0d for line %h", dat.dst, dat.addr));
          end
        end
      end
      if (rsp_out_valid === 1'b1) begin
        rsp = fab_rsp_t'(rsp_out);
        key = key_of(rsp.dst, rsp.tag);
        if (rsp.op == FRSP_ERR_COMP && requests.exists(key)) complete(key, "ErrComp");
        if (rsp.op == FRSP_WB_GO) begin
          if (requests.exists(key)) complete(key, "WbGo");
          owe(key + 131072, $sformatf("writeback data of node %0d for line %h", rsp.dst, rsp.addr));
        end
      end
      if (snp_out_valid === 1'b1) begin
        snp = fab_snp_t'(snp_out);
        owe(int'(snp.home_tag) + 196608, $sformatf("combined answer to the bridge's snoop of line %h", snp.addr));
      end
      if (rsp_in_valid === 1'b1) begin
        rsp = fab_rsp_t'(rsp_in);
        if (rsp.op == FRSP_COMP_ACK) answered(key_of(rsp.src, rsp.tag) + 65536);
        else if (rsp.op inside {FRSP_SNP_I, FRSP_SNP_S, FRSP_SNP_POISON}) answered(int'(rsp.tag) + 196608);
      end
      if (dat_in_valid === 1'b1) begin
        dat = fab_dat_t'(dat_in);
        if (dat.op == FDAT_WB_DATA || dat.op == FDAT_WB_CANCEL) answered(key_of(dat.src, dat.tag) + 131072);
        else if (dat.op == FDAT_SNP_DATA) answered(int'(dat.tag) + 196608);
      end

      age_answers(rsp_credits > 0 && dat_credits > 0);
      rsp_credits += int'(rsp_in_credit === 1'b1) - int'(rsp_in_valid === 1'b1);
      dat_credits += int'(dat_in_credit === 1'b1) - int'(dat_in_valid === 1'b1);

      req = fab_req_t'(req_out);
      egress(0, req_out_credit === 1'b1, req_out_valid === 1'b1 && req.op != FREQ_WB);
      egress(1, wb_out_credit === 1'b1, req_out_valid === 1'b1 && req.op == FREQ_WB);
      egress(2, snp_out_credit === 1'b1, snp_out_valid === 1'b1);
      egress(3, rsp_out_credit === 1'b1, rsp_out_valid === 1'b1);
      egress(4, dat_out_credit === 1'b1, dat_out_valid === 1'b1);

      if (cycle % 64 == 0) sweep();
    end
    while (events_seen < tb_cfg::link_events.size()) begin
      if (tb_cfg::link_events[events_seen].socket == SOCKET && rst_n === 1'b1)
        link_failed(tb_cfg::link_events[events_seen].home, tb_cfg::link_events[events_seen].far_end);
      events_seen++;
    end
  end

  function automatic void report();
    $display("completion bound, socket %0d: %0d requests checked, longest %0d cycles (%s), bound %0d cycles (%s)", SOCKET,
             checked, longest, longest_text, tb_cfg::request_bound, tb_footprint::text());
    $display("completion bound, socket %0d: %0d drained at a link error (longest %0d cycles from the error, drain limit %0d and %0d per request ahead), %0d excluded for answers held beyond B, %0d open at a reset, %0d still open",
             SOCKET, drained, drained_longest, tb_cfg::drain_bound, tb_cfg::drain_step, excluded_hold, excluded_reset, requests.size());
    $display("fair backpressure, socket %0d: longest answer %0d cycles, longest egress credit gap %0d cycles, B = %0d, %0d answers owed during a hold not checked",
             SOCKET, answer_longest, egress_longest, tb_cfg::fair, answers_held);
  endfunction
endmodule
