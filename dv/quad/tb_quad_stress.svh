// FAIR BACKPRESSURE AT ONE CLASS
// The fabric of socket s grants its bridge credits of one class and returns
// each of them delay cycles after its use. The knobs take effect at the reset.
task automatic class_reset(input int s, input tb_class_e cls, input int credits, input int delay);
  fabric[s].egress_grant[cls] = credits;
  fabric[s].egress_return[cls] = delay;
  do_reset(1, 20);
  bring_up();
endtask

task automatic class_restore();
  for (int s = 0; s < SOCKETS; s++)
    for (int c = 0; c < CLASSES; c++) begin
      fabric[s].egress_grant[c] = 0;
      fabric[s].egress_return[c] = 0;
    end
endtask

function automatic longint oldest_miss(input int s, output int who, output line_addr_t line);
  tb_cache_agent requester;
  longint age;
  age = -1;
  for (int a = 0; a < REQUESTERS; a++) begin
    requester = agent(s, a);
    foreach (requester.miss[txn])
      if (tb_cfg::now - requester.miss[txn].issued > age) begin
        age = tb_cfg::now - requester.miss[txn].issued;
        who = a;
        line = requester.miss[txn].line;
      end
  end
  return age;
endfunction

// OUTBOUND DATA UNDER ONE DAT CREDIT
// Socket 0 reads fresh lines of the three other sockets, two open per agent,
// while its fabric returns each DAT credit B cycles after its use. Each beat
// waits B cycles for its credit, plus up to 3 for the pulse and the beat to
// pass the port registers. A read waits for at most the lines of the other
// 63 outbound entries, so it completes within the unloaded read 2h + A + 2B
// and 64 x 2 (B + 3) more. Treq for the run is far looser here.
function automatic longint data_queue_bound();
  return 2 * tb_footprint::terms.hop + tb_cfg::home_latency + 2 * tb_cfg::fair +
      OUT_ENTRIES * BEATS_PER_LINE * (tb_cfg::fair + 3);
endfunction

task automatic test_out_data_fair(input int cycles);
  line_addr_t pool[$];
  line_addr_t line;
  longint bound;
  longint age;
  longint done;
  longint longest;
  int who;
  bit reported;
  class_reset(0, CLASS_DAT, 1, tb_cfg::fair);
  for (int a = 0; a < REQUESTERS; a++) begin
    pool.delete();
    for (int k = 0; k < 4096; k++) pool.push_back(home_line(1 + a % 3, 200000 + a * 4096 + k));
    agent(0, a).pool = pool;
    agent(0, a).sequential = 1;
    agent(0, a).cursor = 0;
    agent(0, a).issue_pm = 1000;
    agent(0, a).store_pm = 0;
    agent(0, a).max_out = 2;
    agent(0, a).budget = -1;
    agent(0, a).latency_max = 0;
    agent(0, a).misses_done = 0;
  end
  bound = data_queue_bound();
  $display("[%0d] out_data_fair: one DAT credit at socket 0, returned %0d cycles after each use, read bound %0d cycles",
           tb_cfg::now, tb_cfg::fair, bound);

  reported = 0;
  for (int t = 0; t < cycles; t += 64) begin
    repeat (64) @(posedge clk);
    age = oldest_miss(0, who, line);
    if (age > bound && !reported) begin
      tb_error($sformatf("out_data_fair: agent 0/%0d read of line %h open for %0d cycles under load, bound %0d", who, line,
                         age, bound));
      reported = 1;
    end
  end
  age = oldest_miss(0, who, line);
  done = 0;
  for (int a = 0; a < REQUESTERS; a++) done += agent(0, a).misses_done;
  $display("[%0d] out_data_fair: %0d reads done in %0d cycles, oldest open read %0d cycles (agent 0/%0d, line %h)",
           tb_cfg::now, done, cycles, age, who, line);
  if (done == 0) tb_error("out_data_fair: no read completed");
  stop_traffic();
  wait_idle(tb_cfg::drain_limit, "reads under one DAT credit");
  longest = 0;
  for (int a = 0; a < REQUESTERS; a++) if (agent(0, a).latency_max > longest) longest = agent(0, a).latency_max;
  $display("out_data_fair: longest read %0d cycles, bound %0d", longest, bound);
  if (longest > bound) tb_error($sformatf("out_data_fair: a read took %0d cycles, bound %0d", longest, bound));
  for (int a = 0; a < REQUESTERS; a++) agent(0, a).max_out = 4;
  class_restore();
