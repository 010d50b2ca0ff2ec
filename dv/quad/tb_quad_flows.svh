// DIRECTED FLOWS
// Every flow runs for lines homed on each socket in turn. Socket h + r means
// (h + r) mod 4, and the three remote sockets of home h are h + 1 to h + 3.
function automatic int remote(int home, int r);
  return (home + r) % SOCKETS;
endfunction

// Each remote socket reads the line in turn with agent a. The first gets E,
// and the second read snoops it down to S.
task automatic make_remote_sharers(input int home, input int a, input line_addr_t line);
  for (int r = 1; r < SOCKETS; r++) begin
    script(remote(home, r), a, 0, line);
    run_script("remote read");
    expect_socket(remote(home, r), line, r == 1 ? ST_E : ST_S);
  end
  for (int r = 1; r < SOCKETS; r++) expect_socket(remote(home, r), line, ST_S);
endtask

function automatic void save_snoops(output int counts[SOCKETS], input line_addr_t line);
  for (int s = 0; s < SOCKETS; s++) counts[s] = bridge_snoops(s, line);
endfunction

// Bridge snoops of the line since save_snoops, one entry per socket.
function automatic void expect_snoops(int earlier[SOCKETS], line_addr_t line, int expected[SOCKETS], string what);
  for (int s = 0; s < SOCKETS; s++)
    if (bridge_snoops(s, line) - earlier[s] != expected[s])
      tb_error($sformatf("%s: bridge %0d snooped line %h %0d times, expected %0d", what, s, line,
                         bridge_snoops(s, line) - earlier[s], expected[s]));
endfunction

// A fourth remote read and a home read find sharers only, so no socket is snooped.
task automatic test_rd_shared_sharers();
  line_addr_t line;
  int earlier[SOCKETS];
  int none[SOCKETS] = '{default: 0};
  for (int home = 0; home < SOCKETS; home++)
    for (int k = 0; k < 4; k++) begin
      line = home_line(home, 100 + k);
      make_remote_sharers(home, k, line);
      save_snoops(earlier, line);
      script(remote(home, 1 + k % 3), k + 8, 0, line);
      script(home, k, 0, line);
      run_script("reads of a line with three remote sharers");
      expect_snoops(earlier, line, none, "rd_shared_sharers");
      for (int s = 0; s < SOCKETS; s++) expect_socket(s, line, ST_S);
      expect_state(remote(home, 1 + k % 3), k + 8, line, ST_S);
    end
endtask

// RdOwn from a holder snoops every holder, the requester's socket too. A
// second RdOwn from a socket without a copy snoops only the owner.
task automatic test_rd_own_sharers();
  line_addr_t line;
  int earlier[SOCKETS];
  int expected[SOCKETS];
  int requester;
  int next;
  for (int home = 0; home < SOCKETS; home++)
    for (int k = 0; k < 4; k++) begin
      line = home_line(home, 200 + k);
      make_remote_sharers(home, k, line);
      script(home, k, 0, line);
      run_script("home sharer");
      requester = remote(home, 1 + k % 3);
      save_snoops(earlier, line);
      script(requester, k + 8, 1, line);
      run_script("RdOwn with three remote sharers");
      for (int s = 0; s < SOCKETS; s++) expected[s] = s == home ? 0 : 1;
      expect_snoops(earlier, line, expected, "rd_own_sharers");
      for (int s = 0; s < SOCKETS; s++) expect_socket(s, line, s == requester ? ST_M : ST_I);
      expect_state(requester, k + 8, line, ST_M);

      next = remote(home, 1 + (k + 1) % 3);
      save_snoops(earlier, line);
      script(next, k + 8, 1, line);
      run_script("RdOwn of a remote owner's line");
      for (int s = 0; s < SOCKETS; s++) expected[s] = s == requester ? 1 : 0;
      expect_snoops(earlier, line, expected, "rd_own of an owned line");
      for (int s = 0; s < SOCKETS; s++) expect_socket(s, line, s == next ? ST_M : ST_I);
    end
endtask

// A remote sharer upgrades, then a home sharer upgrades.
task automatic test_upgrade_sharers();
  line_addr_t line;
  int earlier[SOCKETS];
  int expected[SOCKETS];
  int upgrader;
  for (int home = 0; home < SOCKETS; home++)
    for (int k = 0; k < 4; k++) begin
      line = home_line(home, 300 + k);
      make_remote_sharers(home, k, line);
      script(home, k, 0, line);
      run_script("home sharer");
      upgrader = remote(home, 1 + k % 3);
      save_snoops(earlier, line);
      script(upgrader, k, 1, line);
      run_script("remote Upgrade");
      for (int s = 0; s < SOCKETS; s++) expected[s] = s == home ? 0 : 1;
      expect_snoops(earlier, line, expected, "remote Upgrade");
      expect_state(upgrader, k, line, ST_M);
      for (int s = 0; s < SOCKETS; s++) if (s != upgrader) expect_socket(s, line, ST_I);

      // every remote socket shares the line again, the owner's socket after a snoop to O
      for (int r = 1; r < SOCKETS; r++) script(remote(home, r), k + 4, 0, line);
      run_script("readers after the upgrade");
      script(home, k, 0, line);
      run_script("home sharer again");
      save_snoops(earlier, line);
      script(home, k, 1, line);
      run_script("home Upgrade");
      for (int s = 0; s < SOCKETS; s++) expected[s] = s == home ? 0 : 1;
      expect_snoops(earlier, line, expected, "home Upgrade");
      expect_state(home, k, line, ST_M);
      for (int s = 0; s < SOCKETS; s++) if (s != home) expect_socket(s, line, ST_I);
    end
