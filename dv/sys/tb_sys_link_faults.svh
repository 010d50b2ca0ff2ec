// LINK POWER ENTRY MONITORS
for (genvar s = 0; s < SOCKETS; s++) begin : g_pm_open
  tb_pm_open_mon #(
      .NAME($sformatf("socket %0d link 0", s)),
      .SOCKET(s),
      .PEER(1 - s)
  ) u_mon (
      .clk(clk),
      .rst_n(rst_n && !bridge_reset[s]),
      .ignore(isolated[s]),
      .link_up(link_up[s]),
      .tx_valid(tx_valid[s]),
      .tx_data(tx_data[s]),
      .rx_valid(rx_valid[s]),
      .rx_data(rx_data[s]),
      .pm_req(pm_req[s]),
      .pm_ack(pm_ack[s]),
      .req_in_valid(req_in_valid[s]),
      .req_in(req_in[s]),
      .rsp_out_valid(rsp_out_valid[s]),
      .rsp_out(rsp_out[s]),
      .dat_in_valid(dat_in_valid[s]),
      .dat_in(dat_in[s])
  );
end

// GRANT WATCH
// Cycles at which the home's Data for a watched line reaches bridge 1 and
// bridge 0 hands the line's last beat to its requester.
line_addr_t read_watch_line = '1;
longint read_watch_proxy = -1;  // bridge 1's proxy read at its home agent
longint read_watch_grant = -1;  // the home's Data at bridge 1
longint read_watch_done = -1;
int read_watch_grant_state = -1;
bit read_watch_poison = 0;

