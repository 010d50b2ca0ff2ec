// GRANT_ERR WATCH
bit poison_watch_on = 0;
bit poison_line[line_addr_t];
int poison_beats[line_addr_t];  // Data beats to the requester with GRANT_ERR and poison
int clean_beats[line_addr_t];  // any other Data beats for the line
line_addr_t poison_request[tag_t];  // bridge 0's link requests by src_tag
bit poison_from_peer[line_addr_t];  // bridge 1 sent GRANT_ERR data for the request

always @(posedge clk) begin
  fab_dat_t dat;
  flit_trailer_t trailer;
  flit_hdr_t header;
  data_tag_t data_tag;
  if (rst_n && poison_watch_on) begin
    dat = fab_dat_t'(dat_out[0]);
    if (dat_out_valid[0] === 1'b1 && dat.op == FDAT_DATA && poison_line.exists(dat.addr)) begin
      if (dat.state == GRANT_ERR && dat.poison) poison_beats[dat.addr]++;
      else clean_beats[dat.addr]++;
    end

    if (tx_valid[0] === 1'b1) begin
      trailer = tx_data[0][FLIT_W-1:FLIT_PAYLOAD_W];
      if (trailer.kind == FLIT_CONTROL)
        for (int h = 0; h < HDRS_PER_FLIT; h++) begin
          header = tx_data[0][h*HDR_W+:HDR_W];
          if (header.valid && header.vc == VC_REQ && header.src_tag.space == TAG_OUT)
            poison_request[header.src_tag] = header.addr;
        end
    end

    if (tx_valid[1] === 1'b1) begin
      trailer = tx_data[1][FLIT_W-1:FLIT_PAYLOAD_W];
      data_tag = trailer.kind_field;
      if (trailer.kind == FLIT_DATA && data_tag.tag.space == TAG_OUT && data_tag.meta == 2'(GRANT_ERR) &&
          poison_request.exists(data_tag.tag))
        poison_from_peer[poison_request[data_tag.tag]] = 1;
    end
  end
end

function automatic void poison_watch_start();
  poison_line.delete();
  poison_beats.delete();
  clean_beats.delete();
  poison_request.delete();
  poison_from_peer.delete();
  poison_watch_on = 1;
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
      if (++waited > 4000)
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
// Agents 0 to 3 of socket 0 read, in turn, four lines of socket 1 that an
// agent of socket 1 holds in M (RdShared for even k, RdOwn for odd k). The
// holder's answer to the home snoop is given here as SnpData with poison set,
// so socket 1's home agent grants the proxy read Data GRANT_ERR, and the link
// stays up throughout. Bridge 1 must forward the grant as GRANT_ERR data
// (Interface specification, Transactions, Remote read), and bridge 0 must
// hand its requester two beats of Data GRANT_ERR with poison, which the agent
// acknowledges without a state change (Fabric protocol, Caching agents).
// Neither bridge logs an error, because GRANT_ERR data from the peer is passed
// on without ERR_REMOTE_ERROR and no other row of the Errors table applies.
// After the CompAck the home bridge records no holder (Remote read), so a
// later store at socket 1 does not snoop socket 0.
localparam int PoisonReads = 4;
localparam int PoisonHolder = 4;  // agent of socket 1 that holds line k is PoisonHolder + k
localparam int PoisonWriter = 8;  // agent of socket 1 that stores to line k afterwards

task automatic test_home_poison_log();
  string name = "home_poison_log";
  line_addr_t lines[PoisonReads];
  longint errors_before[PoisonReads];
  int snoops_before[PoisonReads];
  logic [31:0] log_before[SOCKETS][5];
  logic [31:0] log_after[SOCKETS][5];
  longint poisoned_before;
  tb_cache_agent holder;

  // empty logs at both bridges
  for (int s = 0; s < SOCKETS; s++) begin
    apb_write(s, 12'h040, 32'h1FE);
    read_error_log(s, log_before[s]);
    if (log_before[s][0] !== '0 || log_before[s][1][31] !== 1'b0)
      $fatal(1, "[%0d] %s: bridge %0d ERR_STATUS %h ERR_FIRST %h after the clear", tb_cfg::now, name, s, log_before[s][0],
             log_before[s][1]);
  end
  tb_cfg::errors_allowed = 1;
  tb_cfg::poison_allowed = 1;
  poison_watch_start();
  poisoned_before = fabric[1].home.poisoned;

  for (int k = 0; k < PoisonReads; k++) begin
    lines[k] = home_line(1, 560000 + k);
    poison_line[lines[k]] = 1;

    // dirty copy at the home socket
    script(1, PoisonHolder + k, 1, lines[k]);
    run_script("home writer");
    expect_state(1, PoisonHolder + k, lines[k], ST_M);

    // remote read, poisoned snoop answer at the home
    errors_before[k] = agent(0, k).error_done;
    holder = agent(1, PoisonHolder + k);
    holder.hold_snoops = 1;
    script(0, k, k % 2, lines[k]);
    answer_poisoned(1, PoisonHolder + k, lines[k], name);
    holder.hold_snoops = 0;
    run_script("remote read granted GRANT_ERR");
  end
  if (fabric[1].home.poisoned - poisoned_before != PoisonReads)
    $fatal(1, "[%0d] %s: home agent 1 took %0d poisoned snoop answers, expected %0d", tb_cfg::now, name,
           fabric[1].home.poisoned - poisoned_before, PoisonReads);

  // requester and cache agent
  for (int k = 0; k < PoisonReads; k++) begin
    if (agent(0, k).error_done != errors_before[k] + 1)
      tb_error($sformatf("%s: the read of line %h by agent 0/%0d ended without an error completion", name, lines[k], k));
    expect_state(0, k, lines[k], ST_I);
    if (poison_beats[lines[k]] != 2 || clean_beats[lines[k]] != 0)
      tb_error($sformatf("%s: bridge 0 sent %0d beats of GRANT_ERR with poison and %0d other beats for line %h, expected 2 and 0",
                         name, poison_beats[lines[k]], clean_beats[lines[k]], lines[k]));
    if (!poison_from_peer.exists(lines[k]))
      tb_error($sformatf("%s: bridge 1 sent no GRANT_ERR data on the link for line %h", name, lines[k]));
  end
  poison_watch_on = 0;

  // error logs
  repeat (4) @(posedge clk);
  for (int s = 0; s < SOCKETS; s++) read_error_log(s, log_after[s]);
  $display("[%0d] %s: %0d reads granted GRANT_ERR by home 1; bridge 0 ERR_STATUS %h ERR_FIRST %h ERR_COUNT grew by %0d; bridge 1 ERR_STATUS %h ERR_FIRST %h ERR_COUNT grew by %0d",
           tb_cfg::now, name, PoisonReads, log_after[0][0], log_after[0][1], log_after[0][3] - log_before[0][3], log_after[1][0],
           log_after[1][1], log_after[1][3] - log_before[1][3]);
  if (log_after[0][0][8] !== 1'b0)
    tb_error($sformatf("%s: bridge 0 ERR_STATUS %h logs ERR_REMOTE_ERROR for GRANT_ERR data from its peer", name,
                       log_after[0][0]));
  for (int s = 0; s < SOCKETS; s++) begin
    if (log_after[s][0] !== '0) tb_error($sformatf("%s: bridge %0d ERR_STATUS %h, expected no error", name, s, log_after[s][0]));
    if (log_after[s][1][31] !== 1'b0)
      tb_error($sformatf("%s: bridge %0d ERR_FIRST %h captured an error", name, s, log_after[s][1]));
    if (log_after[s][3] !== log_before[s][3])
      tb_error($sformatf("%s: bridge %0d ERR_COUNT grew by %0d, expected 0", name, s, log_after[s][3] - log_before[s][3]));
    if (log_after[s][2] !== log_before[s][2])
      tb_error($sformatf("%s: bridge %0d ERR_ADDR_LO changed from %h to %h", name, s, log_before[s][2], log_after[s][2]));
    if (log_after[s][4][10:8] !== 3'b000)
      tb_error($sformatf("%s: bridge %0d STATUS %h shows a fatal link", name, s, log_after[s][4]));
  end

  // no holder left at the home bridge
  for (int k = 0; k < PoisonReads; k++) begin
    snoops_before[k] = fabric[0].bridge_snoops_of(lines[k]);
    script(1, PoisonWriter + k, 1, lines[k]);
  end
  run_script("home stores after the poisoned grants");
  for (int k = 0; k < PoisonReads; k++)
    if (fabric[0].bridge_snoops_of(lines[k]) != snoops_before[k])
      tb_error($sformatf("%s: a home store of line %h snooped socket 0 %0d times after its GRANT_ERR read", name,
                         lines[k], fabric[0].bridge_snoops_of(lines[k]) - snoops_before[k]));
  tb_cfg::errors_allowed = 0;
  tb_cfg::poison_allowed = 0;

  // clean reads of the same lines
  for (int k = 0; k < PoisonReads; k++) script(0, k, 0, lines[k]);
  run_script("reads after the poisoned grants");
  for (int k = 0; k < PoisonReads; k++) expect_state(0, k, lines[k], ST_S);

  // A home store must now snoop socket 0 once, which shows that the snoop
  // count above can see a recorded holder.
  for (int k = 0; k < PoisonReads; k++) begin
    snoops_before[k] = fabric[0].bridge_snoops_of(lines[k]);
    script(1, PoisonWriter + k, 1, lines[k]);
  end
  run_script("home stores after the clean reads");
  for (int k = 0; k < PoisonReads; k++) begin
    if (fabric[0].bridge_snoops_of(lines[k]) != snoops_before[k] + 1)
      tb_error($sformatf("%s: a home store of line %h snooped socket 0 %0d times while it shared the line, expected 1",
                         name, lines[k], fabric[0].bridge_snoops_of(lines[k]) - snoops_before[k]));
    expect_state(0, k, lines[k], ST_I);
  end
endtask

`SYS_TEST("home_poison_log", test_home_poison_log())
