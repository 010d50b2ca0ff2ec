// LINK FALL UNDER THREE HOLDERS
// Round r runs at home r and loses one of its three remote sockets. The home's
// directions to the two live holders get the longest PHY latency and those to
// the lost socket the shortest, and the live holders also keep their snoop
// answers until well after the fall. Every round ends with a platform reset.
localparam int FallHold = 200;  // cycles from the fall to the live answers

function automatic void fall_latencies(int home, int lost);
  int peer;
  for (int s = 0; s < SOCKETS; s++)
    for (int l = 0; l < LINKS; l++) begin
      peer = peer_of(s, l);
      if (s == lost && peer == home || s == home && peer == lost) phy_latency_set[s][l] = 2;
      else if (s == home || peer == home) phy_latency_set[s][l] = PHY_LATENCY_MAX;
      else phy_latency_set[s][l] = tb_phy_cfg::latency;
    end
endfunction

function automatic void hold_socket_snoops(int s, bit hold);
  for (int a = 0; a < REQUESTERS; a++) agent(s, a).hold_snoops = hold;
endfunction

// Waits until bridge s has snooped the line count times, else fails the test.
task automatic wait_bridge_snoops(input int s, input line_addr_t line, input int count, input string what);
  int waited;
  waited = 0;
  while (bridge_snoops(s, line) < count) begin
    @(negedge clk);
    if (++waited > 20000) $fatal(1, "[%0d] %s: socket %0d never received the snoop of line %h, precondition not reached",
                                 tb_cfg::now, what, s, line);
  end
endtask

task automatic drop_link(input int a, input int b);
  @(negedge clk);
  link_up[a][link_to(a, b)] = 1'b0;
  link_up[b][link_to(b, a)] = 1'b0;
  fall_cycle[a][link_to(a, b)] = tb_cfg::now;
  fall_cycle[b][link_to(b, a)] = tb_cfg::now;
  ref_model.lose_link(a, b);
  $display("[%0d] link %0d-%0d falls", tb_cfg::now, a, b);
endtask

