// RACES
// Snoop answers, CompAcks and writeback data leave the agents after a fixed
// delay here, so two requests issued together stay together.
function automatic void fixed_agent_delays();
  tb_cfg::snoop_delay_max = 0;
  tb_cfg::ack_delay_min = 2;
  tb_cfg::ack_delay_max = 2;
  tb_cfg::wb_delay_max = 0;
endfunction

function automatic void random_agent_delays();
  tb_cfg::snoop_delay_max = 3;
  tb_cfg::ack_delay_min = 0;
  tb_cfg::ack_delay_max = 3;
  tb_cfg::wb_delay_max = 3;
endfunction

function automatic int home_requests_of(int home, line_addr_t line);
  return fabric[home].home.bridge_requests_of.exists(line) ? fabric[home].home.bridge_requests_of[line] : 0;
endfunction

// Two remote sockets request one line in the same cycle. The home serves
// them one after the other, so each sends exactly one REQ header for the line
// over its link, no error comes back, and the home agent sees two proxy reads.
task automatic test_same_cycle_remote();
  line_addr_t line;
  int first;
  int second;
  int round;
  int link_first;
  int link_second;
  fixed_agent_delays();
  round = 0;
  for (int home = 0; home < SOCKETS; home++)
    for (int pair = 0; pair < 3; pair++)
      for (int kind = 0; kind < 4; kind++) begin
        first = (home + 1 + pair) % SOCKETS;
        second = (home + 1 + (pair + 1) % 3) % SOCKETS;
        line = home_line(home, 3000 + round);
        round++;
        probe_line[0] = line;
        link_first = link_to(first, home);
        link_second = link_to(second, home);
        script(first, pair, kind[0], line);
        script(second, pair, kind[1], line);
        run_script("requests of one line from two sockets in one cycle");
        @(negedge clk);
        if (probe_requests[first][link_first][0] != 1 || probe_requests[second][link_second][0] != 1)
          tb_error($sformatf("line %h: sockets %0d and %0d sent %0d and %0d REQ headers, expected one each", line, first,
                             second, probe_requests[first][link_first][0], probe_requests[second][link_second][0]));
        if (home_requests_of(home, line) != 2)
          tb_error($sformatf("line %h: home agent %0d got %0d proxy requests, expected 2", line, home,
                             home_requests_of(home, line)));
        if (agent(first, pair).error_done + agent(second, pair).error_done != 0)
          tb_error($sformatf("line %h: a request completed with an error", line));
        if (kind == 0) begin
          expect_socket(first, line, ST_S);
          expect_socket(second, line, ST_S);
        end
        if (kind == 3 && !(ref_model.socket_state(line, first) == ST_M ^ ref_model.socket_state(line, second) == ST_M))
          tb_error($sformatf("line %h: two RdOwn did not leave exactly one socket in M", line));
      end
  probe_line[0] = '1;
  random_agent_delays();
endtask

// The set of a line V that three remote sockets share is filled, and a new
// line of the set is read while another read of V is issued some cycles
// before or after. The new line's lookup picks V's way, the lowest unpinned
// one, unless the read of V pinned it first.
task automatic test_bi_race_read();
  line_addr_t victim;
  line_addr_t fresh;
  int home;
  int set;
  int offset;
  int racer;
  int hits;
  int earlier;
  int count;
  hits = 0;
  for (int round = 0; round < 12; round++) begin
    home = round % SOCKETS;
    set = 16 + round;
    victim = set_line(home, set, 0);
    fresh = set_line(home, set, FILTER_WAYS);
    make_remote_sharers(home, 0, victim);
    for (int k = 1; k < FILTER_WAYS; k++) script(remote(home, 1 + k % 3), k, 0, set_line(home, set, k));
    run_script("fill the set");
    probe_line[0] = victim;
    @(negedge clk);
    earlier = 0;
    for (int r = 1; r < SOCKETS; r++) earlier += probe_back_invalidations[home][link_to(home, remote(home, r))][0];
    offset = 4 * round - 8;
    racer = round % 3;
    fork
      begin
        if (offset < 0) repeat (-offset) @(posedge clk);
        script(remote(home, 1), 0, 0, fresh);
      end
      begin
        if (offset > 0) repeat (offset) @(posedge clk);
        case (racer)
          0: script(remote(home, 2), 1, 0, victim);
          1: script(remote(home, 3), 1, 1, victim);
          default: script(home, 1, 1, victim);
        endcase
      end
    join
    run_script("new line against a read of the victim");
    @(negedge clk);
    count = -earlier;
    for (int r = 1; r < SOCKETS; r++) count += probe_back_invalidations[home][link_to(home, remote(home, r))][0];
    if (count != 0) hits++;
    $display("bi_race_read: round %0d, home %0d, read %0d cycles after the new line, %0d back-invalidations of the victim",
             round, home, offset, count);
  end
  probe_line[0] = '1;
  if (hits == 0) tb_error("bi_race_read: no round evicted the victim line");