endtask

// An owner writes back and three sockets read the line from memory. Then an
// owner that was snooped to O writes back while three sockets share the line,
// which the home bridge finds stale.
task automatic test_wb_sharers();
  line_addr_t line;
  line_addr_t other;
  int writer;
  longint wbs;
  longint stale_wbs;
  for (int home = 0; home < SOCKETS; home++) begin
    writer = remote(home, 1 + home % 3);
    for (int a = 0; a < 4; a++) agent(writer, a).capacity = 1;
    for (int k = 0; k < 2; k++) begin
      line = home_line(home, 400 + k);
      other = home_line(home, 420 + k);
      script(writer, k, 1, line);
      run_script("owner");
      wbs = fabric[home].home.wbs_done;
      script(writer, k, 0, other);
      run_script("owner writeback");
      expect_socket(writer, line, ST_I);
      if (fabric[home].home.wbs_done != wbs + 1)
        tb_error($sformatf("writeback of line %h from owner socket %0d did not reach home %0d", line, writer, home));
      for (int r = 1; r < SOCKETS; r++) if (remote(home, r) != writer) script(remote(home, r), 8 + k, 0, line);
      script(home, 8 + k, 0, line);
      run_script("readers after the writeback");
    end
    for (int k = 2; k < 4; k++) begin
      line = home_line(home, 400 + k);
      other = home_line(home, 420 + k);
      script(writer, k, 1, line);
      run_script("owner");
      for (int r = 1; r < SOCKETS; r++) begin
        if (remote(home, r) == writer) continue;
        script(remote(home, r), 8 + k, 0, line);
        run_script("reader of an owned line");
      end
      expect_state(writer, k, line, ST_O);
      stale_wbs = fabric[home].home.bridge_requests_of.exists(line) ? fabric[home].home.bridge_requests_of[line] : 0;
      wbs = fabric[home].home.wbs_done;
      script(writer, k, 0, other);
      run_script("writeback of the O copy");
      if (fabric[home].home.wbs_done != wbs ||
          (fabric[home].home.bridge_requests_of.exists(line) ? fabric[home].home.bridge_requests_of[line] : 0) != stale_wbs)
        tb_error($sformatf("stale writeback of line %h from socket %0d reached home agent %0d", line, writer, home));
      for (int r = 1; r < SOCKETS; r++) if (remote(home, r) != writer) expect_socket(remote(home, r), line, ST_S);
      script(home, 8 + k, 0, line);
      script(writer, 8 + k, 0, line);
      run_script("readers after the stale writeback");
    end
    for (int a = 0; a < 4; a++) agent(writer, a).capacity = 4;
  end
endtask

// Home-agent snoops: a local RdOwn of a line with three remote sharers, and
// a local read of a remote owner's line followed by a local Upgrade.
task automatic test_home_snoop_sharers();
  line_addr_t line;
  int earlier[SOCKETS];
  int expected[SOCKETS];
  int owner;
  for (int home = 0; home < SOCKETS; home++)
    for (int k = 0; k < 4; k++) begin
      line = home_line(home, 700 + k);
      make_remote_sharers(home, k, line);
      save_snoops(earlier, line);
      script(home, k, 1, line);
      run_script("home RdOwn with three remote sharers");
      for (int s = 0; s < SOCKETS; s++) expected[s] = s == home ? 0 : 1;
      expect_snoops(earlier, line, expected, "home RdOwn");
      for (int s = 0; s < SOCKETS; s++) expect_socket(s, line, s == home ? ST_M : ST_I);

      line = home_line(home, 720 + k);
      owner = remote(home, 1 + k % 3);
      script(owner, k, 1, line);
      run_script("remote owner");
      save_snoops(earlier, line);
      script(home, k + 4, 0, line);
      run_script("home read of a remote owner's line");
      for (int s = 0; s < SOCKETS; s++) expected[s] = s == owner ? 1 : 0;
      expect_snoops(earlier, line, expected, "home read");
      expect_socket(owner, line, ST_O);
      expect_state(home, k + 4, line, ST_S);
      save_snoops(earlier, line);
      for (int r = 1; r < SOCKETS; r++) if (remote(home, r) != owner) script(remote(home, r), k + 4, 0, line);
      run_script("remote readers of the O line");
      for (int s = 0; s < SOCKETS; s++) expected[s] = 0;
      expect_snoops(earlier, line, expected, "remote reads after the owner was snooped shared");
      save_snoops(earlier, line);
      script(home, k + 4, 1, line);
      run_script("home Upgrade");
      for (int s = 0; s < SOCKETS; s++) expected[s] = s == home ? 0 : 1;
      expect_snoops(earlier, line, expected, "home Upgrade");
      for (int s = 0; s < SOCKETS; s++) expect_socket(s, line, s == home ? ST_M : ST_I);
    end
endtask

task automatic test_err_unmapped();
  errors_expected = 0;
  for (int s = 0; s < SOCKETS; s++) begin
    script(s, 0, 0, unmapped_line(2 * s));
    script(s, 1, 1, unmapped_line(2 * s + 1));
  end
  run_script("unmapped accesses");
  for (int s = 0; s < SOCKETS; s++)
    if (agent(s, 0).error_done != 1 || agent(s, 1).error_done != 1)
      tb_error($sformatf("socket %0d: unmapped accesses did not both complete with an error", s));
  for (int s = 0; s < SOCKETS; s++) script(s, 0, 0, home_line(remote(s, 1), 800));
  run_script("accesses after the errors");
endtask
