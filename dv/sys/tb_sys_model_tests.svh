// PROTOCOL MODEL COUNTEREXAMPLES
// The sequences of the document Protocol models, section Counterexamples,
// driven through the fabric ports. Socket 0 is the requesting socket R and
// socket 1 the home socket H throughout.

task automatic wait_until_agent_done(input int s, input int a, input string what);
  int waited;
  waited = 0;
  while (agent(s, a).script.size() != 0 || agent(s, a).miss.size() != 0) begin
    @(posedge clk);
    if (++waited > tb_cfg::drain_limit)
      $fatal(1, "[%0d] %s: agent %0d/%0d not done after %0d cycles", tb_cfg::now, what, s, a, waited);
  end
endtask

function automatic int acks_waiting(int s, int first, int count);
  int total;
  total = 0;
  for (int a = first; a < first + count; a++) total += agent(s, a).acks.size();
  return total;
endfunction

task automatic wait_acks_waiting(input int s, input int first, input int count, input int wanted, input string what);
  int waited;
  waited = 0;
  while (acks_waiting(s, first, count) < wanted) begin
    @(posedge clk);
    if (++waited > tb_cfg::drain_limit)
      $fatal(1, "[%0d] %s: %0d of %0d grants arrived after %0d cycles", tb_cfg::now, what,
             acks_waiting(s, first, count), wanted, waited);
  end
endtask

function automatic void hold_acks(int s, int first, int count, bit hold);
  for (int a = first; a < first + count; a++) agent(s, a).hold_acks = hold;
endfunction

