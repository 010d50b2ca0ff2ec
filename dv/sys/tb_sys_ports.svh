// PORT RULE MONITORS
for (genvar s = 0; s < SOCKETS; s++) begin : g_port_rules
  tb_fabric_rules #(
      .NAME($sformatf("socket %0d fabric", s))
  ) u_fabric (
      .clk(clk),
      .rst_n(rst_n && !bridge_reset[s]),
      .rsp_out_valid(rsp_out_valid[s]),
      .rsp_out(rsp_out[s]),
      .dat_out_valid(dat_out_valid[s]),
      .dat_out(dat_out[s])
  );

  tb_link_rules #(
      .NAME($sformatf("socket %0d link 0", s)),
      .SOCKET(s),
      .PEER(1 - s)
  ) u_link (
      .clk(clk),
      .rst_n(rst_n && !bridge_reset[s]),
      .ignore(isolated[s]),
      .link_up(link_up[s]),
      .tx_valid(tx_valid[s]),
      .tx_data(tx_data[s]),
      .rx_valid(rx_valid[s]),
      .rx_data(rx_data[s]),
      .pm_req(pm_req[s]),
      .pm_ack(pm_ack[s])
  );
end

final $display("port rules fired:%s", tb_port_rules_pkg::tb_port_rules::summary());

// HOME_TAG ON THE BRIDGE'S OWN DAT MESSAGES
// Socket 0 owns lines of socket 1 in M, and socket 1's reads take the data
// back through its bridge as SnpData. Small caches at socket 0 send the
// owned lines home as writebacks, and a short burst on a few lines makes
// writebacks cross snoops, which ends some of them with WbCancel.
task automatic test_ports_home_tag();
  line_addr_t line;
  line_addr_t pool[$];
  for (int k = 0; k < 8; k++) begin
    line = home_line(1, 24000 + k);
    script(0, k, 1, line);
    run_script("remote owner");
    script(1, k, 0, line);
    run_script("home read of the remote owner");
    expect_state(0, k, line, ST_O);
  end
  agent(0, 8).capacity = 1;
  for (int k = 0; k < 8; k++) script(0, 8, 1, home_line(1, 24100 + k));
  run_script("owned lines evicted");
  for (int k = 0; k < 8; k++) pool.push_back(home_line(1, 24200 + k));
  for (int a = 0; a < REQUESTERS; a++) agent(0, a).capacity = 1;
  random_traffic(0, 0, REQUESTERS, pool, 300, 800, -1);
  random_traffic(1, 0, REQUESTERS, pool, 100, 600, -1);
  repeat (6000) @(posedge clk);
  stop_traffic();
  run_script("writebacks crossing snoops");
  $display("ports_home_tag: socket 1 bridge sent %0d SnpData, %0d WbData and %0d WbCancel beats",
           g_port_rules[1].u_fabric.dat_ops[FDAT_SNP_DATA], g_port_rules[1].u_fabric.dat_ops[FDAT_WB_DATA],
           g_port_rules[1].u_fabric.dat_ops[FDAT_WB_CANCEL]);
  if (g_port_rules[1].u_fabric.dat_ops[FDAT_SNP_DATA] == 0 || g_port_rules[1].u_fabric.dat_ops[FDAT_WB_DATA] == 0)
    tb_error("ports_home_tag: the bridge sent no SnpData or no WbData");
endtask

