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

// DRAINED READS
// Every read that bridge 0 ends with Data GRANT_ERR or poison is kept with
// the cycle of its second beat. The Errors table logs ERR_REMOTE_ERROR for a
// read drained at a fatal link error but not for GRANT_ERR data sent by the
// peer, so the link requests of bridge 0 that bridge 1 answered with
// GRANT_ERR data or LRSP_ERR_COMP are taken from the flits bridge 1 hands
// its PHY, replays included.
typedef struct {
  longint cycle;
  line_addr_t line;
  bit whole;  // both beats GRANT_ERR with poison
} poisoned_read_t;

bit drain_watch_on = 0;
poisoned_read_t poisoned_reads[$];
logic [1:0] read_beats[int];  // by {dst, tag}
bit read_poisoned[int];
bit read_whole[int];
line_addr_t request_line[tag_t];  // bridge 0's link requests by src_tag
bit peer_error_line[line_addr_t];

function automatic void note_link_flit(int from, logic [FLIT_W-1:0] flit);
  flit_trailer_t trailer;
  flit_hdr_t header;
  data_tag_t data_tag;
  trailer = flit[FLIT_W-1:FLIT_PAYLOAD_W];
  if (trailer.kind == FLIT_CONTROL) begin
    for (int h = 0; h < HDRS_PER_FLIT; h++) begin
      header = flit[h*HDR_W+:HDR_W];
      if (!header.valid) continue;
      if (from == 0 && header.vc == VC_REQ && header.src_tag.space == TAG_OUT) request_line[header.src_tag] = header.addr;
      if (from == 1 && header.vc == VC_RSP && header.op == LRSP_ERR_COMP && request_line.exists(header.dst_tag))
        peer_error_line[request_line[header.dst_tag]] = 1;
    end
  end else if (trailer.kind == FLIT_DATA && from == 1) begin
    data_tag = trailer.kind_field;
    if (data_tag.tag.space == TAG_OUT && data_tag.meta == 2'(GRANT_ERR) && request_line.exists(data_tag.tag))
      peer_error_line[request_line[data_tag.tag]] = 1;
  end
endfunction

always @(posedge clk) begin
  fab_dat_t dat;
  poisoned_read_t read;
  int key;
  if (rst_n && drain_watch_on) begin
    if (tx_valid[0] === 1'b1) note_link_flit(0, tx_data[0]);
    if (tx_valid[1] === 1'b1) note_link_flit(1, tx_data[1]);
    dat = fab_dat_t'(dat_out[0]);
    if (dat_out_valid[0] === 1'b1 && dat.op == FDAT_DATA) begin
      key = int'(dat.dst) * 256 + int'(dat.tag);
      if (!read_beats.exists(key)) begin
        read_beats[key] = 2'b00;
        read_poisoned[key] = 0;
        read_whole[key] = 1;
      end
      read_beats[key][dat.beat] = 1'b1;
      if (dat.state == GRANT_ERR || dat.poison) read_poisoned[key] = 1;
      if (dat.state != GRANT_ERR || !dat.poison) read_whole[key] = 0;
      if (read_beats[key] == 2'b11) begin
        if (read_poisoned[key]) begin
          read.cycle = tb_cfg::now;
          read.line = dat.addr;
          read.whole = read_whole[key];
          poisoned_reads.push_back(read);
        end
        read_beats.delete(key);
        read_poisoned.delete(key);
        read_whole.delete(key);
      end
    end
  end
end

function automatic void drain_watch_start();
  poisoned_reads.delete();
  read_beats.delete();
  read_poisoned.delete();
  read_whole.delete();
  request_line.delete();
  peer_error_line.delete();
  drain_watch_on = 1;
endfunction

// Reads ended with two beats of GRANT_ERR and poison from a cycle on, for
// lines that bridge 1 never answered with an error of its own.
function automatic int drained_reads(longint after);
  int count;
  count = 0;
  foreach (poisoned_reads[k])
    if (poisoned_reads[k].whole && poisoned_reads[k].cycle >= after && !peer_error_line.exists(poisoned_reads[k].line))
      count++;
  return count;
endfunction

// The error log of bridge 0 after a fatal error of link 0 with code given.
// The link's error is logged once and is the first error, and it carries no
// line address. Each drained read adds one ERR_REMOTE_ERROR to ERR_COUNT,
// while ERR_CRC counts only in CRC_COUNT (Registers).
task automatic check_drain_log(input string name, input int code, input logic [31:0] count_before, input longint fault,
                               input int reads);
  logic [31:0] errors, first, low, high, count;
  int drained;
  int torn;
  repeat (4) @(posedge clk);
  apb_read(0, 12'h040, errors);
  apb_read(0, 12'h044, first);
  apb_read(0, 12'h048, low);
  apb_read(0, 12'h04C, high);
  apb_read(0, 12'h050, count);
  drain_watch_on = 0;
  drained = drained_reads(fault);
  torn = 0;
  foreach (poisoned_reads[k]) if (!poisoned_reads[k].whole) torn++;
  $display("[%0d] %s: %0d reads drained with GRANT_ERR since cycle %0d, %0d of %0d link requests answered with an error by bridge 1; bridge 0 ERR_STATUS %h ERR_FIRST %h ERR_ADDR %h ERR_COUNT grew by %0d",
           tb_cfg::now, name, drained, fault, peer_error_line.size(), request_line.size(), errors, first,
           {high[9:0], low}, count - count_before);
  if (request_line.size() < reads)
    tb_error($sformatf("%s: only %0d link requests of bridge 0 seen, so the answers of bridge 1 cannot be matched", name,
                       request_line.size()));
  if (drained != reads)
    tb_error($sformatf("%s: %0d reads ended with GRANT_ERR data that bridge 1 never sent, expected %0d", name, drained,
                       reads));
  if (torn != 0) tb_error($sformatf("%s: %0d reads mixed poisoned and clean beats", name, torn));
  if (drained > 0 && errors[8] !== 1'b1)
    tb_error($sformatf("%s: ERR_STATUS %h lacks ERR_REMOTE_ERROR for the drained reads", name, errors));
  if (count - count_before !== 32'(1 + drained))
    tb_error($sformatf("%s: ERR_COUNT grew by %0d, expected 1 for the link's error and %0d for the drained reads", name,
                       count - count_before, drained));
  if (first[31] !== 1'b1 || first[11:8] !== 4'd5 || first[3:0] !== 4'(code))
    tb_error($sformatf("%s: ERR_FIRST %h, expected code %0d of link 0 (source 5)", name, first, code));
  if ({high[9:0], low} !== '0)
    tb_error($sformatf("%s: ERR_ADDR %h, the link's error has no line address", name, {high[9:0], low}));
endtask

// FAR END FALLING SILENT
// Socket 0 reads a line of socket 1 while socket 1's home agent holds its
// grant. Once bridge 1 has acknowledged the LREQ_RD_SHARED, the PHY loses
// every flit toward socket 0 whole, with phy_link_up high, and bridge 0's own
// flits still arrive. Bridge 1 resends its data on its ack time-out and goes
// fatal at REPLAY_LIMIT. Bridge 0 sees no bad flit and has nothing to resend,
// so only its receive time-out can end the wait (Interface specification,
// Sequence numbers, acknowledgements and replay). Its link must become fatal
// with ERR_REPLAY_LIMIT within Tdetect of bridge 1's error, and the read must
// end with poisoned GRANT_ERR data within Tdrain after that (Completion bound,
// Fatal link error and drain). The error is timed at bridge 0's irq and the
// last good flit at its receive port. far_silent_drain_log also checks the
// error log that the Errors table gives the drain: ERR_REMOTE_ERROR, one
// count more than the link's error, and ERR_FIRST still that error.
localparam int SilentHomeLatency = 400;  // holds the grant well past the mute
localparam int SilentLimit = 8;  // REPLAY_LIMIT after reset
localparam int SilentSlack = 16;  // the 16 cycles of the Completion bound figure for the receive time-out

longint silent_good_last = -1;
longint silent_irq = -1;
longint silent_far = -1;

always @(posedge clk) begin
  flit_trailer_t trailer;
  if (rst_n) begin
    trailer = rx_data[0][FLIT_W-1:FLIT_PAYLOAD_W];
    if (rx_valid[0] === 1'b1 && link_up[0] === 1'b1 &&
        trailer.crc === tb_crc16({rx_data[0][FLIT_PAYLOAD_W+31:FLIT_PAYLOAD_W], rx_data[0][FLIT_PAYLOAD_W-1:0]}))
      silent_good_last = tb_cfg::now;
    if (irq[0] === 1'b1 && silent_irq < 0) silent_irq = tb_cfg::now;
    if (link_lost[1] && silent_far < 0) silent_far = tb_cfg::now;
  end
end

task automatic test_far_silent(input bit drain_log);
  logic [31:0] status, errors, first, crc, count_before;
  line_addr_t line;
  longint mute_at;
  longint quiet;
  longint errors_before;
  int home_latency;
  int waited;
  for (int s = 0; s < SOCKETS; s++) begin
    apb_write(s, 12'h014, 32'h0);
    apb_write(s, 12'h040, 32'h1FE);
  end
  if (drain_log) begin
    apb_read(0, 12'h050, count_before);
    drain_watch_start();
  end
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
  silent_irq = -1;
  silent_far = -1;
  u_phy10.mute = 1;
  mute_at = tb_cfg::now;
  if (read_watch_grant >= 0) $fatal(1, "[%0d] far_silent: the grant reached bridge 1 before the mute", tb_cfg::now);
  $display("[%0d] far_silent: request acknowledged, every flit toward socket 0 is lost from now on", tb_cfg::now);

  // both ends fatal, then the read
  waited = 0;
  while (silent_far < 0 || silent_irq < 0 || read_watch_done < 0) begin
    @(posedge clk);
    if (++waited > 20000) break;
  end
  apb_read(0, 12'h010, status);
  apb_read(0, 12'h040, errors);
  apb_read(0, 12'h044, first);
  apb_read(0, 12'h054, crc);
  quiet = silent_irq - silent_good_last;
  $display("[%0d] far_silent: mute at %0d, grant at bridge 1 %0d, bridge 1 stopped %0d, last good flit at bridge 0 %0d, bridge 0 irq %0d, read done %0d (-1 for never)",
           tb_cfg::now, mute_at, read_watch_grant, silent_far, silent_good_last, silent_irq, read_watch_done);
  $display("[%0d] far_silent: bridge 0 STATUS %h ERR_STATUS %h ERR_FIRST %h CRC_COUNT %0d, error %0d cycles after bridge 1's and %0d after its last good flit, read done %0d cycles after it with grant %0d poison %0d; Tdetect %0d, Tdrain %0d",
           tb_cfg::now, status, errors, first, crc, silent_irq - silent_far, quiet, read_watch_done - silent_irq,
           read_watch_grant_state, read_watch_poison, tb_cfg::detect_bound, tb_cfg::drain_bound);
  if (silent_far < 0) tb_error("far_silent: bridge 1 never stopped sending");
  if (silent_irq < 0 || status[8] !== 1'b1) begin
    tb_error("far_silent: bridge 0 never raised a fatal link error");
  end else begin
    if (silent_far >= 0 && silent_irq - silent_far > tb_cfg::detect_bound)
      tb_error($sformatf("far_silent: bridge 0's error came %0d cycles after the far end's, Tdetect is %0d",
                         silent_irq - silent_far, tb_cfg::detect_bound));
    if (silent_far >= 0 && silent_irq - silent_far > (SilentLimit + 2) * 128 + tb_phy_cfg::latency + SilentSlack)
      tb_error($sformatf("far_silent: bridge 0's error came %0d cycles after the far end's, the receive time-out gives %0d",
                         silent_irq - silent_far, (SilentLimit + 2) * 128 + tb_phy_cfg::latency + SilentSlack));
    if (quiet < (SilentLimit + 1) * 128 || quiet > (SilentLimit + 2) * 128 + SilentSlack)
      tb_error($sformatf("far_silent: bridge 0's error came %0d cycles after its last good flit, the receive time-out allows %0d to %0d",
                         quiet, (SilentLimit + 1) * 128, (SilentLimit + 2) * 128 + SilentSlack));
    if (read_watch_done < 0 || read_watch_done - silent_irq > tb_cfg::drain_bound)
      tb_error($sformatf("far_silent: the read of line %h did not complete within Tdrain = %0d cycles of the link error",
                         line, tb_cfg::drain_bound));
    if (errors[4] !== 1'b1 || errors[5] !== 1'b0)
      tb_error($sformatf("far_silent: ERR_STATUS %h, expected ERR_REPLAY_LIMIT without ERR_LINK_DOWN", errors));
    if (drain_log && errors[8] !== 1'b1)
      tb_error($sformatf("far_silent: ERR_STATUS %h lacks ERR_REMOTE_ERROR for the drained read", errors));
    if (first[31] !== 1'b1 || first[11:8] !== 4'd5 || first[3:0] !== 4'd4)
      tb_error($sformatf("far_silent: ERR_FIRST %h, expected ERR_REPLAY_LIMIT of link 0 (source 5)", first));
  end
  if (read_watch_done >= 0 && (read_watch_grant_state != GRANT_ERR || !read_watch_poison))
    tb_error($sformatf("far_silent: the read of line %h ended with grant %0d poison %0d, expected GRANT_ERR with poison",
                       line, read_watch_grant_state, read_watch_poison));
  if (read_watch_done >= 0 && agent(0, 0).error_done != errors_before + 1)
    tb_error($sformatf("far_silent: agent 0/0 saw %0d error completions, expected 1", agent(0, 0).error_done - errors_before));
  if (crc !== 0) tb_error($sformatf("far_silent: bridge 0 counted %0d CRC errors, the PHY corrupted none", crc));
  if (drain_log) check_drain_log("far_silent_drain_log", 4, count_before, mute_at, 1);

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

// READS DRAINED AT A LINK FALL
// Agents 0 to 2 of socket 0 send RdOwn, RdShared and RdShared for three lines
// of socket 1, whose home agent holds its grants. Once bridge 1 has taken the
// three link requests and bridge 0 has every flit acknowledged, phy_link_up
// falls at both ends. Bridge 0 must log ERR_LINK_DOWN and end each read with
// two beats of Data GRANT_ERR with poison (Fatal link error and drain), and
// log one ERR_REMOTE_ERROR for each of them (Errors table).
localparam int FallReads = 3;
localparam int FallHomeLatency = 1000000;  // no grant before the platform reset

task automatic test_link_down_drain_log();
  logic [31:0] status, count_before;
  line_addr_t lines[FallReads];
  longint errors_before[FallReads];
  longint proxies;
  longint fall;
  int home_latency;
  int waited;
  bit open;
  for (int s = 0; s < SOCKETS; s++) begin
    apb_write(s, 12'h014, 32'h0);
    apb_write(s, 12'h040, 32'h1FE);
  end
  apb_read(0, 12'h050, count_before);
  drain_watch_start();
  tb_cfg::errors_allowed = 1;
  tb_cfg::poison_allowed = 1;
  home_latency = tb_cfg::home_latency;
  tb_cfg::home_latency = FallHomeLatency;
  proxies = fabric[1].bridge_requests;
  for (int k = 0; k < FallReads; k++) begin
    lines[k] = home_line(1, 550000 + k);
    errors_before[k] = agent(0, k).error_done;
    script(0, k, k == 0, lines[k]);
  end

  // fall once the proxy reads are at the home agent and every flit is acknowledged
  waited = 0;
  while (fabric[1].bridge_requests - proxies < FallReads ||
         g_port_rules[0].u_link.tx_oldest != g_port_rules[0].u_link.tx_next_seq) begin
    @(posedge clk);
    if (++waited > 4000) $fatal(1, "[%0d] link_down_drain_log: the reads never reached the home agent of socket 1", tb_cfg::now);
  end
  repeat (16) @(posedge clk);
  for (int k = 0; k < FallReads; k++)
    if (agent(0, k).miss.size() != 1)
      $fatal(1, "[%0d] link_down_drain_log: agent 0/%0d has no read open before the fall", tb_cfg::now, k);
  @(negedge clk);
  for (int s = 0; s < SOCKETS; s++) link_up[s] = 0;
  u_phy01.down = 1;
  u_phy10.down = 1;
  fall = tb_cfg::now;
  $display("[%0d] link_down_drain_log: link 0 down with %0d reads open at bridge 0, Tdrain %0d cycles", tb_cfg::now,
           FallReads, tb_cfg::drain_bound);
  @(negedge clk);
  for (int s = 0; s < SOCKETS; s++) link_quiet[s] = 1;

  // the three reads end
  waited = 0;
  do begin
    @(posedge clk);
    open = 0;
    for (int k = 0; k < FallReads; k++) if (agent(0, k).miss.size() != 0) open = 1;
  end while (open && ++waited <= tb_cfg::drain_bound);
  $display("[%0d] link_down_drain_log: reads open %0d cycles after the fall: %0d", tb_cfg::now, tb_cfg::now - fall, open);
  if (open) tb_error($sformatf("link_down_drain_log: a read was still open %0d cycles after the fall, Tdrain", waited));
  for (int k = 0; k < FallReads; k++)
    if (agent(0, k).error_done != errors_before[k] + 1)
      tb_error($sformatf("link_down_drain_log: the read of line %h by agent 0/%0d did not end with an error", lines[k], k));
  foreach (poisoned_reads[k])
    if (!(poisoned_reads[k].line inside {lines}) || poisoned_reads[k].cycle < fall)
      tb_error($sformatf("link_down_drain_log: GRANT_ERR data for line %h at cycle %0d, the fall was at %0d",
                         poisoned_reads[k].line, poisoned_reads[k].cycle, fall));
  apb_read(0, 12'h010, status);
  if (status[8] !== 1'b1) tb_error($sformatf("link_down_drain_log: STATUS %h, link 0 of bridge 0 not fatal", status));
  check_drain_log("link_down_drain_log", 5, count_before, fall, FallReads);

  // recovery
  u_phy01.down = 0;
  u_phy10.down = 0;
  for (int s = 0; s < SOCKETS; s++) link_quiet[s] = 0;
  tb_cfg::home_latency = home_latency;
  tb_cfg::errors_allowed = 0;
  tb_cfg::poison_allowed = 0;
  do_reset(1, 20);
  bring_up();
  for (int k = 0; k < 8; k++) script(0, k, k % 2, home_line(1, 550100 + k));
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

// STANDBY WITH SNOOP ANSWERS QUEUED FOR THE SNP PORT
// Agents of socket 0 read twelve lines of socket 1, and socket 0's fabric
// grants one SNP credit, returned B cycles after each use. Agents of socket
// 1 then store to the twelve lines at once, so bridge 1 snoops socket 0 for
// each of them and socket 0's fabric snoops leave one per B cycles. The
// monitor fails every LCTL_PM_REQ or LCTL_PM_ACK that bridge 1 sends while
// one of its snoops awaits its answer from socket 0.
task automatic test_pm_open_snoops();
  line_addr_t lines[OpenReaders];
  longint judged;
  longint snoops;
  class_reset(0, CLASS_SNP, 1, tb_cfg::fair);
  for (int s = 0; s < SOCKETS; s++) apb_write(s, 12'h030, 32'd16);
  for (int a = 0; a < OpenReaders; a++) begin
    lines[a] = home_line(1, 540000 + a);
    script(0, a, 0, lines[a]);
  end
  run_script("remote readers");
  repeat (400) @(posedge clk);
  judged = g_pm_open[1].u_mon.judged_flits;
  snoops = g_pm_open[1].u_mon.snoops_sent;
  for (int a = 0; a < OpenReaders; a++) script(1, a, 1, lines[a]);
  run_script("home writers");
  repeat (1000) @(posedge clk);
  for (int a = 0; a < OpenReaders; a++) expect_state(0, a, lines[a], ST_I);
  $display("[%0d] pm_open_snoops: bridge 1 sent %0d snoops to socket 0, %0d of its handshake flits judged, %0d sent with work open",
           tb_cfg::now, g_pm_open[1].u_mon.snoops_sent - snoops, g_pm_open[1].u_mon.judged_flits - judged,
           g_pm_open[1].u_mon.violations);
  if (g_pm_open[1].u_mon.snoops_sent - snoops < OpenReaders)
    tb_error("pm_open_snoops: bridge 1 sent fewer snoops to socket 0 than lines were written");
  if (g_pm_open[1].u_mon.judged_flits == judged)
    tb_error("pm_open_snoops: bridge 1 sent no LCTL_PM_REQ or LCTL_PM_ACK on its link, so nothing was judged");
  for (int s = 0; s < SOCKETS; s++) apb_write(s, 12'h030, 32'd64);
  class_restore();
endtask

`SYS_TESTS({"far_silent", "far_silent_drain_log"}, test_far_silent(test_name == "far_silent_drain_log"))
`SYS_TEST("link_down_drain_log", test_link_down_drain_log())
`SYS_TEST("pm_open_reads", test_pm_open_reads())
`SYS_TEST("pm_open_snoops", test_pm_open_snoops())