// Sticky error bits of both bridges must be clear at the end.
task automatic expect_no_errors();
  logic [31:0] value;
  for (int s = 0; s < SOCKETS; s++) begin
    apb_read(s, 12'h040, value);
    if (value != 0) tb_error($sformatf("socket %0d: ERR_STATUS reads %h, expected no error", s, value));
  end
endtask

// CompAck before the move into the CompAck table. Agents 0 to 7 of R hold
// the CompAcks of ACK_ENTRIES reads, so every CompAck table entry at H is taken. One
// more read must then wait for a free entry, and once an entry frees its
// grant goes out and its CompAck comes back at once over the shortest PHY.
task automatic test_model_compack_before_move();
  localparam int ReadsPerAgent = ACK_ENTRIES / 8;
  line_addr_t line;
  int next;
  tb_cfg::ack_delay_min = 0;
  tb_cfg::ack_delay_max = 0;
  next = 0;
  hold_acks(0, 0, 8, 1);
  for (int a = 0; a < 8; a++) begin
    agent(0, a).capacity = 8;
    for (int k = 0; k < ReadsPerAgent; k++) script(0, a, 0, home_line(1, 20000 + next++));
  end
  wait_acks_waiting(0, 0, 8, ACK_ENTRIES, "CompAck table fill");

  for (int round = 0; round < 16; round++) begin
    line = home_line(1, 20000 + next++);
    script(0, 8 + round % 8, 0, line);
    repeat (300) @(posedge clk);
    if (agent(0, 8 + round % 8).miss.size() == 0)
      tb_error($sformatf("round %0d: read of line %h completed while %0d CompAcks were held", round, line,
                         acks_waiting(0, 0, 8)));

    // free one agent's entries, then take them again
    agent(0, round % 8).hold_acks = 0;
    wait_until_agent_done(0, 8 + round % 8, "read after the CompAck table freed");
    while (agent(0, round % 8).acks.size() != 0) @(posedge clk);
    agent(0, round % 8).hold_acks = 1;
    for (int k = 0; k < ReadsPerAgent; k++) script(0, round % 8, 0, home_line(1, 20000 + next++));
    wait_acks_waiting(0, 0, 8, ACK_ENTRIES, "CompAck table refill");
  end
  hold_acks(0, 0, 8, 0);
  run_script("release of the held CompAcks");
  expect_no_errors();
endtask

// A remote snoop that misses a writeback still in the request queue. X holds
// A in M with its WbReq queued behind a full outbound tracker. The snoop for
// the home socket's RdOwn reaches the other agents of R, and X's answer is
// held until X has received WbGo and sent WbData, so X answers from I. The
// home requester must still read X's data.
task automatic test_model_snoop_misses_queued_wb();
  line_addr_t line;
  longint requests_before;
  int next;
  int waited;
  line = home_line(1, 21000);

  // 64 held grants keep 64 home transactions open, and the home's own
  // RdOwn must still start
  fabric[1].home.max_active = 128;
  script(0, 0, 1, line);
  run_script("X takes the line in M");

  // fill the outbound tracker with 64 reads whose CompAcks are held
  requests_before = u_mon01.sent_vc[VC_REQ];
  next = 0;
  hold_acks(0, 1, 15, 1);
  for (int a = 1; a < REQUESTERS; a++) begin
    agent(0, a).capacity = 8;
    agent(0, a).max_out = 8;
    for (int k = 0; k < (a <= 4 ? 5 : 4); k++) script(0, a, 0, home_line(1, 21100 + next++));
  end
  while (u_mon01.sent_vc[VC_REQ] - requests_before < OUT_ENTRIES) @(posedge clk);
  repeat (50) @(posedge clk);

  agent(0, 0).hold_snoops = 1;
  agent(0, 0).start_writeback(line);
  repeat (50) @(posedge clk);
  script(1, 0, 1, line);
  waited = 0;
  while (agent(0, 0).snoops.size() == 0 && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  if (agent(0, 0).snoops.size() == 0 || !agent(0, 0).wb.exists(line) || agent(0, 0).wb[line].go)
    tb_error("the remote snoop did not reach X ahead of its WbGo");

  // a few outbound entries free and the writeback takes one
  for (int a = 1; a < REQUESTERS; a++)
    if (agent(0, a).acks.size() != 0) begin
      agent(0, a).hold_acks = 0;
      break;
    end
  while (agent(0, 0).wb.exists(line)) @(posedge clk);
  repeat (20) @(posedge clk);
  agent(0, 0).hold_snoops = 0;
  hold_acks(0, 1, 15, 0);
  run_script("home RdOwn after the crossing writeback");
  expect_state(0, 0, line, ST_I);
  expect_state(1, 0, line, ST_M);
  expect_no_errors();
endtask

// A foreign snoop's filter write must not undo R's later CompAck write. R
// owns A, the home socket takes A with RdOwn, and R asks for A again at a
// swept offset while other reads of R keep the filter busy. A second RdOwn
// at the home must then snoop R again.
task automatic test_model_xsnp_write_after_answer();
  line_addr_t line;
  line_addr_t pool[$];
  for (int k = 0; k < 512; k++) pool.push_back(home_line(1, 22500 + k));
  random_traffic(0, 8, 8, pool, 400, 0, -1);
  for (int offset = 0; offset < 64; offset += 2) begin
    line = home_line(1, 22000 + offset);
    script(0, 0, 1, line);
    wait_until_agent_done(0, 0, "R owner");
    script(1, 0, 1, line);
    repeat (offset) @(posedge clk);
    script(0, 1, 1, line);
    wait_until_agent_done(1, 0, "home RdOwn");
    wait_until_agent_done(0, 1, "second remote RdOwn");
    script(1, 1, 1, line);
    wait_until_agent_done(1, 1, "second home RdOwn");
    expect_state(0, 1, line, ST_I);
    expect_state(1, 1, line, ST_M);
  end
  stop_traffic();
  wait_idle(tb_cfg::drain_limit, "background reads");
  expect_no_errors();
endtask

// Fill filter set 17 at H with 16 lines held by R, the first one (A, in the
// lowest way) by X. The self-snoop of Y's read of A is held in H's fabric
// after the home agent has locked A, while Z's read of B in the same set
// takes a way. The victim is A's way, so A is back-invalidated while Y's
// inbound entry is active and before its lookup. With dirty set X holds A in
// M, so the eviction must write A back while the home agent holds A for Y.
task automatic victim_before_lookup(input bit dirty);
  line_addr_t line_a;
  line_addr_t line_b;
  longint snoops_before;
  int waited;
  line_a = set_line(1, 17, 0);
  line_b = set_line(1, 17, 16);
  script(0, 0, dirty, line_a);
  run_script("A at X");
  for (int k = 1; k < FILTER_WAYS; k++) script(0, 2 + k % 13, 0, set_line(1, 17, k));
  run_script("set full");
  repeat (200) @(posedge clk);

  fabric[1].snoop_held[line_a] = 1;
  script(0, 1, 0, line_a);
  waited = 0;
  while (!fabric[1].home.lock.exists(line_a) || fabric[1].next_snoop_of(line_a) < 0) begin
    @(posedge clk);
    if (++waited > 10000) $fatal(1, "self-snoop of A never reached H's fabric");
  end
  snoops_before = fabric[0].bridge_snoops_of(line_a);
  script(0, 15, 0, line_b);
  wait_until_agent_done(0, 15, "read of B");
  repeat (200) @(posedge clk);
  if (fabric[0].bridge_snoops_of(line_a) == snoops_before) tb_error("the read of B did not evict A before A's self-snoop, sequence not reached");
  fabric[1].snoop_held.delete(line_a);
  run_script("read of A after its eviction");
  if (agent(0, 1).state_of(line_a) == ST_I) tb_error("Y does not hold A after its read");
  expect_no_errors();
endtask

task automatic test_model_victim_before_lookup();
  victim_before_lookup(0);
endtask

task automatic test_model_self_snoop_own_eviction();
  victim_before_lookup(1);
endtask

function automatic longint misses_done_of(int s, int first, int count);
  longint total;
  total = 0;
  for (int a = first; a < first + count; a++) total += agent(s, a).misses_done;
  return total;
endfunction

function automatic bit wb_waiting_at_home(line_addr_t line);
  foreach (fabric[1].home.waiting[k])
    if (fabric[1].home.waiting[k].from_bridge && fabric[1].home.waiting[k].req.op == FREQ_WB &&
        fabric[1].home.waiting[k].req.addr == line)
      return 1'b1;
  return 1'b0;
endfunction

task automatic wait_agent_bounded(input int s, input int a, input int limit, input string what, output bit done);
  int waited;
  waited = 0;
  done = 1'b1;
  while (agent(s, a).script.size() != 0 || agent(s, a).miss.size() != 0) begin
    @(posedge clk);
    if (++waited > limit) begin
      tb_error($sformatf("%s: agent %0d/%0d not done after %0d cycles, sequence not reached", what, s, a, limit));
      done = 1'b0;
      return;
    end
  end
endtask

// Every eviction entry busy while the owed WbCancels wait behind proxy reads.
// H's fabric stops returning WB credits, so the four WbReqs of the A lines
// take every WB credit. Each read of A_j by Y_j has its self-snoop held at H
// after the home agent has locked A_j, and the read of B_j evicts A_j from
// way 0 of set 40 + j, so the eviction's WbReq waits at the home agent behind
// Y_j. Reads of new lines in set 60, which holds only dirty lines, then take
// the other eviction entries with writebacks that wait for a credit, and the
// last of them find no free entry. Released one by one, each self-snoop takes
// its line's data and frees the entry, which then owes the WbCancel. Until the
// home agent has taken that cancel the entry may go only to Y_j's own lookup,
// so no read of set 60 may complete in the meantime. A read of set 60 that
// took the entry would hold its dirty victim until the cancel, and the
// cancel waits behind Y_j, whose lookup would then find no entry.
task automatic test_model_owed_cancel_held();
  localparam int FillSet = 60;
  localparam int WaitingReads = 8;
  localparam int QuietCycles = 1000;
  int owed;
  int waited;
  int waiting;
  int quiet;
  bit done;
  longint fill_done;
  longint cancels_before;
  line_addr_t line_a[$];
  owed = tb_cfg::credits_wb;
  if (owed > 4) $fatal(1, "the test has four agents for the owed cancels, the fabric grants %0d WB credits", owed);
  fabric[1].home.max_active = 128;
  for (int a = 0; a < REQUESTERS; a++) agent(0, a).capacity = 40;

  // A_j in M in way 0 of set 40 + j, clean lines in the other ways
  for (int j = 0; j < owed; j++) begin
    line_a.push_back(set_line(1, 40 + j, 0));
    script(0, j, 1, line_a[j]);
  end
  run_script("A lines in M");
  for (int j = 0; j < owed; j++)
    for (int k = 1; k < FILTER_WAYS; k++) script(0, 8 + (j * FILTER_WAYS + k) % 8, 0, set_line(1, 40 + j, k));
  for (int k = 0; k < FILTER_WAYS; k++) script(0, k % 4, 1, set_line(1, FillSet, k));
  run_script("sets full");
  repeat (200) @(posedge clk);

  // WB credits kept by the bridge from here on
  fabric[1].egress_hold[CLASS_WB] = 1;
  repeat (20) @(posedge clk);
  if (fabric[1].egress_held[CLASS_WB] != owed) begin
    tb_error($sformatf("H's bridge holds %0d WB credits, expected %0d, sequence not reached",
                       fabric[1].egress_held[CLASS_WB], owed));
    fabric[1].egress_hold[CLASS_WB] = 0;
    return;
  end

  // evictions of A_j whose WbReqs wait behind Y_j
  for (int j = 0; j < owed; j++) begin
    fabric[1].snoop_held[line_a[j]] = 1;
    script(0, 4 + j, 0, line_a[j]);
    waited = 0;
    while (!fabric[1].home.lock.exists(line_a[j]) || fabric[1].next_snoop_of(line_a[j]) < 0) begin
      @(posedge clk);
      if (++waited > 10000) $fatal(1, "self-snoop of A_%0d never reached H's fabric", j);
    end
    script(0, 12 + j, 0, set_line(1, 40 + j, FILTER_WAYS));
    wait_agent_bounded(0, 12 + j, 20000, "read of B", done);
    if (!done) return;
    repeat (200) @(posedge clk);
    if (!wb_waiting_at_home(line_a[j])) begin
      tb_error($sformatf("no WbReq of line %h waits at the home agent, sequence not reached", line_a[j]));
      return;
    end
  end

  // dirty evictions waiting for a WB credit, then reads waiting for an entry
  for (int k = 0; k < EVICT_ENTRIES - owed + WaitingReads; k++) begin
    script(0, 8 + k % 8, 1, set_line(1, FillSet, FILTER_WAYS + k));
    waited = 0;
    while (agent(0, 8 + k % 8).script.size() != 0 || agent(0, 8 + k % 8).miss.size() != 0) begin
      @(posedge clk);
      if (++waited > 2000) break;
    end
  end
  repeat (2000) @(posedge clk);
  waiting = 0;
  for (int a = 8; a < REQUESTERS; a++) waiting += agent(0, a).miss.size() + agent(0, a).script.size();
  if (waiting <= owed) begin
    tb_error($sformatf("only %0d reads of set %0d wait, so an eviction entry was still free, sequence not reached",
                       waiting, FillSet));
    fabric[1].egress_hold[CLASS_WB] = 0;
    foreach (line_a[j]) fabric[1].snoop_held.delete(line_a[j]);
    return;
  end

  $display("model_owed_cancel_held: %0d reads of set %0d wait for an eviction entry", waiting, FillSet);

  // Each cancel frees one entry for a read of set 60, whose dirty victim then
  // waits for a credit. Once those reads are done, Y_j is released, and no
  // read of set 60 may complete before the home agent has taken A_j's cancel.
  cancels_before = fabric[1].home.cancels;
  for (int j = 0; j < owed; j++) begin
    quiet = 0;
    fill_done = misses_done_of(0, 8, 8);
    while (quiet < QuietCycles) begin
      @(posedge clk);
      quiet++;
      if (misses_done_of(0, 8, 8) != fill_done) begin
        fill_done = misses_done_of(0, 8, 8);
        quiet = 0;
      end
    end
    fabric[1].snoop_held.delete(line_a[j]);
    waited = 0;
    while (fabric[1].home.cancels - cancels_before <= j) begin
      @(posedge clk);
      if (++waited > tb_cfg::drain_limit) $fatal(1, "A_%0d's WbCancel not taken after %0d cycles", j, waited);
      if (misses_done_of(0, 8, 8) != fill_done) begin
        tb_error($sformatf("a read of set %0d completed before the home agent took A_%0d's WbCancel, so it took the entry that owes it",
                           FillSet, j));
        fill_done = misses_done_of(0, 8, 8);
      end
    end
    if (agent(0, 4 + j).miss.size() != 0) tb_error($sformatf("A_%0d's WbCancel taken before Y_%0d's read completed", j, j));
  end
  fabric[1].egress_hold[CLASS_WB] = 0;
  run_script("reads after the owed cancels");
  for (int j = 0; j < owed; j++)
    if (agent(0, 4 + j).state_of(line_a[j]) == ST_I) tb_error($sformatf("Y_%0d does not hold line %h after its read", j, line_a[j]));
  if (fabric[1].home.cancels - cancels_before != owed)
    tb_error($sformatf("the home agent took %0d WbCancels, expected %0d", fabric[1].home.cancels - cancels_before, owed));
  expect_no_errors();
endtask