endtask

// A remote owner writes back while a third socket's read of the line makes
// the home snoop the owner. The offset of the read from the eviction sweeps
// the snoop across the writeback.
task automatic test_wb_cross_snoop();
  line_addr_t line;
  line_addr_t other;
  int home;
  int writer;
  int reader;
  int offset;

  // Agent 0 of every socket keeps one line, so each new line evicts the last.
  for (int s = 0; s < SOCKETS; s++) agent(s, 0).capacity = 1;
  for (int round = 0; round < 24; round++) begin
    home = round % SOCKETS;
    writer = remote(home, 1 + round % 3);
    reader = remote(home, 1 + (round + 1) % 3);
    line = home_line(home, 5000 + round);
    other = home_line(home, 5100 + round);
    script(writer, 0, 1, line);
    run_script("owner");
    offset = 4 * round - 64;
    fork
      begin
        if (offset < 0) repeat (-offset) @(posedge clk);
        script(writer, 0, 0, other);
      end
      begin
        if (offset > 0) repeat (offset) @(posedge clk);
        script(reader, 1, round % 2, line);
      end
    join
    run_script("writeback crossing a snoop");
    expect_socket(writer, line, ST_I);
    if (round % 2 == 1) expect_socket(reader, line, ST_M);
    else if (ref_model.socket_state(line, reader) == ST_I) tb_error($sformatf("socket %0d lost line %h after its read", reader, line));
    script(home, 2, 0, line);
    run_script("home read after the crossing");
  end
  for (int s = 0; s < SOCKETS; s++) agent(s, 0).capacity = 4;
endtask

// Home 0's fabric stops granting read credits, so proxy reads stay in its
// inbound tracker and socket 1 runs out of REQ credits on its link to socket
// 0. Snoops and responses on that link and requests on every other link must
// go on. Sockets 1, 2 and 3 read from homes 2, 3 and 1 meanwhile, so that
// no two links deliver data to one socket at once.
task automatic test_link_out_of_credit();
  line_addr_t pool[$];
  line_addr_t owned[8];
  longint sent;
  longint done[SOCKETS];
  longint earlier[SOCKETS][REQUESTERS];
  longint home_done;
  int link;
  int waited;
  link = link_to(1, 0);
  for (int k = 0; k < 8; k++) begin
    owned[k] = home_line(0, 9000 + k);
    script(1, 8 + k, 1, owned[k]);
  end
  run_script("socket 1 owns lines of home 0");
  fabric[0].egress_hold[CLASS_REQ] = 1;
  for (int a = 0; a < 8; a++) begin
    pool.delete();
    for (int k = 0; k < 64; k++) pool.push_back(home_line(0, 10000 + a * 64 + k));
    agent(1, a).pool = pool;
    agent(1, a).sequential = 1;
    agent(1, a).issue_pm = 500;
    agent(1, a).store_pm = 0;
    agent(1, a).max_out = 3;
    agent(1, a).budget = 20;
  end
  waited = 0;
  do begin
    @(negedge clk);
    if (++waited > 20000) begin
      tb_error($sformatf("socket 1 still holds %0d REQ credits toward socket 0", link_credits_left(1, link, VC_REQ)));
      break;
    end
  end while (link_credits_left(1, link, VC_REQ) != 0);

  // The reads the bridge had fabric credits for still finish and return
  // their link credits, so the class is judged empty once nothing moves.
  do begin
    sent = link_sent[1][link][VC_REQ];
    repeat (2000) @(negedge clk);
  end while (link_sent[1][link][VC_REQ] != sent);
  if (link_credits_left(1, link, VC_REQ) != 0)
    tb_error($sformatf("socket 1 holds %0d REQ credits toward socket 0 with its requests waiting",
                       link_credits_left(1, link, VC_REQ)));
  $display("link_out_of_credit: REQ credits of link 1->0 used up at cycle %0d after %0d requests", tb_cfg::now, sent);

  // other traffic while the class stays empty
  for (int s = 0; s < SOCKETS; s++) begin
    done[s] = 0;
    for (int a = 0; a < REQUESTERS; a++) earlier[s][a] = agent(s, a).accesses;
  end
  for (int a = 8; a < REQUESTERS; a++) begin
    agent(1, a).capacity = 16;
    pool.delete();
    for (int k = 0; k < 32; k++) pool.push_back(home_line(2, 11000 + a * 32 + k));
    agent(1, a).pool = pool;
    agent(1, a).issue_pm = 100;
    agent(1, a).store_pm = 300;
    agent(1, a).budget = 10;
    for (int s = 2; s < SOCKETS; s++) begin
      pool.delete();
      for (int k = 0; k < 16; k++) pool.push_back(home_line(s == 2 ? 3 : 1, 12000 + a * 16 + k));
      agent(s, a).pool = pool;
      agent(s, a).issue_pm = 100;
      agent(s, a).store_pm = 300;
      agent(s, a).budget = 10;
    end
  end
  home_done = agent(0, 0).misses_done;
  for (int k = 0; k < 8; k++) script(0, 0, 1, owned[k]);
  repeat (6000) @(negedge clk);
  for (int s = 1; s < SOCKETS; s++)
    for (int a = 8; a < REQUESTERS; a++) done[s] += agent(s, a).accesses - earlier[s][a];
  $display("link_out_of_credit: with the class empty, sockets 1 to 3 completed %0d, %0d and %0d other accesses, home 0 stored %0d owned lines",
           done[1], done[2], done[3], agent(0, 0).misses_done - home_done);
  if (link_sent[1][link][VC_REQ] != sent) tb_error("link 1->0 sent REQ headers without credits");
  if (done[1] < 8 * 10 || done[2] < 8 * 10 || done[3] < 8 * 10)
    tb_error("requests on other links did not all complete while one link had no REQ credits");
  if (agent(0, 0).misses_done - home_done != 8)
    tb_error("snoops of socket 1 from home 0 did not complete while its REQ credits were used up");
  fabric[0].egress_hold[CLASS_REQ] = 0;
  run_script("release of the read credits");
  for (int a = 0; a < 8; a++) agent(1, a).max_out = 4;
  for (int a = 8; a < REQUESTERS; a++) agent(1, a).capacity = 4;