// LINK REQUEST FOR A LINE NOT HOMED AT THE RECEIVER
// Only socket 0 maps block 0x300, as homed at socket 1, so socket 1 answers
// its requests with LRSP_ERR_COMP. The testbench map leaves the block
// unmapped, so the agents expect the error.
task automatic test_ports_err_comp();
  int requests_before;
  apb_write(0, 12'h100 + 12'(16 * 4), 32'h300);
  apb_write(0, 12'h104 + 12'(16 * 4), 32'h300);
  apb_write(0, 12'h108 + 12'(16 * 4), 32'h11);
  requests_before = g_port_rules[1].u_link.accepted[VC_REQ];
  for (int k = 0; k < 8; k++) script(0, k, k % 2, unmapped_line(100 + k));
  run_script("requests for a line not homed at the peer");
  for (int k = 0; k < 8; k++)
    if (agent(0, k).error_done != 1) tb_error($sformatf("agent 0/%0d: request not ended with an error", k));
  if (g_port_rules[1].u_link.accepted[VC_REQ] - requests_before < 8) tb_error("ports_err_comp: the requests did not cross the link");
  apb_write(0, 12'h108 + 12'(16 * 4), 32'h0);
endtask

// SNOOP OF AN EXCLUSIVE REMOTE COPY
// A lone remote reader is granted E, and the home socket's read snoops it
// shared, so the remote agent answers SnpRspS. Both directions are run.
task automatic test_ports_snoop_shared();
  line_addr_t line;
  for (int s = 0; s < SOCKETS; s++)
    for (int k = 0; k < 8; k++) begin
      line = home_line(1 - s, 24300 + k);
      script(s, k, 0, line);
      run_script("lone remote reader");
      expect_state(s, k, line, ST_E);
      script(1 - s, k, 0, line);
      run_script("home read of the exclusive copy");
      expect_state(s, k, line, ST_S);
      expect_state(1 - s, k, line, ST_S);
    end
endtask

// BAD CRC RIGHT AFTER SEQUENCE NUMBER 127
// Socket 0's reads advance its sequence numbers, and the PHY corrupts the
// first idle flit that socket 0 sends once it has sent 127 and not yet 0,
// so socket 1's replay request names 0 with ack 127.
task automatic test_ports_replay_wrap();
  int k;
  int corrupted;
  longint requests;
  for (int s = 0; s < SOCKETS; s++) apb_write(s, 12'h014, 32'h0);
  requests = g_port_rules[1].u_link.replay_requests;
  corrupted = 0;
  k = 0;
  u_phy01.corrupt_kind = FLIT_IDLE;
  while (corrupted < 2 && k < 2000) begin
    script(0, k % REQUESTERS, 0, home_line(1, 24400 + k));
    k++;
    repeat (30) begin
      @(negedge clk);
      if (u_phy01.corrupt_left != 0 && g_port_rules[0].u_link.tx_next_seq != 0) u_phy01.corrupt_left = 0;
      if (g_port_rules[0].u_link.tx_first >= 128 && g_port_rules[0].u_link.tx_next_seq == 0 &&
          u_phy01.corrupted[FLIT_IDLE] == corrupted)
        u_phy01.corrupt_left = 1;
      if (u_phy01.corrupted[FLIT_IDLE] > corrupted) begin
        corrupted++;
        $display("[%0d] ports_replay_wrap: idle flit corrupted after seq 127 of socket 0", tb_cfg::now);
        u_phy01.corrupt_left = 0;
        repeat (200) @(negedge clk);
      end
    end
  end
  u_phy01.corrupt_left = 0;
  u_phy01.corrupt_kind = -1;
  run_script("reads");
  if (corrupted == 0) tb_error("ports_replay_wrap: no idle flit followed sequence number 127");
  if (g_port_rules[1].u_link.replay_requests == requests) tb_error("ports_replay_wrap: socket 1 sent no replay request");
  for (int s = 0; s < SOCKETS; s++) apb_write(s, 12'h014, 32'h1);
endtask

// LINK FALL DURING A POWER-STATE ENTRY
// Both ends request standby and the PHY is entering it. phy_link_up falls at
// both ends at six offsets before phy_pm_ack rises, each followed by a
// platform reset.
task automatic test_ports_link_fall_entry();
  int waited;
  for (int offset = 0; offset < 6; offset++) begin
    script(0, 0, 0, fresh_line(1));
    run_script("read before the entry");
    waited = 0;
    while (int'(u_power.power) != PhyEntering) begin
      @(posedge clk);
      if (++waited > 20000) $fatal(1, "ports_link_fall_entry: the link never started an entry");
    end
    repeat (offset) @(posedge clk);
    @(negedge clk);
    if (int'(u_power.power) != PhyEntering) tb_error($sformatf("ports_link_fall_entry: entry over before offset %0d", offset));
    $display("[%0d] ports_link_fall_entry: phy_link_up falls %0d cycles into the entry of state %0d", tb_cfg::now, offset,
             u_power.target);
    for (int s = 0; s < SOCKETS; s++) link_up[s] = 0;
    u_phy01.down = 1;
    u_phy10.down = 1;
    repeat (50) @(posedge clk);
    do_reset(1, 20);
    bring_up();
  end
  script(0, 0, 0, home_line(1, 24500));
  run_script("read after the last reset");
endtask

// ENTRY WHILE AN INBOUND ENTRY HOLDS A CREDIT
// With STANDBY_IDLE at 8, socket 0 sends single reads and writebacks of lines
// homed at socket 1, each from standby, and socket 1's home agent takes its
// usual 40 cycles. Socket 1 must not ask for entry until the inbound entry
// has freed and returned its REQ credit.
task automatic test_ports_entry_credits();
  for (int s = 0; s < SOCKETS; s++) begin
    apb_write(s, 12'h030, 32'd8);
    apb_write(s, 12'h034, 32'd0);
  end
  tb_cfg::wb_delay_max = 30;
  agent(0, 0).capacity = 1;
  script(0, 0, 1, fresh_line(1));
  run_script("first owned line");
  for (int round = 0; round < 6; round++) begin
    wait_power(PM_STANDBY, 20000, "ports_entry_credits");
    script(0, 0, round % 2 == 0, fresh_line(1));
    run_script("request from standby");
    repeat (400) @(posedge clk);
  end
  if (fabric[1].home.wbs_done == 0) tb_error("ports_entry_credits: no writeback reached socket 1");
  for (int s = 0; s < SOCKETS; s++) begin
    apb_write(s, 12'h030, 32'd64);
    apb_write(s, 12'h034, 32'd1024);
  end
endtask

// WITHDRAWAL AFTER THE RESPONDER COMMITTED
// Socket 0 reaches STANDBY_IDLE first and sends LCTL_PM_REQ. A read at
// socket 0 a few cycles later makes it withdraw, while socket 1 has already
// answered LCTL_PM_ACK, so socket 1 must confirm with LCTL_PM_NAK(PM_ACTIVE).
task automatic test_ports_withdraw_nak();
  int waited;
  int rounds;
  longint acks;
  longint wakes;
  apb_write(1, 12'h030, 32'd400);
  rounds = 0;
  for (int offset = 4; offset <= 16; offset += 2) begin
    script(0, 0, 0, fresh_line(1));
    run_script("read before the handshake");
    acks = g_port_rules[1].u_link.ctl_sent[LCTL_PM_ACK];
    wakes = g_port_rules[0].u_link.ctl_sent[LCTL_PM_WAKE];
    waited = 0;
    while (!g_port_rules[0].u_link.req_open) begin
      @(posedge clk);
      if (++waited > 20000) $fatal(1, "ports_withdraw_nak: socket 0 sent no LCTL_PM_REQ");
    end
    repeat (offset) @(posedge clk);
    script(0, offset % REQUESTERS, 0, fresh_line(1));
    run_script("read during the handshake");
    repeat (300) @(posedge clk);
    if (g_port_rules[1].u_link.ctl_sent[LCTL_PM_ACK] > acks && g_port_rules[0].u_link.ctl_sent[LCTL_PM_WAKE] > wakes)
      rounds++;
  end
  $display("ports_withdraw_nak: %0d rounds with a withdrawal after socket 1 committed, socket 1 sent %0d LCTL_PM_NAK(PM_ACTIVE)",
           rounds, g_port_rules[1].u_link.nak_active_sent);
  if (rounds == 0) tb_error("ports_withdraw_nak: no withdrawal followed a commitment of socket 1");
  apb_write(1, 12'h030, 32'd64);
endtask

// HANDSHAKES RACING SPARSE WORK
// Both sockets run sparse random traffic with STANDBY_IDLE at 8, so entries
// start often and work arrives at either end during the handshake.
task automatic test_ports_pm_race(input int cycles);
  line_addr_t pool[$];
  for (int s = 0; s < SOCKETS; s++) apb_write(s, 12'h030, 32'd8);
  mix_pool(pool, 16);
  random_phase(pool, pool, 2, 300, cycles);
  $display("ports_pm_race: %0d and %0d LCTL_PM_WAKE sent by sockets 0 and 1", g_port_rules[0].u_link.ctl_sent[LCTL_PM_WAKE],
           g_port_rules[1].u_link.ctl_sent[LCTL_PM_WAKE]);
  if (g_port_rules[0].u_link.ctl_sent[LCTL_PM_WAKE] + g_port_rules[1].u_link.ctl_sent[LCTL_PM_WAKE] == 0)
    tb_error("ports_pm_race: no withdrawal happened");
  for (int s = 0; s < SOCKETS; s++) apb_write(s, 12'h030, 32'd64);
endtask

// BAD CRC JUST BEFORE A STANDBY ENTRY
// Socket 0 initiates standby and socket 1 answers with LCTL_PM_ACK. The PHY
// then corrupts the first idle flit that socket 0 sends a given number of
// cycles after that answer, so that in some rounds the flit reaches socket 1
// just before phy_pm_ack. After the exit socket 1 may request no replay for
// it.
task automatic test_ports_replay_entry();
  longint acks;
  longint corrupted;
  int waited;
  int late;
  apb_write(1, 12'h030, 32'd200);
  late = 0;
  for (int offset = 0; offset <= 16; offset++) begin
    script(0, 0, 0, home_line(1, 24600 + offset));
    run_script("read before the entry");
    acks = g_port_rules[1].u_link.ctl_sent[LCTL_PM_ACK];
    waited = 0;
    while (g_port_rules[1].u_link.ctl_sent[LCTL_PM_ACK] == acks) begin
      @(posedge clk);
      if (++waited > 20000) $fatal(1, "ports_replay_entry: socket 1 never answered LCTL_PM_ACK");
    end
    repeat (offset) @(posedge clk);
    @(negedge clk);
    corrupted = u_phy01.corrupted[FLIT_IDLE];
    u_phy01.corrupt_kind = FLIT_IDLE;
    u_phy01.corrupt_left = 1;
    waited = 0;
    while (pm_ack[1] !== 1'b1 || pm_req[1] == PM_ACTIVE) begin
      @(posedge clk);
      if (++waited > 2000) break;
    end
    @(negedge clk);
    u_phy01.corrupt_left = 0;
    u_phy01.corrupt_kind = -1;
    if (u_phy01.corrupted[FLIT_IDLE] > corrupted && waited < 2000) late++;
    repeat (200) @(posedge clk);
  end
  $display("ports_replay_entry: %0d rounds with an idle flit corrupted before the entry", late);
  if (late == 0) tb_error("ports_replay_entry: no corrupted idle flit came before an entry");
  script(0, 0, 0, home_line(1, 24700));
  run_script("read after the last entry");
  repeat (400) @(posedge clk);
  apb_write(1, 12'h030, 32'd64);
endtask

`SYS_TEST("ports_home_tag", test_ports_home_tag())
`SYS_TEST("ports_err_comp", test_ports_err_comp())
`SYS_TEST("ports_snoop_shared", test_ports_snoop_shared())
`SYS_TEST("ports_replay_wrap", test_ports_replay_wrap())
`SYS_TEST("ports_link_fall_entry", test_ports_link_fall_entry())
`SYS_TEST("ports_entry_credits", test_ports_entry_credits())
`SYS_TEST("ports_withdraw_nak", test_ports_withdraw_nak())
`SYS_TEST("ports_pm_race", test_ports_pm_race(test_cycles))
`SYS_TEST("ports_replay_entry", test_ports_replay_entry())
