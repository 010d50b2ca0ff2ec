// GRANT_ERR WATCH
bit poison_watch_on = 0;
bit poison_line[line_addr_t];
int poison_beats[line_addr_t];  // Data beats to the requester with GRANT_ERR and poison
int clean_beats[line_addr_t];  // any other Data beats for the line

always @(posedge clk) begin
  fab_dat_t dat;
  if (rst_n && poison_watch_on) begin
    dat = fab_dat_t'(dat_out[0]);
    if (dat_out_valid[0] === 1'b1 && dat.op == FDAT_DATA && poison_line.exists(dat.addr)) begin
      if (dat.state == GRANT_ERR && dat.poison) poison_beats[dat.addr]++;
      else clean_beats[dat.addr]++;
    end
  end
end

// Lines of bridge 0's link requests that their home bridge answered with
// GRANT_ERR data, from the header log. Tags are taken in log order, because
// an outbound entry is reused by the next read.
function automatic void peer_grant_err_lines(output bit lines[line_addr_t]);
  line_addr_t request_line[int][tag_t];
  tag_t tag;
  int peer;
  lines.delete();
  foreach (header_log[k]) begin
    if (header_log[k].from == 0 && !header_log[k].data && header_log[k].header.vc == VC_REQ &&
        header_log[k].header.src_tag.space == TAG_OUT)
      request_line[header_log[k].to][header_log[k].header.src_tag] = header_log[k].header.addr;
    if (header_log[k].to != 0 || !header_log[k].data) continue;
    peer = header_log[k].from;
    tag = header_log[k].data_tag.tag;
    if (tag.space == TAG_OUT && header_log[k].data_tag.meta == 2'(GRANT_ERR) && request_line.exists(peer) &&
        request_line[peer].exists(tag))
      lines[request_line[peer][tag]] = 1;
  end
endfunction

// The held agent's snoop of the line is taken out of its queue and answered
// with its copy and poison set. The agent keeps the line in M, so the
// reference model still finds the last written value there.
task automatic answer_poisoned(input int s, input int a, input line_addr_t line, input string name);
  tb_cache_agent holder;
  tb_snoop_job_t job;
  int found;
  int waited;
  holder = agent(s, a);
  found = -1;
  waited = 0;
  while (found < 0) begin
    foreach (holder.snoops[k]) if (found < 0 && holder.snoops[k].snp.addr == line) found = k;
    if (found < 0) begin
      @(posedge clk);
      if (++waited > 8000)
        $fatal(1, "[%0d] %s: the home agent never snooped agent %0d/%0d for line %h", tb_cfg::now, name, s, a, line);
    end
  end
  job = holder.snoops[found];
  holder.snoops.delete(found);
  fabric[s].snoop_answer(job.key, 1, holder.data[line], 0, 1);
endtask

// ERR_STATUS, ERR_FIRST, ERR_ADDR_LO and ERR_COUNT of bridge s, with STATUS.
task automatic read_error_log(input int s, output logic [31:0] log[5]);
  apb_read(s, 12'h040, log[0]);
  apb_read(s, 12'h044, log[1]);
  apb_read(s, 12'h048, log[2]);
  apb_read(s, 12'h050, log[3]);
  apb_read(s, 12'h010, log[4]);
endtask

// POISONED GRANTS FROM THE HOME
// The duo test sys/home_poison_log over the three links of socket 0. For each
// home h of 1 to 3, agents of socket 0 read two lines of h in turn
// (RdShared, then RdOwn) that an agent of h holds in M. The holder's answer
// to the home snoop is given here as SnpData with poison set, so the home
// agent of h grants the proxy read Data GRANT_ERR, and every link stays up.
// Bridge h must forward the grant as GRANT_ERR data (Interface specification,
// Transactions, Remote read), and bridge 0 must hand its requester two beats
// of Data GRANT_ERR with poison, which the agent acknowledges without a state
// change (Fabric protocol, Caching agents). No bridge logs an error, because
// GRANT_ERR data from the peer is passed on without ERR_REMOTE_ERROR and no
// other row of the Errors table applies. After the CompAck the home bridge
// records no holder, so a later store at h does not snoop socket 0.
localparam int PoisonPerHome = 2;
localparam int PoisonReads = (SOCKETS - 1) * PoisonPerHome;
localparam int PoisonHolder = 4;  // agent of the home that holds the k-th line of that home is PoisonHolder + k
localparam int PoisonWriter = 8;  // agent of the home that stores to that line afterwards

task automatic test_home_poison_log();
  string name = "home_poison_log";
  line_addr_t lines[PoisonReads];
  int home_of[PoisonReads];
  longint errors_before[PoisonReads];
  int snoops_before[PoisonReads];
  logic [31:0] log_before[SOCKETS][5];
  logic [31:0] log_after[SOCKETS][5];
  longint poisoned_before[SOCKETS];
  bit from_peer[line_addr_t];
  tb_cache_agent holder;
  int n;

  // empty logs at every bridge
  for (int s = 0; s < SOCKETS; s++) begin
    apb_write(s, 12'h040, 32'h1FE);
    read_error_log(s, log_before[s]);
    if (log_before[s][0] !== '0 || log_before[s][1][31] !== 1'b0)
      $fatal(1, "[%0d] %s: bridge %0d ERR_STATUS %h ERR_FIRST %h after the clear", tb_cfg::now, name, s,
             log_before[s][0], log_before[s][1]);
    poisoned_before[s] = fabric[s].home.poisoned;
  end
  tb_cfg::errors_allowed = 1;
  tb_cfg::poison_allowed = 1;
  poison_line.delete();
  poison_beats.delete();
  clean_beats.delete();
  header_log.delete();
  header_log_on = 1;
  poison_watch_on = 1;

  for (int h = 1; h < SOCKETS; h++)
    for (int k = 0; k < PoisonPerHome; k++) begin
      n = (h - 1) * PoisonPerHome + k;
      lines[n] = home_line(h, 560000 + k);
      home_of[n] = h;
      poison_line[lines[n]] = 1;

      // dirty copy at the home socket
      script(h, PoisonHolder + k, 1, lines[n]);
      run_script("home writer");
      expect_state(h, PoisonHolder + k, lines[n], ST_M);

      // remote read, poisoned snoop answer at the home
      errors_before[n] = agent(0, n).error_done;
      holder = agent(h, PoisonHolder + k);
      holder.hold_snoops = 1;
      script(0, n, k % 2, lines[n]);
      answer_poisoned(h, PoisonHolder + k, lines[n], name);
      holder.hold_snoops = 0;
      run_script("remote read granted GRANT_ERR");
    end
  for (int h = 1; h < SOCKETS; h++)
    if (fabric[h].home.poisoned - poisoned_before[h] != PoisonPerHome)
      $fatal(1, "[%0d] %s: home agent %0d took %0d poisoned snoop answers, expected %0d", tb_cfg::now, name, h,
             fabric[h].home.poisoned - poisoned_before[h], PoisonPerHome);

  // requester and cache agent
  poison_watch_on = 0;
  peer_grant_err_lines(from_peer);
  header_log_on = 0;
  header_log.delete();
  for (n = 0; n < PoisonReads; n++) begin
    if (agent(0, n).error_done != errors_before[n] + 1)
      tb_error($sformatf("%s: the read of line %h by agent 0/%0d ended without an error completion", name, lines[n], n));
    expect_state(0, n, lines[n], ST_I);
    if (poison_beats[lines[n]] != 2 || clean_beats[lines[n]] != 0)
      tb_error($sformatf("%s: bridge 0 sent %0d beats of GRANT_ERR with poison and %0d other beats for line %h, expected 2 and 0",
                         name, poison_beats[lines[n]], clean_beats[lines[n]], lines[n]));
    if (!from_peer.exists(lines[n]))
      tb_error($sformatf("%s: bridge %0d sent no GRANT_ERR data to socket 0 for line %h", name, home_of[n], lines[n]));
  end

  // error logs
  repeat (4) @(posedge clk);
  for (int s = 0; s < SOCKETS; s++) begin
    read_error_log(s, log_after[s]);
    $display("[%0d] %s: bridge %0d ERR_STATUS %h ERR_FIRST %h ERR_COUNT grew by %0d", tb_cfg::now, name, s,
             log_after[s][0], log_after[s][1], log_after[s][3] - log_before[s][3]);
  end
  if (log_after[0][0][8] !== 1'b0)
    tb_error($sformatf("%s: bridge 0 ERR_STATUS %h logs ERR_REMOTE_ERROR for GRANT_ERR data from its peers", name,
                       log_after[0][0]));
  for (int s = 0; s < SOCKETS; s++) begin
    if (log_after[s][0] !== '0)
      tb_error($sformatf("%s: bridge %0d ERR_STATUS %h, expected no error", name, s, log_after[s][0]));
    if (log_after[s][1][31] !== 1'b0)
      tb_error($sformatf("%s: bridge %0d ERR_FIRST %h captured an error", name, s, log_after[s][1]));
    if (log_after[s][3] !== log_before[s][3])
      tb_error($sformatf("%s: bridge %0d ERR_COUNT grew by %0d, expected 0", name, s, log_after[s][3] - log_before[s][3]));
    if (log_after[s][2] !== log_before[s][2])
      tb_error($sformatf("%s: bridge %0d ERR_ADDR_LO changed from %h to %h", name, s, log_before[s][2], log_after[s][2]));
    if (log_after[s][4][10:8] !== 3'b000)
      tb_error($sformatf("%s: bridge %0d STATUS %h shows a fatal link", name, s, log_after[s][4]));
  end

  // no holder left at the home bridges
  for (n = 0; n < PoisonReads; n++) begin
    snoops_before[n] = bridge_snoops(0, lines[n]);
    script(home_of[n], PoisonWriter + n % PoisonPerHome, 1, lines[n]);
  end
  run_script("home stores after the poisoned grants");
  for (n = 0; n < PoisonReads; n++)
    if (bridge_snoops(0, lines[n]) != snoops_before[n])
      tb_error($sformatf("%s: a store at home %0d of line %h snooped socket 0 %0d times after its GRANT_ERR read", name,
                         home_of[n], lines[n], bridge_snoops(0, lines[n]) - snoops_before[n]));
  tb_cfg::errors_allowed = 0;
  tb_cfg::poison_allowed = 0;

  // clean reads of the same lines
  for (n = 0; n < PoisonReads; n++) script(0, n, 0, lines[n]);
  run_script("reads after the poisoned grants");
  for (n = 0; n < PoisonReads; n++) expect_state(0, n, lines[n], ST_S);

  // A home store must now snoop socket 0 once, which shows that the snoop
  // count above can see a recorded holder.
  for (n = 0; n < PoisonReads; n++) begin
    snoops_before[n] = bridge_snoops(0, lines[n]);
    script(home_of[n], PoisonWriter + n % PoisonPerHome, 1, lines[n]);
  end
  run_script("home stores after the clean reads");
  for (n = 0; n < PoisonReads; n++) begin
    if (bridge_snoops(0, lines[n]) != snoops_before[n] + 1)
      tb_error($sformatf("%s: a store at home %0d of line %h snooped socket 0 %0d times while it shared the line, expected 1",
                         name, home_of[n], lines[n], bridge_snoops(0, lines[n]) - snoops_before[n]));
    expect_state(0, n, lines[n], ST_I);
  end
endtask