endtask

// DRAIN UNDER NEW REQUESTS
// Sixteen reads of eight lines of socket 1 are open at socket 0, half of
// them parked, when link 0-1 falls. The agents then offer fresh reads of
// socket 1 as fast as their credits allow, and the fabric returns each RSP
// credit B cycles after its use. The old reads must still end within Tdrain.
task automatic test_drain_fair(input int cycles);
  line_addr_t lines[8];
  line_addr_t pool[$];
  tb_cache_agent requester;
  int txn_of[REQUESTERS];
  longint done_at[REQUESTERS];
  longint fall;
  longint last;
  longint errors;
  int waited;
  int late;
  longint limit;
  class_reset(0, CLASS_RSP, 1, tb_cfg::fair);
  for (int s = 0; s < SOCKETS; s++) apb_write(s, 12'h040, 32'h1FE);
  for (int k = 0; k < 8; k++) lines[k] = home_line(1, 300000 + k);
  for (int a = 0; a < REQUESTERS; a++) script(0, a, 0, lines[a % 8]);

  // fall once the eight owners are at the home agent
  waited = 0;
  while (fabric[1].home.waiting.size() + fabric[1].home.ctx.size() < 8) begin
    @(posedge clk);
    if (++waited > 2000) $fatal(1, "[%0d] drain_fair: the reads never reached the home agent", tb_cfg::now);
  end
  for (int a = 0; a < REQUESTERS; a++) begin
    requester = agent(0, a);
    txn_of[a] = -1;
    done_at[a] = -1;
    foreach (requester.miss[txn]) txn_of[a] = txn;
    if (txn_of[a] < 0) $fatal(1, "[%0d] drain_fair: agent 0/%0d has no read open at the fall", tb_cfg::now, a);
  end
  tb_cfg::errors_allowed = 1;
  tb_cfg::poison_allowed = 1;
  drop_link(0, 1);
  fall = tb_cfg::now;
  // two reads per line, so each has at most one request ahead
  limit = tb_cfg::drain_bound + tb_cfg::drain_step;
  $display("[%0d] drain_fair: link 0-1 down with 16 reads open, Tdrain %0d cycles", tb_cfg::now, limit);

  // new reads as fast as the credits allow
  for (int a = 0; a < REQUESTERS; a++) begin
    pool.delete();
    for (int k = 0; k < 4096; k++) pool.push_back(home_line(1, 310000 + a * 4096 + k));
    agent(0, a).pool = pool;
    agent(0, a).sequential = 1;
    agent(0, a).cursor = 0;
    agent(0, a).issue_pm = 1000;
    agent(0, a).store_pm = 0;
    agent(0, a).budget = -1;
  end
  errors = 0;
  for (int a = 0; a < REQUESTERS; a++) errors -= agent(0, a).error_done;
  for (int t = 0; t < cycles; t++) begin
    @(posedge clk);
    for (int a = 0; a < REQUESTERS; a++)
      if (done_at[a] < 0 && !agent(0, a).miss.exists(txn_of[a])) done_at[a] = tb_cfg::now;
  end
  stop_traffic();
  while (!all_idle()) begin
    @(posedge clk);
    for (int a = 0; a < REQUESTERS; a++)
      if (done_at[a] < 0 && !agent(0, a).miss.exists(txn_of[a])) done_at[a] = tb_cfg::now;
    if (tb_cfg::now - fall > tb_cfg::drain_limit) break;
  end

  late = 0;
  last = 0;
  for (int a = 0; a < REQUESTERS; a++) begin
    if (done_at[a] < 0) done_at[a] = tb_cfg::now;
    if (done_at[a] - fall > last) last = done_at[a] - fall;
    if (done_at[a] - fall > limit) late++;
  end
  for (int a = 0; a < REQUESTERS; a++) errors += agent(0, a).error_done;
  $display("[%0d] drain_fair: %0d reads ended with an error after the fall, the 16 old ones up to %0d cycles after it, %0d of them after Tdrain %0d",
           tb_cfg::now, errors, last, late, limit);
  if (late != 0)
    tb_error($sformatf("drain_fair: %0d reads open at the fall ended after Tdrain, the last %0d cycles after it", late, last));
  if (errors <= REQUESTERS) tb_error("drain_fair: no new read ended with an error after the fall");
  wait_idle(tb_cfg::drain_limit, "drain under new reads");

  // recovery
  class_restore();
  for (int s = 0; s < SOCKETS; s++) for (int l = 0; l < LINKS; l++) fall_cycle[s][l] = -1;
  tb_cfg::errors_allowed = 0;
  tb_cfg::poison_allowed = 0;
  do_reset(1, 20);
  bring_up();
  for (int k = 0; k < 8; k++) script(0, k, k % 2, home_line(1 + k % 3, 300100 + k));
  run_script("reads after the recovery");