always @(posedge clk) begin
  fab_req_t req;
  fab_dat_t dat;
  if (rst_n) begin
    req = fab_req_t'(req_out[1]);
    if (req_out_valid[1] === 1'b1 && req.addr == read_watch_line && read_watch_proxy < 0) read_watch_proxy = tb_cfg::now;
    dat = fab_dat_t'(dat_in[1]);
    if (dat_in_valid[1] === 1'b1 && dat.op == FDAT_DATA && dat.addr == read_watch_line && read_watch_grant < 0)
      read_watch_grant = tb_cfg::now;
    dat = fab_dat_t'(dat_out[0]);
    if (dat_out_valid[0] === 1'b1 && dat.op == FDAT_DATA && dat.addr == read_watch_line && dat.beat) begin
      read_watch_done = tb_cfg::now;
      read_watch_grant_state = int'(dat.state);
      read_watch_poison = dat.poison;
    end
  end
end

function automatic void watch_read(line_addr_t line);
  read_watch_line = line;
  read_watch_proxy = -1;
  read_watch_grant = -1;
  read_watch_done = -1;
  read_watch_grant_state = -1;
  read_watch_poison = 0;
endfunction

// FAR END FALLING SILENT
// Socket 0 reads a line of socket 1 while socket 1's home agent holds its
// grant. Once bridge 1 has acknowledged the LREQ_RD_SHARED, the PHY loses
// every flit toward socket 0 whole, with phy_link_up high, and bridge 0's own
// flits still arrive. Bridge 1 resends its data on its ack time-out and goes
// fatal at REPLAY_LIMIT. Bridge 0 sees no bad flit and has nothing to resend,
// yet its link must become fatal within Tdetect of bridge 1's error and the
// read must end with poisoned GRANT_ERR data within Tdrain after that
// (Interface specification, Completion bound and Fatal link error and drain).
localparam int SilentHomeLatency = 400;  // holds the grant well past the mute

task automatic test_far_silent();
  logic [31:0] status, errors, first, crc, count;
  line_addr_t line;
  longint mute_at;
  longint fatal_far;
  longint fatal_near;
  longint errors_before;
  int home_latency;
  int waited;
  for (int s = 0; s < SOCKETS; s++) begin
    apb_write(s, 12'h014, 32'h0);
    apb_write(s, 12'h040, 32'h1FE);
  end
  apb_read(0, 12'h050, count);
  tb_cfg::errors_allowed = 1;
  tb_cfg::poison_allowed = 1;
  home_latency = tb_cfg::home_latency;
  tb_cfg::home_latency = SilentHomeLatency;
  line = home_line(1, 510000);
  watch_read(line);
  errors_before = agent(0, 0).error_done;
  script(0, 0, 0, line);

  // mute once the request is acknowledged and before the grant
  waited = 0;
  while (read_watch_proxy < 0 || g_port_rules[0].u_link.tx_oldest != g_port_rules[0].u_link.tx_next_seq) begin
    @(posedge clk);
    if (++waited > 2000) $fatal(1, "[%0d] far_silent: the read never reached the home agent of socket 1", tb_cfg::now);
  end
  repeat (16) @(posedge clk);
  @(negedge clk);
  u_phy10.mute = 1;
  mute_at = tb_cfg::now;
  if (read_watch_grant >= 0) $fatal(1, "[%0d] far_silent: the grant reached bridge 1 before the mute", tb_cfg::now);
  $display("[%0d] far_silent: request acknowledged, every flit toward socket 0 is lost from now on", tb_cfg::now);

  waited = 0;
  while (!link_lost[1]) begin
    @(posedge clk);
    if (++waited > 40000) $fatal(1, "[%0d] far_silent: bridge 1 never reached its replay limit", tb_cfg::now);
  end
  fatal_far = tb_cfg::now;
  $display("[%0d] far_silent: bridge 1 stopped sending (grant at bridge 1 %0d cycles after the mute), Tdetect %0d, Tdrain %0d",
           tb_cfg::now, read_watch_grant - mute_at, tb_cfg::detect_bound, tb_cfg::drain_bound);

  // link fatal at bridge 0, then the read
  fatal_near = -1;
  while (tb_cfg::now - fatal_far <= tb_cfg::detect_bound + tb_cfg::drain_bound && (fatal_near < 0 || read_watch_done < 0))
    if (fatal_near < 0) begin
      apb_read(0, 12'h010, status);
      if (status[8] === 1'b1) fatal_near = tb_cfg::now;
    end else begin
      @(posedge clk);
    end
  apb_read(0, 12'h010, status);
  apb_read(0, 12'h040, errors);
  apb_read(0, 12'h044, first);
  apb_read(0, 12'h054, crc);
  $display("[%0d] far_silent: bridge 0 STATUS %h ERR_STATUS %h ERR_FIRST %h CRC_COUNT %0d irq %b, link fatal %0d cycles after bridge 1 stopped, read done %0d cycles after that with grant %0d poison %0d (-1 for never)",
           tb_cfg::now, status, errors, first, crc, irq[0], fatal_near < 0 ? -1 : fatal_near - fatal_far,
           fatal_near < 0 || read_watch_done < 0 ? -1 : read_watch_done - fatal_near, read_watch_grant_state, read_watch_poison);
  if (fatal_near < 0 || fatal_near - fatal_far > tb_cfg::detect_bound)
    tb_error($sformatf("far_silent: bridge 0 did not see its link fatal within Tdetect = %0d cycles of the far end's error",
                       tb_cfg::detect_bound));
  if (fatal_near >= 0 && (read_watch_done < 0 || read_watch_done - fatal_near > tb_cfg::drain_bound))
    tb_error($sformatf("far_silent: the read of line %h did not complete within Tdrain = %0d cycles of the link error",
                       line, tb_cfg::drain_bound));
  if (read_watch_done >= 0 && (read_watch_grant_state != GRANT_ERR || !read_watch_poison))
    tb_error($sformatf("far_silent: the read of line %h ended with grant %0d poison %0d, expected GRANT_ERR with poison",
                       line, read_watch_grant_state, read_watch_poison));
  if (read_watch_done >= 0 && agent(0, 0).error_done != errors_before + 1)
    tb_error($sformatf("far_silent: agent 0/0 saw %0d error completions, expected 1", agent(0, 0).error_done - errors_before));

  // error log of a fatal link error
  if (fatal_near >= 0) begin
    if (errors[4] !== 1'b1 && errors[5] !== 1'b1)
      tb_error($sformatf("far_silent: ERR_STATUS %h has neither ERR_REPLAY_LIMIT nor ERR_LINK_DOWN", errors));
    if (errors[8] !== 1'b1)
      tb_error($sformatf("far_silent: ERR_STATUS %h lacks ERR_REMOTE_ERROR for the drained read", errors));
    if (first[31] !== 1'b1 || first[11:8] !== 4'd5 || !(first[3:0] inside {4'd4, 4'd5}))
      tb_error($sformatf("far_silent: ERR_FIRST %h, expected a fatal link error of link 0 (source 5)", first));
    if (irq[0] !== 1'b1) tb_error("far_silent: irq of bridge 0 is low after its fatal link error");
  end
  if (crc !== 0) tb_error($sformatf("far_silent: bridge 0 counted %0d CRC errors, the PHY corrupted none", crc));

  // recovery
  u_phy10.mute = 0;
  tb_cfg::home_latency = home_latency;
  tb_cfg::errors_allowed = 0;
  tb_cfg::poison_allowed = 0;
  do_reset(1, 20);
  bring_up();
  for (int k = 0; k < 8; k++) script(0, k, k % 2, home_line(1, 510100 + k));
  run_script("reads after the recovery");
endtask

// STANDBY WITH GRANTS QUEUED FOR THE DAT PORT
// Twelve agents of socket 0 read lines of socket 1 at once, while socket 0's
// fabric grants one DAT credit and returns it B cycles after each use, so the
// grants leave one line per 2B cycles and each CompAck follows its line over
// the link. STANDBY_IDLE is 16. The link power monitor fails every
// LCTL_PM_REQ or LCTL_PM_ACK that socket 0 sends on the link while one of the
// reads is still open there (Interface specification, Link power states).
localparam int OpenReaders = 12;

task automatic test_pm_open_reads();
  longint judged;
  longint first_done;
  longint last_done;
  class_reset(0, CLASS_DAT, 1, tb_cfg::fair);
  for (int s = 0; s < SOCKETS; s++) apb_write(s, 12'h030, 32'd16);
  repeat (400) @(posedge clk);
  judged = g_pm_open[0].u_mon.judged_flits;
  for (int a = 0; a < OpenReaders; a++) begin
    agent(0, a).latency_max = 0;
    script(0, a, 0, home_line(1, 520000 + a));
  end
  run_script("twelve reads under one DAT credit");
  repeat (1000) @(posedge clk);
  first_done = -1;
  last_done = 0;
  for (int a = 0; a < OpenReaders; a++) begin
    if (first_done < 0 || agent(0, a).latency_max < first_done) first_done = agent(0, a).latency_max;
    if (agent(0, a).latency_max > last_done) last_done = agent(0, a).latency_max;
  end
  $display("[%0d] pm_open_reads: reads took %0d to %0d cycles, %0d handshake flits of socket 0 judged, %0d sent with work open",
           tb_cfg::now, first_done, last_done, g_pm_open[0].u_mon.judged_flits - judged, g_pm_open[0].u_mon.violations);
  if (g_pm_open[0].u_mon.judged_flits == judged)
    tb_error("pm_open_reads: socket 0 sent no LCTL_PM_REQ or LCTL_PM_ACK on its link, so nothing was judged");
  for (int s = 0; s < SOCKETS; s++) apb_write(s, 12'h030, 32'd64);
  class_restore();
endtask

`SYS_TEST("far_silent", test_far_silent())
`SYS_TEST("pm_open_reads", test_pm_open_reads())