// Both ends must report the fall as fatal on exactly that link.
task automatic expect_fatal_link(input int a, input int b);
  logic [31:0] status;
  logic [31:0] errors;
  int s;
  int peer;
  for (int k = 0; k < 2; k++) begin
    s = k == 0 ? a : b;
    peer = k == 0 ? b : a;
    apb_read(s, 12'h010, status);
    apb_read(s, 12'h040, errors);
    if (status[10:8] !== 3'(1 << link_to(s, peer)) || errors[ERR_LINK_DOWN] !== 1'b1)
      tb_error($sformatf("socket %0d: STATUS %h ERR_STATUS %h after link %0d-%0d fell, expected link %0d fatal and ERR_LINK_DOWN",
                         s, status, errors, a, b, link_to(s, peer)));
  end
endtask

// The live holders' answers, which were held, must leave their sockets only
// after the fall. Returns the cycle the last one left.
task automatic live_answers(input int home, input int live[2], input tag_t tag, input longint start,
                            input longint fall, input string what, output longint last);
  int k;
  int waited;
  last = -1;
  foreach (live[n]) begin
    waited = 0;
    do begin
      k = find_response_to(live[n], home, tag, start);
      if (k < 0) @(negedge clk);
      if (++waited > 20000) $fatal(1, "[%0d] %s: socket %0d never answered tag %h", tb_cfg::now, what, live[n], tag);
    end while (k < 0);
    $display("%s: socket %0d answered tag %h with op %0d at cycle %0d, %0d cycles after the fall", what, live[n], tag,
             header_log[k].header.op, header_log[k].cycle, header_log[k].cycle - fall);
    if (header_log[k].cycle < fall + FallHold / 2)
      tb_error($sformatf("%s: socket %0d answered %0d cycles after the fall, the answer is not late, precondition not reached",
                         what, live[n], header_log[k].cycle - fall));
    if (header_log[k].cycle > last) last = header_log[k].cycle;
  end
endtask

function automatic void live_sockets(int home, int lost, output int live[2]);
  int n;
  n = 0;
  for (int r = 1; r < SOCKETS; r++) if (remote(home, r) != lost) live[n++] = remote(home, r);
endfunction

function automatic void fall_round_start(int home, int lost);
  $display("round at home %0d, socket %0d lost", home, lost);
  tb_footprint::start(SOCKETS, PHY_LATENCY_MAX, 0);
  header_log.delete();
  header_log_on = 1;
endfunction

task automatic fall_round_end();
  for (int s = 0; s < SOCKETS; s++) for (int l = 0; l < LINKS; l++) fall_cycle[s][l] = -1;
  for (int s = 0; s < SOCKETS; s++) hold_socket_snoops(s, 0);
  header_log_on = 0;
  header_log.delete();
  watch_answer(0, '1);
  tb_cfg::errors_allowed = 0;
  tb_cfg::poison_allowed = 0;
endtask

// FOREIGN SNOOP
// A local RdOwn at the home snoops a line that three remote sockets share.
// Once all three hold the snoop, the link to one of them falls. The foreign
// snoop entry must count the lost socket as answered, still wait for the two
// live answers, and then answer the home agent FRSP_SNP_POISON, so the local
// RdOwn ends with Data GRANT_ERR. Right after the fall every home agent
// requests one of XSNP_ENTRIES lines that a live socket holds in M, so that
// every foreign snoop entry, the first one included, is taken again if it is
// free. The live answers are released only then, and each of these RdOwns
// must read the live socket's data.
task automatic xsnp_fall_round(input int home, input int lost, input int round);
  line_addr_t line;
  line_addr_t owned[XSNP_ENTRIES];
  int live[2];
  int earlier[SOCKETS];
  int k;
  int reused;
  int arrived;
  tag_t first_tag;
  longint start;
  longint fall;
  longint last_answer;
  longint errors_before;
  longint done_before[XSNP_ENTRIES];
  longint poisoned_before;
  string what;

  what = $sformatf("xsnp_three_holders_fall round %0d", round);
  live_sockets(home, lost, live);
  fall_round_start(home, lost);
  line = home_line(home, 16000 + round);
  make_remote_sharers(home, 0, line);
  for (int n = 0; n < XSNP_ENTRIES; n++) begin
    owned[n] = home_line(home, 16100 + 32 * round + n);
    script(live[0], n, 1, owned[n]);
  end
  run_script("live owner of the lines snooped after the fall");
  for (int n = 0; n < XSNP_ENTRIES; n++) expect_socket(live[0], owned[n], ST_M);

  // snoops of the line held at all three holders
  for (int r = 1; r < SOCKETS; r++) hold_socket_snoops(remote(home, r), 1);
  save_snoops(earlier, line);
  watch_answer(home, line);
  tb_cfg::errors_allowed = 1;
  tb_cfg::poison_allowed = 1;
  errors_before = agent(home, 0).error_done;
  poisoned_before = fabric[home].home.poisoned;
  start = tb_cfg::now;
  script(home, 0, 1, line);
  for (int r = 1; r < SOCKETS; r++) wait_bridge_snoops(remote(home, r), line, earlier[remote(home, r)] + 1, what);
  k = find_header(home, lost, VC_SNP, line, start);
  if (k < 0) $fatal(1, "%s: no LSNP of line %h to socket %0d was logged", what, line, lost);
  first_tag = header_log[k].header.src_tag;
  for (int r = 1; r < SOCKETS; r++) begin
    k = find_header(home, remote(home, r), VC_SNP, line, start);
    if (k < 0 || header_log[k].header.op != LSNP_INV || header_log[k].header.src_tag != first_tag)
      tb_error($sformatf("%s: socket %0d got no LSNP_INV of line %h from tag %h", what, remote(home, r), line, first_tag));
    if (find_response_to(remote(home, r), home, first_tag, start) >= 0)
      tb_error($sformatf("%s: socket %0d answered before the fall, precondition not reached", what, remote(home, r)));
  end
  if (watch_cycle >= 0) tb_error($sformatf("%s: the home agent was answered before the fall, precondition not reached", what));

  // the fall, then the snoops of the owned lines, then the live answers
  drop_link(home, lost);
  fall = tb_cfg::now;
  hold_socket_snoops(lost, 0);
  for (int n = 0; n < XSNP_ENTRIES; n++) begin
    done_before[n] = agent(home, n).misses_done;
    script(home, n, 1, owned[n]);
  end
  while (tb_cfg::now < fall + FallHold) @(negedge clk);
  reused = 0;
  arrived = 0;
  for (int n = 0; n < XSNP_ENTRIES; n++) begin
    k = find_header(home, live[0], VC_SNP, owned[n], fall);
    if (k >= 0 && header_log[k].header.src_tag == first_tag) reused++;
    if (bridge_snoops(live[0], owned[n]) != 0) arrived++;
  end
  $display("%s: first snoop from tag %h, %0d snoops reached socket %0d before the live answers, %0d of them from that tag",
           what, first_tag, arrived, live[0], reused);
  hold_socket_snoops(live[0], 0);
  hold_socket_snoops(live[1], 0);
  live_answers(home, live, first_tag, start, fall, what, last_answer);
  run_script("snoops after the fall");

  // answer to the home agent
  if (watch_cycle < 0) tb_error($sformatf("%s: the home agent got no answer for line %h", what, line));
  else if (watch_kind != "FRSP_SNP_POISON")
    tb_error($sformatf("%s: the home agent got %s for line %h, expected FRSP_SNP_POISON", what, watch_kind, line));
  if (watch_cycle >= 0 && watch_cycle <= last_answer)
    tb_error($sformatf("%s: the home agent was answered at cycle %0d, %0d cycles after the fall, before the last live answer left its socket at %0d",
                       what, watch_cycle, watch_cycle - fall, last_answer));
  if (watch_answers > 1) tb_error($sformatf("%s: %0d answers for one snoop of line %h", what, watch_answers, line));
  if (agent(home, 0).error_done != errors_before + 1)
    tb_error($sformatf("%s: the local RdOwn of line %h did not end with an error", what, line));
  if (fabric[home].home.poisoned != poisoned_before + 1)
    tb_error($sformatf("%s: %0d poisoned snoop answers at home %0d, expected one", what,
                       fabric[home].home.poisoned - poisoned_before, home));
  foreach (live[n]) expect_socket(live[n], line, ST_I);

  // the snoops after the fall
  for (int n = 0; n < XSNP_ENTRIES; n++) begin
    if (agent(home, n).misses_done != done_before[n] + 1)
      tb_error($sformatf("%s: the local RdOwn of line %h after the fall did not complete without error", what, owned[n]));
    expect_state(home, n, owned[n], ST_M);
    expect_socket(live[0], owned[n], ST_I);
  end
  expect_fatal_link(home, lost);
  fall_round_end();
endtask

task automatic test_xsnp_three_holders_fall();
  for (int round = 0; round < SOCKETS; round++) begin
    fall_latencies(round, remote(round, 1 + round % 3));
    do_reset(1, 20);
    bring_up();
    xsnp_fall_round(round, remote(round, 1 + round % 3), round);
  end
  for (int s = 0; s < SOCKETS; s++) for (int l = 0; l < LINKS; l++) phy_latency_set[s][l] = tb_phy_cfg::latency;
  do_reset(1, 20);
  bring_up();
  quiet_traffic_after_falls();
endtask

// BACK-INVALIDATION
// Set A at the home is full, its lowest way holding V, which three remote
// sockets share. A remote read of a new line of set A evicts V, and once all
// three holders have the back-invalidation the link to one of them falls.
// The eviction entry must count the lost socket as answered and wait for the
// two live answers. Right after the fall a read of a new line of set B
// evicts W, which a live socket holds in M, and W's data must reach memory.
task automatic bi_fall_round(input int home, input int lost, input int round);
  line_addr_t victim;
  line_addr_t fresh;
  line_addr_t second;
  line_addr_t second_fresh;
  int live[2];
  int set_a;
  int set_b;
  int earlier[SOCKETS];
  int k;
  tag_t first_tag;
  tag_t second_tag;
  longint start;
  longint fall;
  longint last_answer;
  int victim_requests;
  int second_requests;
  string what;

  what = $sformatf("bi_three_holders_fall round %0d", round);
  live_sockets(home, lost, live);
  fall_round_start(home, lost);
  set_a = 100 + round;
  set_b = 200 + round;
  victim = set_line(home, set_a, 0);
  fresh = set_line(home, set_a, FILTER_WAYS);
  second = set_line(home, set_b, 0);
  second_fresh = set_line(home, set_b, FILTER_WAYS);

  // both sets full, V shared by three sockets and W owned by a live one
  make_remote_sharers(home, 0, victim);
  script(live[0], 0, 1, second);
  run_script("live owner of W");
  for (int n = 1; n < FILTER_WAYS; n++) begin
    script(live[n%2], n, 0, set_line(home, set_a, n));
    script(live[1-n%2], n, 0, set_line(home, set_b, n));
  end
  run_script("fill both sets");
  repeat (200) @(posedge clk);
  expect_socket(live[0], second, ST_M);
  for (int r = 1; r < SOCKETS; r++) expect_socket(remote(home, r), victim, ST_S);

  // back-invalidations of V held at all three holders
  for (int r = 1; r < SOCKETS; r++) hold_socket_snoops(remote(home, r), 1);
  save_snoops(earlier, victim);
  victim_requests = home_requests_of(home, victim);
  second_requests = home_requests_of(home, second);
  start = tb_cfg::now;
  script(live[1], 0, 0, fresh);
  for (int r = 1; r < SOCKETS; r++) wait_bridge_snoops(remote(home, r), victim, earlier[remote(home, r)] + 1, what);
  k = find_header(home, lost, VC_SNP, victim, start);
  if (k < 0) $fatal(1, "%s: no back-invalidation of line %h to socket %0d was logged", what, victim, lost);
  first_tag = header_log[k].header.src_tag;
  if (first_tag.space != TAG_EVICT) tb_error($sformatf("%s: the snoop of V came from tag %h, not an eviction entry", what, first_tag));
  for (int r = 1; r < SOCKETS; r++) begin
    k = find_header(home, remote(home, r), VC_SNP, victim, start);
    if (k < 0 || header_log[k].header.op != LSNP_INV || header_log[k].header.src_tag != first_tag)
      tb_error($sformatf("%s: socket %0d got no back-invalidation of line %h from tag %h", what, remote(home, r), victim,
                         first_tag));
    if (find_response_to(remote(home, r), home, first_tag, start) >= 0)
      tb_error($sformatf("%s: socket %0d answered before the fall, precondition not reached", what, remote(home, r)));
  end

  // the fall, then the second eviction, then the live answers
  drop_link(home, lost);
  fall = tb_cfg::now;
  hold_socket_snoops(lost, 0);
  script(live[1], 1, 0, second_fresh);
  wait_bridge_snoops(live[0], second, bridge_snoops(live[0], second) + 1, what);
  k = find_header(home, live[0], VC_SNP, second, fall);
  if (k < 0) $fatal(1, "%s: no back-invalidation of line %h to socket %0d was logged", what, second, live[0]);
  second_tag = header_log[k].header.src_tag;
  $display("%s: first eviction from tag %h, second from tag %h sent %0d cycles after the fall", what, first_tag,
           second_tag, header_log[k].cycle - fall);
  while (tb_cfg::now < fall + FallHold) @(negedge clk);
  hold_socket_snoops(live[0], 0);
  hold_socket_snoops(live[1], 0);
  live_answers(home, live, first_tag, start, fall, what, last_answer);
  run_script("evictions after the fall");

  // The fabric goes idle while W's dirty answer is still on the link, so the
  // checks wait for the writeback that the eviction then sends.
  for (int c = 0; c < 2000 && home_requests_of(home, second) == second_requests; c++) @(posedge clk);
  run_script("writeback of W");

  // V leaves without a writeback, W's data reaches memory
  if (home_requests_of(home, victim) != victim_requests)
    tb_error($sformatf("%s: the eviction of clean line %h sent a request to the home agent", what, victim));
  if (home_requests_of(home, second) != second_requests + 1)
    tb_error($sformatf("%s: the eviction of line %h owned by socket %0d made %0d writebacks, expected one", what, second,
                       live[0], home_requests_of(home, second) - second_requests));
  foreach (live[n]) expect_socket(live[n], victim, ST_I);
  expect_socket(live[0], second, ST_I);
  script(home, 2, 0, second);
  run_script("local read of W");
  expect_state(home, 2, second, ST_E);
  expect_fatal_link(home, lost);
  fall_round_end();
endtask

task automatic test_bi_three_holders_fall();
  for (int round = 0; round < SOCKETS; round++) begin
    fall_latencies(round, remote(round, 1 + round % 3));
    do_reset(1, 20);
    bring_up();
    bi_fall_round(round, remote(round, 1 + round % 3), round);
  end
  for (int s = 0; s < SOCKETS; s++) for (int l = 0; l < LINKS; l++) phy_latency_set[s][l] = tb_phy_cfg::latency;
  do_reset(1, 20);
  bring_up();
  quiet_traffic_after_falls();
endtask

// After the last platform reset every link is up again and carries traffic.
task automatic quiet_traffic_after_falls();
  line_addr_t pool[$];
  mix_pool(pool, 8, 4);
  for (int s = 0; s < SOCKETS; s++) random_traffic(s, 0, REQUESTERS, pool, 50, 300, 20);
  wait_idle(tb_cfg::drain_limit, "traffic after the last reset");
endtask