endtask

// REMOTE SNOOP ORDER
// A remote snoop's answer, LRSP_SNP_* or its data flits, may leave only after
// the bridge has received the combined response of the fabric snoop it
// broadcast for it. Snoops are taken from the peer's first-time flits and
// keyed by the two sockets and their src_tag, which the answer carries as
// dst_tag.
typedef struct {
  line_addr_t line;
  bit broadcast;
  logic [7:0] key;  // home_tag of the fabric snoop
  bit combined;
  bit answered;
  longint arrived;
} rsnp_t;

bit rsnp_on = 0;
rsnp_t rsnp_open[int];
int rsnp_seq[SOCKETS][LINKS];  // next new seq sent on each link
int rsnp_beat[SOCKETS][LINKS];
logic [FLIT_W-1:0] rsnp_flit[SOCKETS][LINKS];
longint rsnp_taken;
longint rsnp_checked;
longint rsnp_early;
longint rsnp_unmatched;

function automatic int rsnp_key(int s, int peer, logic [7:0] tag);
  return (s * SOCKETS + peer) * 256 + int'(tag);
endfunction

function automatic bit first_time(int s, int l, logic [FLIT_W-1:0] flit);
  flit_trailer_t trailer;
  trailer = flit[FLIT_W-1:FLIT_PAYLOAD_W];
  if (trailer.kind != FLIT_CONTROL && trailer.kind != FLIT_DATA) return 0;
  if (int'(trailer.seq) != rsnp_seq[s][l]) return 0;
  rsnp_seq[s][l] = (rsnp_seq[s][l] + 1) % 128;
  return 1;
endfunction

// a flit that peer sends to socket s
function automatic void rsnp_arrive(int s, int peer, logic [FLIT_W-1:0] flit);
  flit_trailer_t trailer;
  flit_hdr_t header;
  rsnp_t entry;
  trailer = flit[FLIT_W-1:FLIT_PAYLOAD_W];
  if (trailer.kind != FLIT_CONTROL) return;
  for (int h = 0; h < HDRS_PER_FLIT; h++) begin
    header = flit[h*HDR_W+:HDR_W];
    if (!header.valid || header.vc != VC_SNP) continue;
    entry = '{line: header.addr, broadcast: 0, key: '0, combined: 0, answered: 0, arrived: tb_cfg::now};
    rsnp_open[rsnp_key(s, peer, header.src_tag)] = entry;
    rsnp_taken++;
  end
endfunction

function automatic void rsnp_broadcast(int s, fab_snp_t snp);
  int pick;
  pick = -1;
  foreach (rsnp_open[k])
    if (k / (256 * SOCKETS) == s && rsnp_open[k].line == snp.addr && !rsnp_open[k].broadcast &&
        (pick < 0 || rsnp_open[k].arrived < rsnp_open[pick].arrived))
      pick = k;
  if (pick < 0) begin
    rsnp_unmatched++;
    return;
  end
  rsnp_open[pick].broadcast = 1;
  rsnp_open[pick].key = snp.home_tag;
endfunction

function automatic void rsnp_combined(int s, logic [7:0] tag);
  foreach (rsnp_open[k])
    if (k / (256 * SOCKETS) == s && rsnp_open[k].broadcast && rsnp_open[k].key == tag) rsnp_open[k].combined = 1;
endfunction

function automatic void rsnp_answer(int s, int key, string what);
  string where;
  if (!rsnp_open.exists(key) || rsnp_open[key].answered) return;
  rsnp_open[key].answered = 1;
  rsnp_checked++;
  if (!rsnp_open[key].combined) begin
    where = "not yet broadcast";
    if (rsnp_open[key].broadcast) where = "broadcast, no answer yet";
    rsnp_early++;
    tb_error($sformatf("socket %0d answered the remote snoop of line %h from socket %0d (tag %h) with %s before the combined response of its fabric snoop (%s)",
                       s, rsnp_open[key].line, (key / 256) % SOCKETS, key % 256, what,
                       where));
  end
endfunction

