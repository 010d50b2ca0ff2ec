// PORT RULE MONITORS
for (genvar s = 0; s < SOCKETS; s++) begin : g_port_rules
  tb_fabric_rules #(
      .NAME($sformatf("socket %0d fabric", s))
  ) u_fabric (
      .clk(clk),
      .rst_n(bridge_rst_n[s]),
      .rsp_out_valid(rsp_out_valid[s]),
      .rsp_out(rsp_out[s]),
      .dat_out_valid(dat_out_valid[s]),
      .dat_out(dat_out[s])
  );

  for (genvar l = 0; l < LINKS; l++) begin : g_link
    tb_link_rules #(
        .NAME($sformatf("socket %0d link %0d", s, l)),
        .SOCKET(s),
        .PEER(peer_of(s, l)),
        .BEATS(BEATS),
        .REQ_CREDITS(21),
        .SNP_CREDITS(10)
    ) u_link (
        .clk(clk),
        .rst_n(bridge_rst_n[s]),
        .ignore(1'b0),
        .link_up(link_up[s][l]),
        .tx_valid(tx_valid[s][l]),
        .tx_data(tx_data[s][l*LANE_W+:LANE_W]),
        .rx_valid(rx_valid[s][l]),
        .rx_data(rx_data[s][l*LANE_W+:LANE_W]),
        .pm_req(pm_req[s][2*l+:2]),
        .pm_ack(pm_ack[s][l])
    );
  end
end

final $display("port rules fired:%s", tb_port_rules_pkg::tb_port_rules::summary());

// BAD CRC JUST BEFORE A STANDBY ENTRY
// Socket 0 initiates standby on its link to socket 1, which answers with
// LCTL_PM_ACK and is committed. The PHY then corrupts the first idle flit
// that socket 0 sends a given number of cycles after that answer, so that in
// some rounds the flit reaches socket 1 just before phy_pm_ack. After the
// exit socket 1 may request no replay for it.
task automatic test_ports_replay_entry();
  longint acks;
  longint corrupted;
  int waited;
  int late;
  apb_write(1, 12'h030, 32'd200);
  late = 0;
  for (int offset = 0; offset <= 16; offset++) begin
    script(0, 0, 0, home_line(1, 24000 + offset));
    run_script("read before the entry");
    acks = g_port_rules[1].g_link[2].u_link.ctl_sent[LCTL_PM_ACK];
    waited = 0;
    while (g_port_rules[1].g_link[2].u_link.ctl_sent[LCTL_PM_ACK] == acks) begin
      @(posedge clk);
      if (++waited > 20000) $fatal(1, "ports_replay_entry: socket 1 never answered LCTL_PM_ACK");
    end
    repeat (offset) @(posedge clk);
    @(negedge clk);
    corrupted = g_socket[0].g_link[0].u_phy.corrupted[FLIT_IDLE];
    g_socket[0].g_link[0].u_phy.corrupt_kind = FLIT_IDLE;
    g_socket[0].g_link[0].u_phy.corrupt_left = 1;
    waited = 0;
    while (pm_ack[1][2] !== 1'b1 || pm_req[1][5:4] == PM_ACTIVE) begin
      @(posedge clk);
      if (++waited > 2000) break;
    end
    @(negedge clk);
    g_socket[0].g_link[0].u_phy.corrupt_left = 0;
    g_socket[0].g_link[0].u_phy.corrupt_kind = -1;
    if (g_socket[0].g_link[0].u_phy.corrupted[FLIT_IDLE] > corrupted && waited < 2000) late++;
    repeat (200) @(posedge clk);
  end
  $display("ports_replay_entry: %0d rounds with an idle flit corrupted before the entry", late);
  if (late == 0) tb_error("ports_replay_entry: no corrupted idle flit came before an entry");
  script(0, 0, 0, home_line(1, 24100));
  run_script("read after the last entry");
  repeat (400) @(posedge clk);
  apb_write(1, 12'h030, 32'd64);
endtask

// HANDSHAKES RACING SPARSE WORK
// Every socket runs sparse random traffic with STANDBY_IDLE at 8, so entries
// start on every link and work arrives at either end during the handshake.
task automatic test_ports_pm_race(input int cycles);
  line_addr_t pool[$];
  longint wakes;
  for (int s = 0; s < SOCKETS; s++) apb_write(s, 12'h030, 32'd8);
  pool.delete();
  for (int h = 0; h < SOCKETS; h++) for (int k = 0; k < 16; k++) pool.push_back(shared_line(h, k));
  for (int s = 0; s < SOCKETS; s++) random_traffic(s, 0, REQUESTERS, pool, 2, 300, -1);
  repeat (cycles) @(posedge clk);
  stop_traffic();
  wait_idle(tb_cfg::drain_limit, "sparse traffic");
  wakes = 0;
  for (int s = 0; s < SOCKETS; s++) for (int l = 0; l < LINKS; l++) wakes += link_ctl[s][l][LCTL_PM_WAKE];
  $display("ports_pm_race: %0d LCTL_PM_WAKE sent over all links", wakes);
  if (wakes == 0) tb_error("ports_pm_race: no withdrawal happened");
  for (int s = 0; s < SOCKETS; s++) apb_write(s, 12'h030, 32'd64);
endtask

`QUAD_TEST("ports_replay_entry", test_ports_replay_entry())
`QUAD_TEST("ports_pm_race", test_ports_pm_race(test_cycles))