endtask

// Sockets 0 and 1 keep their link busy, so the other links go to sleep.
// Requests over two sleeping links then wake them while 0-1 stays busy.
task automatic test_link_sleep_busy();
  line_addr_t pool[$];
  longint busy_sleep;
  int quiet_pair;
  int busy_pair;
  longint active;
  busy_pair = pair_of(0, 1);
  quiet_pair = pair_of(2, 3);
  for (int s = 0; s < 2; s++) begin
    pool.delete();
    for (int k = 0; k < 64; k++) pool.push_back(home_line(1 - s, 13000 + k));
    random_traffic(s, 0, 8, pool, 40, 200, -1);
  end
  repeat (4000) @(negedge clk);
  busy_sleep = phy_state_cycles[busy_pair][PM_SLEEP];
  repeat (2000) @(negedge clk);
  if (phy_state_cycles[busy_pair][PM_SLEEP] != busy_sleep)
    tb_error("link 0-1 went to sleep while it carried traffic");
  for (int p = 0; p < PAIRS; p++)
    if (p != busy_pair && pair_state[p] != PM_SLEEP)
      tb_error($sformatf("link %0d-%0d not asleep after 6000 cycles without traffic", pair_low(p), pair_high(p)));
  active = phy_state_cycles[quiet_pair][PM_ACTIVE];
  script(2, 0, 0, home_line(3, 14000));
  script(0, 8, 1, home_line(2, 14000));
  while (agent(2, 0).script.size() != 0 || agent(2, 0).miss.size() != 0 || agent(0, 8).script.size() != 0 ||
         agent(0, 8).miss.size() != 0)
    @(negedge clk);
  if (phy_state_cycles[quiet_pair][PM_ACTIVE] == active) tb_error("link 2-3 carried a request without waking");
  repeat (1000) @(negedge clk);
  if (phy_state_cycles[busy_pair][PM_SLEEP] != busy_sleep) tb_error("link 0-1 went to sleep while it carried traffic");
  stop_traffic();
endtask

// Reads and writebacks of one socket to two or three homes leave in one
// cycle, so their responses and data reach the socket's outbound tracker on
// two or three links in the same cycle. Three remote sharers of a line
// answer a home RdOwn on three links in the same cycle.
task automatic test_two_links_same_cycle();
  line_addr_t line[LINKS];
  int socket;
  int line_base;
  fixed_agent_delays();
  line_base = 15000;
  for (int round = 0; round < 16; round++) begin
    socket = round % SOCKETS;
    for (int l = 0; l < LINKS; l++) line[l] = home_line(peer_of(socket, l), line_base + round);
    case (round / 4)
      0: for (int l = 0; l < 2; l++) script(socket, l, 0, line[l]);
      1: for (int l = 0; l < LINKS; l++) script(socket, l, round % 2, line[l]);
      2: begin
        for (int l = 0; l < LINKS; l++) begin
          agent(socket, 8 + l).capacity = 1;
          script(socket, 8 + l, 1, line[l]);
        end
        run_script("owners");
        repeat (200) @(posedge clk);
        for (int l = 0; l < LINKS; l++) script(socket, 8 + l, 0, home_line(socket, line_base + 100 + round));
      end
      default: begin
        line[0] = home_line(socket, line_base + 200 + round);
        make_remote_sharers(socket, 4, line[0]);
        repeat (200) @(posedge clk);
        script(socket, 5, 1, line[0]);
      end
    endcase
    run_script("answers on several links in one cycle");
    for (int l = 0; l < LINKS; l++) agent(socket, 8 + l).capacity = 4;
  end
  random_agent_delays();
endtask