// a flit that socket s sends to peer
function automatic void rsnp_leave(int s, int peer, logic [FLIT_W-1:0] flit);
  flit_trailer_t trailer;
  flit_hdr_t header;
  data_tag_t data_tag;
  int key;
  trailer = flit[FLIT_W-1:FLIT_PAYLOAD_W];
  if (trailer.kind == FLIT_DATA) begin
    data_tag = trailer.kind_field;
    if (data_tag.tag.space == TAG_OUT || !(data_tag.meta inside {DMETA_SNP_I, DMETA_SNP_S})) return;
    key = rsnp_key(s, peer, data_tag.tag);
    if (!data_tag.beat) rsnp_answer(s, key, data_meta_e'(data_tag.meta) == DMETA_SNP_I ? "DMETA_SNP_I data" : "DMETA_SNP_S data");
    else if (rsnp_open.exists(key) && rsnp_open[key].answered) rsnp_open.delete(key);
    return;
  end
  for (int h = 0; h < HDRS_PER_FLIT; h++) begin
    header = flit[h*HDR_W+:HDR_W];
    if (!header.valid || header.vc != VC_RSP || !(header.op inside {LRSP_SNP_I, LRSP_SNP_S})) continue;
    key = rsnp_key(s, peer, header.dst_tag);
    rsnp_answer(s, key, link_rsp_op_e'(header.op) == LRSP_SNP_I ? "LRSP_SNP_I" : "LRSP_SNP_S");
    if (rsnp_open.exists(key)) rsnp_open.delete(key);
  end
endfunction

always @(posedge clk) begin
  fab_rsp_t rsp;
  fab_dat_t dat;
  logic [FLIT_W-1:0] whole[SOCKETS][LINKS];
  bit ready[SOCKETS][LINKS];

  // whole flits of this cycle
  for (int s = 0; s < SOCKETS; s++)
    for (int l = 0; l < LINKS; l++) begin
      ready[s][l] = 0;
      if (bridge_rst_n[s] !== 1'b1) begin
        rsnp_seq[s][l] = 0;
        rsnp_beat[s][l] = 0;
      end else if (tx_valid[s][l] === 1'b1) begin
        rsnp_flit[s][l][rsnp_beat[s][l]*LANE_W+:LANE_W] = tx_data[s][l*LANE_W+:LANE_W];
        rsnp_beat[s][l] = (rsnp_beat[s][l] + 1) % BEATS;
        if (rsnp_beat[s][l] == 0) begin
          whole[s][l] = rsnp_flit[s][l];
          ready[s][l] = first_time(s, l, whole[s][l]);
        end
      end else begin
        rsnp_beat[s][l] = 0;
      end
    end
  if (!rst_n) begin
    rsnp_open.delete();
  end else if (rsnp_on) begin
    // answers before the combined responses of the same cycle
    for (int s = 0; s < SOCKETS; s++)
      for (int l = 0; l < LINKS; l++) if (ready[s][l]) rsnp_leave(s, peer_of(s, l), whole[s][l]);
    for (int s = 0; s < SOCKETS; s++) begin
      if (rsp_in_valid[s] === 1'b1) begin
        rsp = fab_rsp_t'(rsp_in[s]);
        if (rsp.op inside {FRSP_SNP_I, FRSP_SNP_S, FRSP_SNP_POISON}) rsnp_combined(s, rsp.tag);
      end
      if (dat_in_valid[s] === 1'b1) begin
        dat = fab_dat_t'(dat_in[s]);
        if (dat.op == FDAT_SNP_DATA && dat.beat) rsnp_combined(s, dat.tag);
      end
      if (snp_out_valid[s] === 1'b1) rsnp_broadcast(s, fab_snp_t'(snp_out[s]));
    end
    for (int s = 0; s < SOCKETS; s++)
      for (int l = 0; l < LINKS; l++) if (ready[s][l]) rsnp_arrive(peer_of(s, l), s, whole[s][l]);
  end
end

// WRITEBACK CROSSING A REMOTE SNOOP
// Each of the other sockets upgrades fourteen of its lines that socket 0
// holds in S, so fourteen LSNP_INV per link queue at socket 0 for one SNP
// credit that comes back B cycles after each use. Agent 0/0 writes back line
// A of socket 1, and four cycles after its WbData reaches the bridge an
// agent of socket 1 asks for A with RdOwn, so socket 0 is snooped for A while
// its LREQ_WB is on the link. With owned = 0 agent 0/0 holds A in M and agent
// 0/1 then writes A, which socket 1 reads back at the end. With owned = 1
// agent 0/0 holds A in O and agent 0/15 in S.
line_addr_t wb_watch_line = '1;
bit wb_watch_seen = 0;

always @(posedge clk) begin
  fab_dat_t dat;
  dat = fab_dat_t'(dat_in[0]);
  if (rst_n && dat_in_valid[0] === 1'b1 && dat.op == FDAT_WB_DATA && dat.addr == wb_watch_line && dat.beat)
    wb_watch_seen = 1;
end

task automatic test_rsnp_wb_cross(input bit owned);
  line_addr_t held[3][14];
  line_addr_t line;
  int waited;
  class_reset(0, CLASS_SNP, 1, tb_cfg::fair);
  rsnp_on = 1;
  line = home_line(1, 400000 + 64 * owned);
  for (int h = 0; h < 3; h++) for (int k = 0; k < 14; k++) held[h][k] = home_line(1 + h, 400001 + 64 * owned + k);

  // socket 0 sharers of the 42 lines
  for (int h = 0; h < 3; h++) for (int k = 0; k < 14; k++) script(0, 2 + k, 0, held[h][k]);
  run_script("remote readers");
  for (int h = 0; h < 3; h++) for (int k = 0; k < 14; k++) script(1 + h, k, 0, held[h][k]);
  run_script("home readers");
  for (int h = 0; h < 3; h++) for (int k = 0; k < 14; k++) expect_state(0, 2 + k, held[h][k], ST_S);

  // owner of A
  script(0, 0, 1, line);
  run_script("remote owner");
  if (owned) begin
    script(0, 15, 0, line);
    run_script("second reader in the owner socket");
    expect_state(0, 0, line, ST_O);
    expect_state(0, 15, line, ST_S);
  end else begin
    expect_state(0, 0, line, ST_M);
  end

  // writeback with the snoop queues filling
  wb_watch_line = line;
  wb_watch_seen = 0;
  for (int h = 0; h < 3; h++) for (int k = 0; k < 14; k++) script(1 + h, k, 1, held[h][k]);
  agent(0, 0).start_writeback(line);
  waited = 0;
  while (!wb_watch_seen) begin
    @(posedge clk);
    if (++waited > 2000) $fatal(1, "[%0d] rsnp_wb_cross: the WbData of line %h never reached the bridge", tb_cfg::now, line);
  end
  repeat (4) @(posedge clk);
  $display("[%0d] rsnp_wb_cross: socket 1 asks for line %h with RdOwn, %0d remote snoops seen at socket 0", tb_cfg::now,
           line, rsnp_taken);
  script(1, 14, 1, line);
  if (!owned) script(0, 1, 1, line);
  run_script("writeback crossing the home's RdOwn");
  if (!owned) begin
    script(1, 15, 0, line);
    run_script("home read of the last write");
  end
  $display("rsnp_wb_cross: %0d remote snoops taken, %0d answers checked, %0d before their combined response, %0d fabric snoops unmatched",
           rsnp_taken, rsnp_checked, rsnp_early, rsnp_unmatched);
  if (rsnp_checked < 43) tb_error($sformatf("rsnp_wb_cross: only %0d remote snoop answers were checked", rsnp_checked));
  rsnp_on = 0;
  class_restore();
endtask

// FAR END OF A REPLAY-LIMIT ERROR
// Socket 0 reads a line of socket 1. Once the home's grant reaches bridge 1,
// every flit from socket 1 toward socket 0 gets a bad CRC, so bridge 1
// replays up to its REPLAY_LIMIT and goes fatal on that link with
// phy_link_up still high. Bridge 0 has nothing of its own to replay, so the
// receiver's limit must end its wait within (REPLAY_LIMIT + 2) x 128 + L + 16
// cycles of the far end's error, the figure that the section on the
// completion bound gives for such an end, and the read must then drain with
// GRANT_ERR within Tdrain. Bridge 0 logs ERR_REPLAY_LIMIT and one
// ERR_REMOTE_ERROR for the drained read, while the bad flits count only in
// CRC_COUNT.
localparam int ReplayLimit = 8;  // REPLAY_LIMIT after reset

function automatic longint receiver_limit_bound();
  return (ReplayLimit + 2) * 128 + tb_phy_cfg::latency + 16;
endfunction

line_addr_t grant_watch_line = '1;
bit grant_watch_armed = 0;
longint grant_watch_at = -1;  // first corrupted cycle

always @(posedge clk) begin
  fab_dat_t dat;
  dat = fab_dat_t'(dat_in[1]);
  if (rst_n && grant_watch_armed && dat_in_valid[1] === 1'b1 && dat.op == FDAT_DATA && dat.addr == grant_watch_line) begin
    g_socket[1].g_link[2].u_phy.corrupt_from = tb_cfg::now + 1;
    grant_watch_at = tb_cfg::now + 1;
    grant_watch_armed = 0;
    $display("[%0d] far_fatal: the grant of line %h reached bridge 1, every flit toward socket 0 is corrupted from now on",
             tb_cfg::now, dat.addr);
  end
end

task automatic test_far_fatal();
  logic [31:0] status;
  logic [31:0] errors;
  logic [31:0] count_before;
  line_addr_t line;
  longint fatal_far;
  longint fatal_near;
  longint done;
  longint errors_before;
  longint bound;
  int waited;
  if (link_to(1, 0) != 2) $fatal(1, "far_fatal: link 1->0 is not link 2");
  for (int s = 0; s < SOCKETS; s++) begin
    apb_write(s, 12'h014, 32'h0);
    apb_write(s, 12'h040, 32'h1FE);
  end
  apb_read(0, 12'h050, count_before);
  drain_watch_start();
  tb_cfg::errors_allowed = 1;
  tb_cfg::poison_allowed = 1;
  line = home_line(1, 500000);
  grant_watch_line = line;
  grant_watch_armed = 1;
  errors_before = agent(0, 0).error_done;
  script(0, 0, 0, line);

  waited = 0;
  while (!link_lost[1][link_to(1, 0)]) begin
    @(posedge clk);
    if (++waited > 40000) $fatal(1, "[%0d] far_fatal: bridge 1 never reached its replay limit", tb_cfg::now);
  end
  fatal_far = tb_cfg::now;
  bound = receiver_limit_bound();
  $display("[%0d] far_fatal: bridge 1 stopped sending to socket 0, receiver limit %0d and Tdrain %0d cycles", tb_cfg::now,
           bound, tb_cfg::drain_bound);

  // link fatal at bridge 0, then the read
  fatal_near = -1;
  done = -1;
  while (tb_cfg::now - fatal_far <= tb_cfg::detect_bound + tb_cfg::drain_bound && (fatal_near < 0 || done < 0)) begin
    if (fatal_near < 0) begin
      apb_read(0, 12'h010, status);
      if (status[8 + link_to(0, 1)] === 1'b1) fatal_near = tb_cfg::now;
    end else begin
      @(posedge clk);
    end
    if (done < 0 && agent(0, 0).miss.size() == 0) done = tb_cfg::now;
  end
  apb_read(0, 12'h010, status);
  apb_read(0, 12'h040, errors);
  $display("[%0d] far_fatal: bridge 0 STATUS %h ERR_STATUS %h, link fatal %0d cycles and read done %0d cycles after bridge 1 stopped (-1 for never)",
           tb_cfg::now, status, errors, fatal_near < 0 ? -1 : fatal_near - fatal_far, done < 0 ? -1 : done - fatal_far);
  if (fatal_near < 0 || fatal_near - fatal_far > bound)
    tb_error($sformatf("far_fatal: bridge 0 did not see its link to socket 1 fatal within %0d cycles of the far end's error", bound));
  if (done < 0 || done - fatal_far > bound + tb_cfg::drain_bound)
    tb_error($sformatf("far_fatal: the read of line %h did not complete within %0d cycles of the far end's error", line,
                       bound + tb_cfg::drain_bound));
  else if (agent(0, 0).error_done != errors_before + 1)
    tb_error($sformatf("far_fatal: the read of line %h completed without an error", line));
  check_drain_log("far_fatal", 4, count_before, grant_watch_at, 1);

  // recovery
  g_socket[1].g_link[2].u_phy.corrupt_from = -1;
  tb_cfg::errors_allowed = 0;
  tb_cfg::poison_allowed = 0;
  do_reset(1, 20);
  bring_up();
  for (int k = 0; k < 8; k++) script(0, k, k % 2, home_line(1 + k % 3, 500100 + k));
  run_script("reads after the recovery");
endtask

`QUAD_TEST("out_data_fair", test_out_data_fair(test_cycles))
`QUAD_TEST("drain_fair", test_drain_fair(test_cycles))
`QUAD_TEST("rsnp_wb_cross_m", test_rsnp_wb_cross(0))
`QUAD_TEST("rsnp_wb_cross_o", test_rsnp_wb_cross(1))
`QUAD_TEST("far_fatal", test_far_fatal())
