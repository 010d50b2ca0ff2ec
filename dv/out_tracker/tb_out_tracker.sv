// Testbench of the outbound tracker with the fabric port in front of it.
module tb_out_tracker;
  import sfx_pkg::*;
  import tb_out_tracker_pkg::*;

  // Own socket and the home of the remote blocks, +socket=1 swaps them.
  socket_t own_socket = 2'd0;
  socket_t home_socket = 2'd1;
  localparam int MAX_TXN = 256;

  // ---------------------------------------------------------------------------
  // CLOCK, RESET AND OPTIONS
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #1 clk = ~clk;

  string test_name;
  int seed = 1;
  int ops = 40;  // operations per requester
  int active_requesters = REQUESTERS;
  int quantum = 64;
  int pool_lines = 16;
  int p_wb = 25;
  int p_cancel = 15;
  int p_err = 0;
  int p_poison = 0;
  int p_stale = 10;
  int p_unmapped = 0;
  int p_search = 0;
  int p_issue = 60;
  int backpressure = 20;
  int lat_min = 20;
  int lat_max = 80;
  int ack_delay = 10;  // longest wait of an agent before its CompAck
  int max_outstanding = 4;
  int max_cycles = 400000;
  int p_stray = 0;  // messages that match no entry
  int last_stray = -100;
  int strays_sent = 0;
  bit strays_stopped = 0;  // no strays in the final cycles, so that each one is logged
  int stray_events = 0;
  int fatal_cycle = -1;
  int reset_cycle = -1;  // reset in mid-traffic
  int phase = 0;
  bit issue_now;  // issue as soon as a credit is seen
  int distinct_lines = 0;
  int reads_only = 0;
  bit isolated_mode;
  bit skew_mode;
  bit gating_mode;
  bit trace;
  int directed_mode;  // 0 random, 1 same cycle, 2 cycle before, 3 hand-over
  int fair_class = -1;  // egress class with one credit, returned fair_return cycles after each use
  int fair_return = 32;
  int fair_due[$];
  int deliver_bound = -1;  // last home beat to last beat at the requester
  int drain_bound = -1;  // link death to completion of a request open then
  bit fresh_after_death;  // new requests after the link death go to lines not used before
  int drain_lines = -1;  // most requests on one line at the link death that drain_bound assumes
  int deliver_wait_max = 0;
  int drain_max = 0;
  int drain_place[int];  // by txn id, requests ahead on its line at the link death, -1 if not arrived
  int drain_lines_seen = 0;
  int line_open[line_addr_t];  // requests of each line open at the link death
  int min_drained = 0;  // reads the test must see drained with poisoned data
  int min_home_errors = 0;  // home error completions the test must see
  int min_snoop_lost = 0;  // takes whose data the link death must catch still owed
  int min_snoop_lost_late = 0;  // of those, takes or releases answered after the death

  // ---------------------------------------------------------------------------
  // DUT SIGNALS
  // ---------------------------------------------------------------------------
  logic fab_req_in_valid;
  fab_req_t fab_req_in;
  logic [REQUESTERS-1:0] fab_req_in_credit;
  logic fab_snp_in_valid;
  fab_snp_t fab_snp_in;
  logic fab_snp_in_credit;
  logic fab_req_out_credit;
  logic fab_wb_out_credit;
  logic fab_snp_out_credit;
  logic fab_rsp_in_valid;
  fab_rsp_t fab_rsp_in;
  logic fab_rsp_in_credit;
  logic fab_dat_in_valid;
  fab_dat_t fab_dat_in;
  logic fab_dat_in_credit;
  logic fab_req_out_valid;
  fab_req_t fab_req_out;
  logic fab_snp_out_valid;
  fab_snp_t fab_snp_out;
  logic fab_rsp_out_valid;
  fab_rsp_t fab_rsp_out;
  logic fab_rsp_out_credit;
  logic fab_dat_out_valid;
  fab_dat_t fab_dat_out;
  logic fab_dat_out_credit;
  logic [0:0] link_usable;
  logic [GROUPS-1:0] group_req;
  logic [GROUPS-1:0] group_clk;
  logic [GROUPS-1:0] group_force;
  logic [MAX_SOCKETS-1:0] ot_home_busy;  // open entries by home socket
  err_event_t err_fp[2];  // request decode, dropped data beat
  err_event_t err_ot[6];  // one per error condition of the tracker

  sfx_cfg_if cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_req_arb_if arb (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_snp_t)
  ) fp_xs_snp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_rsp_t)
  ) fp_ot_rsp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_rsp_t)
  ) fp_it_rsp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_rsp_t)
  ) fp_xs_rsp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_dat_t)
  ) fp_ot_dat (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_dat_t)
  ) fp_it_dat (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_req_t)
  ) it_fp_req (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_req_t)
  ) xs_fp_req (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_snp_t)
  ) it_fp_snp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_rsp_t)
  ) ot_fp_rsp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_rsp_t)
  ) it_fp_rsp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_rsp_t)
  ) xs_fp_rsp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_dat_t)
  ) ot_fp_dat (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_dat_t)
  ) it_fp_dat (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_dat_t)
  ) xs_fp_dat (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) ot_ls_req (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) ot_ls_rsp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_dat_t)
  ) ot_ls_dat (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) ls_ot_rsp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_dat_t)
  ) ls_ot_dat (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_search_if ot_search (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  sfx_fabric_port u_fabric_port (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg.user),
      .fab_req_in_valid  (fab_req_in_valid),
      .fab_req_in        (fab_req_in),
      .fab_req_in_credit (fab_req_in_credit),
      .fab_snp_in_valid  (fab_snp_in_valid),
      .fab_snp_in        (fab_snp_in),
      .fab_snp_in_credit (fab_snp_in_credit),
      .fab_rsp_in_valid  (fab_rsp_in_valid),
      .fab_rsp_in        (fab_rsp_in),
      .fab_rsp_in_credit (fab_rsp_in_credit),
      .fab_dat_in_valid  (fab_dat_in_valid),
      .fab_dat_in        (fab_dat_in),
      .fab_dat_in_credit (fab_dat_in_credit),
      .fab_req_out_valid (fab_req_out_valid),
      .fab_req_out       (fab_req_out),
      .fab_req_out_credit(fab_req_out_credit),
      .fab_wb_out_credit (fab_wb_out_credit),
      .fab_snp_out_valid (fab_snp_out_valid),
      .fab_snp_out       (fab_snp_out),
      .fab_snp_out_credit(fab_snp_out_credit),
      .fab_rsp_out_valid (fab_rsp_out_valid),
      .fab_rsp_out       (fab_rsp_out),
      .fab_rsp_out_credit(fab_rsp_out_credit),
      .fab_dat_out_valid (fab_dat_out_valid),
      .fab_dat_out       (fab_dat_out),
      .fab_dat_out_credit(fab_dat_out_credit),
      .arb               (arb.port),
      .xs_snp            (fp_xs_snp.src),
      .ot_rsp            (fp_ot_rsp.src),
      .it_rsp            (fp_it_rsp.src),
      .xs_rsp            (fp_xs_rsp.src),
      .ot_dat            (fp_ot_dat.src),
      .it_dat            (fp_it_dat.src),
      .it_req            (it_fp_req.dst),
      .xs_req            (xs_fp_req.dst),
      .it_snp            (it_fp_snp.dst),
      .ot_rsp_out        (ot_fp_rsp.dst),
      .it_rsp_out        (it_fp_rsp.dst),
      .xs_rsp_out        (xs_fp_rsp.dst),
      .ot_dat_out        (ot_fp_dat.dst),
      .it_dat_out        (it_fp_dat.dst),
      .xs_dat_out        (xs_fp_dat.dst),
      .req_arrival_valid (),
      .req_arrival_addr  (),
      .err               (err_fp)
  );

  sfx_out_tracker #(
      .SOCKETS(2)
  ) u_out_tracker (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg.user),
      .link_usable(link_usable),
      .group_req  (group_req),
      .group_clk  (group_clk),
      .arb        (arb.arbiter),
      .fab_rsp_in (fp_ot_rsp.dst),
      .fab_dat_in (fp_ot_dat.dst),
      .fab_rsp_out(ot_fp_rsp.src),
      .fab_dat_out(ot_fp_dat.src),
      .link_req   (ot_ls_req.src),
      .link_rsp   (ot_ls_rsp.src),
      .link_dat   (ot_ls_dat.src),
      .link_rsp_in(ls_ot_rsp.dst),
      .link_dat_in(ls_ot_dat.dst),
      .search     (ot_search.responder),
      .home_busy  (ot_home_busy),
      .err        (err_ot)
  );

  // the power manager's group clock gates
  for (genvar g = 0; g < GROUPS; g++) begin : g_gate
    sfx_clock_gate u_gate (
        .clk    (clk),
        .en     (group_req[g] || group_force[g]),
        .test_en(1'b0),
        .gclk   (group_clk[g])
    );
  end

  // The other units' channels of the port are driven by the unit traffic
  // model below when +units is given, and stay idle otherwise.

  // ---------------------------------------------------------------------------
  // CONFIGURATION
  // ---------------------------------------------------------------------------
  // Blocks 0 to 3 are homed on the other socket, blocks 4 to 7 locally,
  // the rest are unmapped.
  initial begin
    int socket;
    if ($value$plusargs("socket=%d", socket)) begin
      own_socket  = socket_t'(socket);
      home_socket = socket_t'(1 - socket);
    end
    cfg.socket_id         = own_socket;
    cfg.rotate_quantum    = 16'd64;
    cfg.replay_limit      = 8'd8;
    cfg.bi_pack_timeout   = 8'd16;
    cfg.filter_wake_delay = 8'd8;
    cfg.standby_idle      = 16'd64;
    cfg.sleep_idle        = 16'd1024;
    cfg.pm_enable         = 1'b0;
    cfg.group_force_on    = '0;
    cfg.isolated          = 1'b0;
    for (int r = 0; r < ADDR_RANGES; r++) cfg.addr_map[r] = '0;
    cfg.addr_map[0] = '{valid: 1'b1, home: home_socket, base: 28'd0, limit: 28'd3};
    cfg.addr_map[1] = '{valid: 1'b1, home: own_socket, base: 28'd4, limit: 28'd7};
  end

  function automatic line_addr_t block_line(int block, int index);
    line_addr_t addr;
    addr = '0;
    addr[LINE_W-1-:RANGE_ADDR_W] = RANGE_ADDR_W'(block);
    addr[13:0] = 14'(index);
    return addr;
  endfunction

  // ---------------------------------------------------------------------------
  // MODEL STATE
  // ---------------------------------------------------------------------------
  class line_c;
    txn_c queue[$];  // arrived and not ended, in arrival order
    txn_c last_writeback;  // most recently ended writeback
    int last_writeback_end;
  endclass

  int errors = 0;
  txn_c all_txns[$];
  txn_c outstanding[int];  // requester * MAX_TXN + txn
  txn_c pending_forward[$];  // reads whose CompAck the home still expects
  txn_c by_pull[int];  // home's inbound entry of a pull
  txn_c by_snoop_tag[int];  // snoop tag of a take
  line_c lines[line_addr_t];
  txn_c home_busy[line_addr_t];  // transaction the home holds on a line
  bit pull_index_used[64];

  int req_credits[REQUESTERS];
  int rsp_in_credits;
  int dat_in_credits;
  int work_left[REQUESTERS];
  int in_flight[REQUESTERS];
  int next_txn[REQUESTERS];
  int last_data_cycle[REQUESTERS];
  int last_grant_cycle[REQUESTERS];
  int first_issue_cycle = -1;
  int inject_start = 0;
  bit dead;
  int dead_cycle = -1;

  fab_item_c fab_rsp_queue[$];
  fab_item_c fab_dat_queue[$];
  link_item_c link_rsp_queue[$];
  link_item_c link_dat_queue[$];
  txn_c held_compacks[$];
  bit hold_compack[REQUESTERS];

  // directed requests: {due, requester, op, addr}
  typedef struct {
    int due;
    int requester;
    fab_req_op_e op;
    line_addr_t addr;
  } directed_t;
  directed_t directed[$];

  // arbiter model
  int arb_pointer = 0;
  int arb_count = 0;
  int quantum_rotations = 0;
  int grants = 0;

  // search pipeline
  bit search_sent;
  bit search_sent_take;
  line_addr_t search_sent_addr;
  tag_t search_sent_tag;
  logic [1:0] search_sent_meta;
  int search_sent_cycle;
  bit search_check;
  bit [3:0] search_allowed;
  bit search_check_take;
  txn_c search_check_txn;
  txn_c search_check_last;  // writeback that ended in the cycle of the search
  int search_check_cycle;
  tag_t search_check_tag;
  logic [1:0] search_check_meta;
  int searches = 0;
  int snoop_tag_next = 0;
  int takes = 0;

  // Held takes: the data of a take with HAND_HOLD is owed only after its
  // release, which sends it with the release's meta or drops it.
  int p_hold = 0;
  search_hand_e search_sent_hand;
  search_hand_e search_check_hand;
  txn_c search_sent_release;
  txn_c search_check_release;
  txn_c held_takes[$];
  int holds = 0;
  int releases = 0;
  int drops = 0;
  int search_state_count[4];

  // snoop data owed over the link when it died, never delivered
  int snoop_lost = 0;
  int snoop_lost_late = 0;  // of those, taken or released after the death
  int snoop_lost_age = 0;  // most cycles from a lost take to the death

  // statistics
  int count_same_cycle = 0;
  int count_cycle_before = 0;
  int count_handover = 0;
  int count_handover_now = 0;  // hand-over in the allocation cycle itself
  int group_enabled_cycles = 0;
  int measured_cycles = 0;
  int pool_full_cycles = 0;
  int reads_done = 0;
  int wbs_done = 0;
  int port_errors = 0;
  int poisoned = 0;
  int home_errors = 0;  // reads the home refused, completed with ErrComp
  int home_error_events = 0;  // ERR_REMOTE_ERROR events matched to them
  int home_error_events_dead = 0;  // of those, logged after the link death
  txn_c home_error_unlogged[$];  // LRSP_ERR_COMPs the tracker took, event still due
  int cancels = 0;
  int stale_cancels = 0;
  int drained_reads = 0;  // delivered with poisoned data by the drain
  int drained_events = 0;  // ERR_REMOTE_ERROR events matched to them
  txn_c drain_unlogged[$];  // drained reads out of the tracker, event still due
  line_addr_t drain_early[$];  // events logged before their read left the tracker
  bit link_req_held;  // link request offered and not taken in the last cycle

  function automatic void fail(string message);
    errors++;
    $display("ERROR [%0d] %s", cycle, message);
    if (errors >= 20) $fatal(1, "too many errors");
  endfunction

  function automatic int rand_range(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom % 100) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // LINE ORDER
  // ---------------------------------------------------------------------------
  // A transaction may start only when every earlier arrival of its line has
  // ended. This checks wake order and one active transaction per line.
  function automatic void activate(txn_c x, string how);
    line_c l;
    if (x.active) return;
    if (!x.arrived) begin
      fail($sformatf("txn %0d started (%s) before it reached the tracker", x.id, how));
      return;
    end
    l = lines[x.addr];
    foreach (l.queue[i]) begin
      if (l.queue[i] == x) break;
      // after a link death a request not yet sent is refused with ErrComp,
      // which may reach its agent after later responses
      if (!l.queue[i].ended &&
          !((dead || isolated_mode) && !l.queue[i].link_issued && !l.queue[i].wb_go)) begin
        fail($sformatf(
             "line %h: txn %0d started (%s) while earlier txn %0d is not finished",
             x.addr,
             x.id,
             how,
             l.queue[i].id
             ));
      end
    end
    x.active = 1'b1;
  endfunction

  function automatic void end_txn(txn_c x);
    line_c l;
    if (x.ended) return;
    x.ended = 1'b1;
    if (trace) $display("[%0d] end txn %0d line %h", cycle, x.id, x.addr);
    l = lines[x.addr];
    if (x.op == FREQ_WB) begin
      l.last_writeback = x;
      l.last_writeback_end = cycle;
    end
    while (l.queue.size() > 0 && l.queue[0].ended) void'(l.queue.pop_front());
  endfunction

  function automatic void finish_txn(txn_c x);
    if (x.done_cycle >= 0) fail($sformatf("txn %0d completed twice", x.id));
    x.done_cycle = cycle;
    in_flight[x.requester]--;
    outstanding.delete(x.requester * MAX_TXN + x.txn);
  endfunction

  function automatic void complete_txn(txn_c x);
    if (x.complete_cycle < 0) x.complete_cycle = cycle;
  endfunction

  function automatic txn_c line_front(line_addr_t addr);
    if (!lines.exists(addr)) return null;
    if (lines[addr].queue.size() == 0) return null;
    return lines[addr].queue[0];
  endfunction

  // ---------------------------------------------------------------------------
  // SEARCH EXPECTATION
  // ---------------------------------------------------------------------------
  // Allowed answers for a search in cycle c. Windows whose exact cycle the
  // ports cannot show allow both neighbouring answers.
  function automatic bit [3:0] writeback_expect(txn_c x, int c);
    bit [3:0] allowed;
    allowed = '0;
    if (isolated_mode || dead) begin
      allowed[SRCH_NONE] = 1'b1;
      allowed[SRCH_BUSY] = 1'b1;
    end else if (!x.wb_go || x.wb_cancel) begin
      allowed[SRCH_NONE] = 1'b1;
      allowed[SRCH_BUSY] = 1'b1;
    end else if (x.taken) begin
      allowed[SRCH_NONE] = 1'b1;
    end else if (x.comp_cycle >= 0 && x.comp_cycle < c) begin
      allowed[SRCH_NONE] = 1'b1;
    end else if (x.pulled && x.pull_cycle < c) begin
      allowed[SRCH_SENT] = 1'b1;
    end else if (x.pulled && x.pull_cycle == c) begin
      // a pull in the search cycle may act before or after the search
      allowed[SRCH_DATA] = 1'b1;
      allowed[SRCH_SENT] = 1'b1;
    end else if (x.wb_req_seen) begin
      allowed[SRCH_DATA] = 1'b1;
    end else if (x.wb_data_sent) begin
      allowed[SRCH_BUSY] = 1'b1;
      allowed[SRCH_DATA] = 1'b1;
    end else begin
      allowed[SRCH_BUSY] = 1'b1;
    end
    return allowed;
  endfunction

  // Allowed answers for a search in cycle c. Windows whose exact cycle the
  // ports cannot show allow both neighbouring answers. A writeback that
  // ended in this cycle still answers with its state before the end, and one
  // cancelled by its agent stays busy until the cancel reaches the tracker.
  function automatic bit [3:0] search_expect(line_addr_t addr, int c, output txn_c x,
                                             output txn_c last_x);
    bit [3:0] allowed;
    txn_c last;
    x = line_front(addr);
    last_x = null;
    allowed = '0;
    if (x == null || x.op != FREQ_WB) begin
      allowed[SRCH_NONE] = 1'b1;
      // A read refused with ErrComp retires when the ErrComp is queued, so a
      // writeback behind it may wait for its WbGo before the ErrComp leaves.
      if (x != null && (isolated_mode || dead) && !x.link_issued) allowed[SRCH_BUSY] = 1'b1;
    end else begin
      allowed = writeback_expect(x, c);
    end
    if (lines.exists(addr) && lines[addr].last_writeback != null) begin
      last = lines[addr].last_writeback;
      if (last.comp_cycle >= c) begin
        allowed |= writeback_expect(last, c);
        if (writeback_expect(last, c) [SRCH_DATA]) last_x = last;
      end else if (last.comp_cycle < 0 && c <= lines[addr].last_writeback_end + 24) begin
        allowed[SRCH_BUSY] = 1'b1;
      end
    end
    return allowed;
  endfunction

  // ---------------------------------------------------------------------------
  // REQUEST GENERATION
  // ---------------------------------------------------------------------------
  function automatic int free_txn(int r);
    for (int i = 0; i < MAX_TXN; i++) begin
      int t;
      t = (next_txn[r] + i) % MAX_TXN;
      if (!outstanding.exists(r * MAX_TXN + t)) begin
        next_txn[r] = (t + 1) % MAX_TXN;
        return t;
      end
    end
    return -1;
  endfunction

  function automatic txn_c new_txn(int r, fab_req_op_e op, line_addr_t addr);
    txn_c x;
    x = new();
    x.id = all_txns.size();
    x.requester = r;
    x.txn = free_txn(r);
    x.op = op;
    x.addr = addr;
    x.port_error = addr[LINE_W-1-:RANGE_ADDR_W] > 3;
    x.issue_cycle = cycle;
    all_txns.push_back(x);
    outstanding[r*MAX_TXN+x.txn] = x;
    in_flight[r]++;
    if (first_issue_cycle < 0) first_issue_cycle = cycle;
    return x;
  endfunction

  function automatic void random_request(int r, output fab_req_op_e op, output line_addr_t addr);
    int pick;
    if (!reads_only && chance(p_wb)) op = FREQ_WB;
    else begin
      pick = int'($urandom % 10);
      op   = (pick < 5) ? FREQ_RD_SHARED : (pick < 8) ? FREQ_RD_OWN : FREQ_UPGRADE;
    end
    if (chance(p_unmapped)) begin
      addr = block_line(chance(50) ? 5 : 9, rand_range(0, 99));
    end else if (dead && fresh_after_death) begin
      addr = block_line(2, r * 1024 + (ops - work_left[r]));
    end else if (distinct_lines) begin
      addr = block_line(0, r * 1024 + (ops - work_left[r]));
    end else begin
      addr = block_line(1, rand_range(0, pool_lines - 1));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // MAIN LOOP
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      step();
    end else begin
      // the agents and the home send nothing while the bridge is in reset
      fab_req_in_valid <= 1'b0;
      fab_rsp_in_valid <= 1'b0;
      fab_dat_in_valid <= 1'b0;
      fab_rsp_out_credit <= 1'b0;
      fab_dat_out_credit <= 1'b0;
      ls_ot_rsp.valid <= 1'b0;
      ls_ot_dat.valid <= 1'b0;
      ot_search.req_valid <= 1'b0;
      fab_snp_in_valid <= 1'b0;
      fab_req_out_credit <= 1'b0;
      fab_wb_out_credit <= 1'b0;
      fab_snp_out_credit <= 1'b0;
    end
  end

  task automatic step();
    if (starve_class >= 0 && cycle == starve_from) begin
      starve_slack = egress_granted[starve_class] - egress_received[starve_class];
    end

    // FABRIC EGRESS TOWARD THE REQUESTERS
    if (fab_rsp_out_valid) begin
      egress_take(3);
      if (!unit_response(fab_rsp_out)) fabric_response(fab_rsp_out);
    end
    if (fab_dat_out_valid) begin
      egress_take(4);
      if (!unit_data(fab_dat_out)) fabric_data(fab_dat_out);
    end
    unit_egress_checks();
    unit_ingress_checks();
    for (int c = 0; c < CLASSES; c++) begin
      bit pulse;
      if (c == fair_class) begin
        pulse = egress_owed[c] > 0 && fair_due.size() > 0 && fair_due[0] <= cycle;
        if (pulse) void'(fair_due.pop_front());
      end else begin
        pulse = egress_owed[c] > 0 && !chance(backpressure) &&
            !(c == starve_class && cycle >= starve_from && cycle < starve_to);
      end
      if (pulse) begin
        egress_owed[c]--;
        egress_granted[c]++;
      end
      case (c)
        0: fab_req_out_credit <= pulse;
        1: fab_wb_out_credit <= pulse;
        2: fab_snp_out_credit <= pulse;
        3: fab_rsp_out_credit <= pulse;
        default: fab_dat_out_credit <= pulse;
      endcase
    end
    // INGRESS CREDITS
    for (int r = 0; r < REQUESTERS; r++) req_credits[r] += int'(fab_req_in_credit[r]);
    rsp_in_credits += int'(fab_rsp_in_credit);
    dat_in_credits += int'(fab_dat_in_credit);
    if (fab_snp_in_credit);  // snoop credits are not used here

    // ARBITER AND ARRIVALS
    arbiter_model();

    // SEARCH ANSWER AND NEW SEARCH EXPECTATION
    search_answer();

    // LINK TOWARD THE HOME
    if (ot_ls_req.valid) link_offer(ot_ls_req.data);
    link_req_held = ot_ls_req.valid && !ot_ls_req.ready;
    if (ot_ls_req.valid && ot_ls_req.ready) home_request(ot_ls_req.data);
    if (ot_ls_rsp.valid && ot_ls_rsp.ready) home_response(ot_ls_rsp.data);
    if (ot_ls_dat.valid && ot_ls_dat.ready) home_data(ot_ls_dat.data);
    if (dead && cycle > dead_cycle + 8 &&
        (ot_ls_req.valid || ot_ls_rsp.valid || ot_ls_dat.valid)) begin
      fail("link traffic offered after the link died");
    end
    if (isolated_mode && (ot_ls_req.valid || ot_ls_rsp.valid || ot_ls_dat.valid)) begin
      fail("link traffic offered by an isolated bridge");
    end

    // TRACKER DATA TOWARD THE PORT
    if (ot_fp_dat.valid && ot_fp_dat.ready) tracker_data(ot_fp_dat.data);
    if (ot_fp_rsp.valid && ot_fp_rsp.ready) tracker_response(ot_fp_rsp.data);

    // ERROR EVENTS
    foreach (err_ot[e]) begin
      if (err_ot[e].valid && err_ot[e].code == ERR_NO_ENTRY && p_stray > 0) begin
        stray_events++;
      end else if (err_ot[e].valid && err_ot[e].code == ERR_REMOTE_ERROR) begin
        remote_error_event(err_ot[e]);
      end else if (err_ot[e].valid) begin
        fail($sformatf("unexpected tracker error event %s", err_ot[e].code.name()));
      end
    end
    drain_events_due();
    home_error_events_due();
    if (err_fp[1].valid && err_fp[1].code == ERR_NO_ENTRY && units_mode) begin
      no_entry_events++;
    end else if (err_fp[1].valid) begin
      fail($sformatf("unexpected port error event %s", err_fp[1].code.name()));
    end
    if (err_fp[0].valid && !(err_fp[0].code == ERR_UNMAPPED && p_unmapped > 0)) begin
      fail($sformatf("unexpected port request error event %s", err_fp[0].code.name()));
    end

    // STATISTICS
    measured_cycles++;
    for (int g = 0; g < GROUPS; g++) group_enabled_cycles += int'(group_req[g]);
    // saturated: a request waits and the pool has no room for it
    if (!u_out_tracker.pool_room && |arb.valid) pool_full_cycles++;
    if (u_out_tracker.bypass_retire_same_cycle) count_same_cycle++;
    if (u_out_tracker.bypass_retire_cycle_before) count_cycle_before++;
    if (u_out_tracker.bypass_handover) count_handover++;
    if (u_out_tracker.bypass_handover && u_out_tracker.u_alloc.handover_now) count_handover_now++;
    if (gating_mode && |group_req[GROUPS-1:1]) fail("upper tracker group enabled at light load");

    // LINK DEATH
    if (fatal_cycle >= 0 && cycle == fatal_cycle) link_death();

    // DRIVE THE NEXT CYCLE
    drive_home();
    drive_requesters();
    drive_search();
    drive_units();
    ot_ls_req.ready <= !chance(backpressure);
    ot_ls_rsp.ready <= !chance(backpressure);
    ot_ls_dat.ready <= !chance(backpressure);
  endtask

  // ---------------------------------------------------------------------------
  // ARBITER MODEL
  // ---------------------------------------------------------------------------
  task automatic arbiter_model();
    logic [REQUESTERS-1:0] valid;
    logic [REQUESTERS-1:0] pop;
    int expected;
    bit quantum_done;
    int effective_quantum;
    valid = arb.valid;
    pop = arb.pop;
    effective_quantum = (quantum == 0) ? 1 : quantum;
    if (pop != 0) begin
      expected = -1;
      for (int i = 0; i < REQUESTERS; i++) begin
        int r;
        r = (arb_pointer + i) % REQUESTERS;
        if (valid[r] && expected < 0) expected = r;
      end
      if (expected < 0 || pop != (REQUESTERS'(1) << expected)) begin
        fail($sformatf(
             "arbiter granted %b, model expects requester %0d (pointer %0d)",
             pop,
             expected,
             arb_pointer
             ));
      end
      for (int r = 0; r < REQUESTERS; r++) begin
        if (pop[r]) begin
          arrival(r, arb.req[r], arb.home[r]);
          last_grant_cycle[r] = cycle;
        end
      end
      grants++;
    end
    quantum_done = pop != 0 && arb_count + 1 >= effective_quantum;
    if (quantum_done) quantum_rotations++;
    if (quantum_done || !valid[arb_pointer]) arb_pointer = (arb_pointer + 1) % REQUESTERS;
    arb_count = quantum_done ? 0 : arb_count + int'(pop != 0);
  endtask

  task automatic arrival(int r, fab_req_t req, socket_t home);
    txn_c x;
    if (!outstanding.exists(r * MAX_TXN + int'(req.txn))) begin
      fail($sformatf("arrival of unknown txn %0d from %0d", req.txn, r));
      return;
    end
    x = outstanding[r*MAX_TXN+int'(req.txn)];
    if (x.port_error)
      fail($sformatf("txn %0d to a local or unmapped line reached the tracker", x.id));
    if (x.addr != req.addr || x.op != req.op || home != home_socket) begin
      fail($sformatf("txn %0d arrived with wrong fields", x.id));
    end
    if (x.arrived) fail($sformatf("txn %0d arrived twice", x.id));
    x.arrived = 1'b1;
    if (trace)
      $display("[%0d] arrival txn %0d r %0d op %s line %h", cycle, x.id, r, x.op.name(), x.addr);
    if (!lines.exists(x.addr)) lines[x.addr] = new();
    lines[x.addr].queue.push_back(x);
  endtask

  // ---------------------------------------------------------------------------
  // REQUESTERS: RESPONSES AND DATA
  // ---------------------------------------------------------------------------
  task automatic fabric_response(fab_rsp_t rsp);
    txn_c x;
    int   key;
    key = int'(rsp.dst) * MAX_TXN + int'(rsp.tag);
    if (rsp.dst >= REQUESTERS || !outstanding.exists(key)) begin
      fail($sformatf("response %s to unknown txn %0d of node %0d", rsp.op.name(), rsp.tag, rsp.dst
           ));
      return;
    end
    x = outstanding[key];
    if (rsp.src != NODE_BRIDGE || rsp.addr != x.addr)
      fail($sformatf("txn %0d: bad response fields", x.id));
    case (rsp.op)
      FRSP_ERR_COMP: begin
        if (x.port_error) begin
          if (x.arrived) fail("error completion after arrival");
          port_errors++;
          complete_txn(x);
          finish_txn(x);
        end else if ((isolated_mode || dead) && !x.link_issued && !x.link_offered && !x.wb_go) begin
          // a request not yet sent over a dead link, or any request of an
          // isolated bridge
          activate(x, "ErrComp");
          end_txn(x);
          complete_txn(x);
          finish_txn(x);
        end else if (x.op != FREQ_WB && x.home_error) begin
          home_errors++;
          end_txn(x);
          complete_txn(x);
          finish_txn(x);
        end else begin
          fail($sformatf("unexpected ErrComp for txn %0d", x.id));
        end
      end
      FRSP_WB_GO: begin
        if (x.op != FREQ_WB || x.wb_go) fail($sformatf("unexpected WbGo for txn %0d", x.id));
        activate(x, "WbGo");
        x.wb_go = 1'b1;
        complete_txn(x);
        agent_writeback(x);
      end
      default: fail($sformatf("unexpected response %s", rsp.op.name()));
    endcase
  endtask

  task automatic agent_writeback(txn_c x);
    int due;
    due = cycle + rand_range(1, 12);
    if (chance(p_cancel)) begin
      fab_item_c item;
      item = new();
      item.due = due;
      item.is_dat = 1'b1;
      item.dat = '0;
      item.dat.op = FDAT_WB_CANCEL;
      item.dat.dst = NODE_BRIDGE;
      item.dat.src = node_t'(x.requester);
      item.dat.tag = 8'(x.txn);
      item.owner = x;
      x.wb_cancel = 1'b1;
      fab_dat_queue.push_back(item);
    end else begin
      for (int b = 0; b < 2; b++) begin
        fab_item_c item;
        item = new();
        item.due = due;
        item.is_dat = 1'b1;
        x.wb_data[b] = make_beat(x.addr, 1000 + x.id, b);
        item.dat = '0;
        item.dat.op = FDAT_WB_DATA;
        item.dat.dst = NODE_BRIDGE;
        item.dat.src = node_t'(x.requester);
        item.dat.beat = 1'(b);
        item.dat.addr = x.addr;
        item.dat.data = x.wb_data[b];
        item.dat.tag = 8'(x.txn);
        item.owner = x;
        fab_dat_queue.push_back(item);
      end
    end
  endtask

  task automatic fabric_data(fab_dat_t dat);
    txn_c x;
    int   key;
    key = int'(dat.dst) * MAX_TXN + int'(dat.tag);
    if (dat.dst >= REQUESTERS || !outstanding.exists(key)) begin
      fail($sformatf("data to unknown txn %0d of node %0d", dat.tag, dat.dst));
      return;
    end
    x = outstanding[key];
    if (x.op == FREQ_WB || dat.op != FDAT_DATA || dat.src != NODE_BRIDGE || dat.addr != x.addr) begin
      fail($sformatf("txn %0d: bad data fields", x.id));
      return;
    end
    if (x.beats_seen[dat.beat]) fail($sformatf("txn %0d: beat %0d twice", x.id, dat.beat));
    x.beats_seen[dat.beat] = 1'b1;
    last_data_cycle[x.requester] = cycle;

    if (dat.poison) begin
      // error data: a read drained by a dead link or a poisoned grant
      if (dat.state != GRANT_ERR || dat.data != '0)
        fail($sformatf("txn %0d: malformed error data", x.id));
      if (!(x.home_poison || drained_read(x))) begin
        fail($sformatf("txn %0d: unexpected poisoned data", x.id));
      end
      if (!x.link_issued) activate(x, "error data");
      x.delivered_error = 1'b1;
    end else begin
      if (!x.link_issued || !x.home_replied || x.home_error || x.home_poison) begin
        fail($sformatf("txn %0d: data without a matching home grant", x.id));
      end else begin
        if (dat.state != 2'(x.grant))
          fail($sformatf("txn %0d: grant %0d, expected %0d", x.id, dat.state, x.grant));
        if (dat.data != x.data[dat.beat])
          fail($sformatf("txn %0d: beat %0d data mismatch", x.id, dat.beat));
        if (dat.home_tag != {TAG_OUT, 6'(x.entry)})
          fail($sformatf("txn %0d: wrong home tag", x.id));
      end
    end
    if (x.beats_seen == 2'b11) begin
      complete_txn(x);
      if (x.home_data_cycle >= 0 && !x.delivered_error) begin
        int wait_cycles;
        wait_cycles = cycle - x.home_data_cycle;
        if (wait_cycles > deliver_wait_max) deliver_wait_max = wait_cycles;
        if (deliver_bound >= 0 && wait_cycles > deliver_bound) begin
          fail($sformatf("txn %0d: data delivered %0d cycles after the home sent it, bound %0d",
                         x.id, wait_cycles, deliver_bound));
        end
      end
      x.entry = int'(dat.home_tag[5:0]);
      if (x.delivered_error) poisoned++;
      if (x.delivered_error && drained_read(x)) begin
        drained_reads++;
        if (x.drain_cycle < 0)
          fail($sformatf("txn %0d: drained read never left the tracker", x.id));
      end
      if (hold_compack[x.requester]) held_compacks.push_back(x);
      else send_compack(x, cycle + rand_range(1, ack_delay));
    end
  endtask

  task automatic send_compack(txn_c x, int due);
    fab_item_c item;
    item = new();
    item.due = due;
    item.is_dat = 1'b0;
    item.rsp = '0;
    item.rsp.op = FRSP_COMP_ACK;
    item.rsp.dst = NODE_BRIDGE;
    item.rsp.src = node_t'(x.requester);
    item.rsp.tag = {TAG_OUT, 6'(x.entry)};
    item.rsp.addr = x.addr;
    item.owner = x;
    fab_rsp_queue.push_back(item);
  endtask

  // ---------------------------------------------------------------------------
  // REQUESTERS: DRIVE
  // ---------------------------------------------------------------------------
  task automatic drive_requesters();
    bit sent;
    fab_req_in_valid <= 1'b0;
    fab_rsp_in_valid <= 1'b0;
    fab_dat_in_valid <= 1'b0;

    // new request, directed ones first
    sent = 1'b0;
    if (directed.size() > 0 && directed[0].due <= cycle && req_credits[directed[0].requester] > 0) begin
      issue(directed[0].requester, directed[0].op, directed[0].addr);
      void'(directed.pop_front());
      sent = 1'b1;
    end
    if (!sent && directed_mode == 0) begin
      // the fabric takes one request a cycle, offered in rotating order
      int start;
      start = inject_start;
      inject_start = (inject_start + 1) % REQUESTERS;
      for (int i = 0; i < active_requesters && !sent; i++) begin
        int r;
        r = (start + i) % active_requesters;
        if (req_credits[r] > 0 && work_left[r] > 0 && in_flight[r] < max_outstanding &&
            (issue_now || chance(
                p_issue
            ))) begin
          fab_req_op_e op;
          line_addr_t  addr;
          if (issue_now) $display("[%0d] first request after reset from requester %0d", cycle, r);
          issue_now = 1'b0;
          random_request(r, op, addr);
          issue(r, op, addr);
          work_left[r]--;
          sent = 1'b1;
        end
      end
    end

    // CompAck and writeback beats, oldest due first
    if (rsp_in_credits > 0 && !chance(backpressure)) begin
      foreach (fab_rsp_queue[i]) begin
        if (fab_rsp_queue[i].due <= cycle) begin
          fab_item_c item;
          item = fab_rsp_queue[i];
          fab_rsp_queue.delete(i);
          rsp_in_credits--;
          fab_rsp_in_valid <= 1'b1;
          fab_rsp_in <= item.rsp;
          if (item.owner == null) unit_ingress_sent(item);
          else compack_sent(item.owner);
          break;
        end
      end
    end
    if (dat_in_credits > 0 && !chance(
            backpressure
        ) && fab_dat_queue.size() > 0 && fab_dat_queue[0].due <= cycle) begin
      fab_item_c item;
      txn_c x;
      item = fab_dat_queue.pop_front();
      x = item.owner;
      dat_in_credits--;
      fab_dat_in_valid <= 1'b1;
      fab_dat_in <= item.dat;
      if (item.stray) begin
        strays_sent++;
      end else if (x == null) begin
        unit_ingress_sent(item);
      end else if (item.dat.op == FDAT_WB_CANCEL) begin
        cancels++;
        end_txn(x);
        finish_txn(x);
      end else if (item.dat.beat) begin
        x.wb_data_sent = 1'b1;
        if (isolated_mode || dead) begin
          end_txn(x);
        end
        finish_txn(x);
      end
    end
  endtask

  task automatic issue(int r, fab_req_op_e op, line_addr_t addr);
    txn_c x;
    x = new_txn(r, op, addr);
    req_credits[r]--;
    fab_req_in_valid <= 1'b1;
    fab_req_in <= '{op: op, addr: addr, src: node_t'(r), txn: tag_t'(x.txn), self_snoop: 1'b0};
  endtask

  task automatic compack_sent(txn_c x);
    x.compack_sent = 1'b1;
    if (trace) $display("[%0d] compack sent txn %0d entry %0d", cycle, x.id, x.entry);
    // The tracker may retire once it has this CompAck, so the next
    // transaction on the line may start from here on.
    end_txn(x);
    if (x.link_issued && x.home_replied && !x.home_error && !dead) pending_forward.push_back(x);
    reads_done++;
    finish_txn(x);
  endtask

  // ---------------------------------------------------------------------------
  // HOME MODEL
  // ---------------------------------------------------------------------------
  task automatic home_request(link_msg_t m);
    txn_c x;
    int   entry;
    if (dead) return;
    if (m.vc != VC_REQ || m.socket != home_socket || m.src_tag.space != TAG_OUT) begin
      fail("malformed link request");
      return;
    end
    entry = int'(m.src_tag.index);
    x = line_front(m.addr);
    if (trace)
      $display(
          "[%0d] link req op %0d line %h entry %0d front txn %0d",
          cycle,
          m.op,
          m.addr,
          entry,
          (x == null) ? -1 : x.id
      );
    if (x == null) begin
      fail($sformatf("link request for line %h with no arrival", m.addr));
      return;
    end
    // A new request may overtake the CompAck of the previous one on the
    // link, because they travel on different channels, but not the
    // requester's CompAck that lets the tracker retire the previous one.
    if (home_busy.exists(
            m.addr
        ) && home_busy[m.addr] != null && !home_busy[m.addr].compack_sent) begin
      fail($sformatf("second active transaction on line %h at the home", m.addr));
    end
    home_busy[m.addr] = x;
    if (m.op == LREQ_WB) begin
      if (x.op != FREQ_WB || !x.wb_go || !x.wb_data_sent || x.wb_cancel || x.wb_req_seen) begin
        fail($sformatf("unexpected writeback request for txn %0d", x.id));
        return;
      end
      x.wb_req_seen = 1'b1;
      if (x.entry >= 0 && x.entry != entry)
        fail($sformatf("txn %0d: writeback from entry %0d, search saw %0d", x.id, entry, x.entry));
      x.entry = entry;
      home_writeback(x);
    end else begin
      fab_req_op_e expected_op;
      if (x.op == FREQ_WB) begin
        fail($sformatf("read request while writeback txn %0d is first on the line", x.id));
        return;
      end
      expected_op = (m.op == LREQ_RD_SHARED) ? FREQ_RD_SHARED : FREQ_RD_OWN;
      if (!(x.op == expected_op || (x.op == FREQ_UPGRADE && m.op == LREQ_RD_OWN))) begin
        fail($sformatf("txn %0d: link op %0d does not match", x.id, m.op));
      end
      activate(x, "link read");
      x.link_issued = 1'b1;
      x.entry = entry;
      home_read(x);
    end
  endtask

  task automatic home_read(txn_c x);
    int due;
    due = cycle + rand_range(lat_min, lat_max);
    if (chance(p_err)) begin
      link_item_c item;
      item = new();
      item.due = due;
      item.msg = '0;
      item.msg.socket = home_socket;
      item.msg.vc = VC_RSP;
      item.msg.op = LRSP_ERR_COMP;
      item.msg.addr = x.addr;
      item.msg.poison = 1'b1;
      item.msg.dst_tag = {TAG_OUT, 6'(x.entry)};
      item.owner = x;
      link_rsp_queue.push_back(item);
    end else begin
      grant_e grant;
      if (x.op == FREQ_RD_SHARED) grant = chance(50) ? GRANT_S : GRANT_E;
      else grant = GRANT_M;
      if (chance(p_poison)) grant = GRANT_ERR;
      x.grant = grant;
      for (int b = 0; b < 2; b++) begin
        link_item_c item;
        item = new();
        item.due = due;
        x.data[b] = make_beat(x.addr, x.id, b);
        item.dat = '{
            socket: home_socket,
            tag: {TAG_OUT, 6'(x.entry)},
            beat: 1'(b),
            meta: 2'(grant),
            data: x.data[b]
        };
        item.owner = x;
        link_dat_queue.push_back(item);
      end
    end
  endtask

  task automatic home_writeback(txn_c x);
    link_item_c item;
    item = new();
    item.due = cycle + rand_range(lat_min, lat_max);
    item.msg = '0;
    item.msg.socket = home_socket;
    item.msg.vc = VC_RSP;
    item.msg.addr = x.addr;
    item.msg.dst_tag = {TAG_OUT, 6'(x.entry)};
    item.owner = x;
    if (chance(p_stale)) begin
      item.msg.op = LRSP_WB_COMP;
    end else begin
      int index;
      index = -1;
      for (int i = 0; i < 64 && index < 0; i++) if (!pull_index_used[i]) index = i;
      pull_index_used[index] = 1'b1;
      x.pull_index = index;
      by_pull[index] = x;
      item.msg.op = LRSP_WB_PULL;
      item.msg.src_tag = {TAG_IN, 6'(index)};
    end
    link_rsp_queue.push_back(item);
  endtask

  task automatic home_complete(txn_c x);
    link_item_c item;
    item = new();
    item.due = cycle + rand_range(lat_min / 2, lat_max / 2);
    item.msg = '0;
    item.msg.socket = home_socket;
    item.msg.vc = VC_RSP;
    item.msg.op = LRSP_WB_COMP;
    item.msg.addr = x.addr;
    item.msg.dst_tag = {TAG_OUT, 6'(x.entry)};
    item.owner = x;
    link_rsp_queue.push_back(item);
  endtask

  task automatic home_response(link_msg_t m);
    txn_c x;
    if (dead) return;
    if (trace)
      $display(
          "[%0d] link rsp op %0d line %h src %h dst %h", cycle, m.op, m.addr, m.src_tag, m.dst_tag
      );
    if (m.vc != VC_RSP || m.socket != home_socket || m.src_tag.space != TAG_OUT) begin
      fail("malformed link response");
      return;
    end
    case (m.op)
      LRSP_COMP_ACK: begin
        // the entry may already serve a new transaction, so match the
        // oldest read of that entry and line whose CompAck is owed
        int entry;
        entry = int'(m.src_tag.index);
        x = null;
        foreach (pending_forward[i]) begin
          if (x == null && pending_forward[i].entry == entry && pending_forward[i].addr == m.addr) begin
            x = pending_forward[i];
            pending_forward.delete(i);
          end
        end
        if (x == null) begin
          fail($sformatf("CompAck for line %h from entry %0d with no read owed", m.addr, entry));
          return;
        end
        x.compack_forwarded = 1'b1;
        if (home_busy[x.addr] == x) home_busy[x.addr] = null;
      end
      LRSP_WB_CANCEL: begin
        int index;
        index = int'(m.dst_tag.index);
        if (m.dst_tag.space != TAG_IN || !by_pull.exists(index)) begin
          fail("writeback cancel for no pull");
          return;
        end
        x = by_pull[index];
        if (!(x.taken && x.take_cycle <= x.pull_cycle)) begin
          fail($sformatf("txn %0d: cancel without a take before the pull", x.id));
        end
        if (x.pull_beats_seen != 0) fail("cancel after pull data");
        stale_cancels++;
        by_pull.delete(index);
        pull_index_used[index] = 1'b0;
        home_complete(x);
      end
      default: fail($sformatf("unexpected link response op %0d", m.op));
    endcase
  endtask

  task automatic home_data(link_dat_t d);
    txn_c x;
    if (dead) begin
      if (trace) $display("[%0d] link data tag %h beat %0d after the death", cycle, d.tag, d.beat);
      return;
    end
    if (d.socket != home_socket) fail("link data to the wrong socket");
    if (d.tag.space == TAG_IN) begin
      int index;
      index = int'(d.tag.index);
      if (!by_pull.exists(index)) begin
        fail("writeback data for no pull");
        return;
      end
      x = by_pull[index];
      if (x.taken && x.take_cycle <= x.pull_cycle)
        fail($sformatf("txn %0d: data sent after a take", x.id));
      if (d.meta != DMETA_WB_DATA || d.data != x.wb_data[d.beat] || x.pull_beats_seen[d.beat]) begin
        fail($sformatf("txn %0d: bad writeback flit", x.id));
      end
      if (d.beat && !x.pull_beats_seen[0]) fail("writeback beats out of order");
      x.pull_beats_seen[d.beat] = 1'b1;
      if (x.pull_beats_seen == 2'b11) begin
        by_pull.delete(index);
        pull_index_used[index] = 1'b0;
        home_complete(x);
      end
    end else if (d.tag.space == TAG_SNP) begin
      int tag;
      tag = int'(d.tag);
      if (!by_snoop_tag.exists(tag)) begin
        fail("snoop data with no take");
        return;
      end
      x = by_snoop_tag[tag];
      if (d.meta != x.snoop_meta || d.data != x.wb_data[d.beat] || x.snoop_beats_seen[d.beat]) begin
        fail($sformatf(
             "txn %0d: bad snoop data flit tag %h meta %0d/%0d beat %0d data_ok %0d seen %b take %0d",
             x.id,
             d.tag,
             d.meta,
             x.snoop_meta,
             d.beat,
             d.data == x.wb_data[d.beat],
             x.snoop_beats_seen,
             x.take_cycle
             ));
      end
      if (d.beat && !x.snoop_beats_seen[0]) fail("snoop data beats out of order");
      x.snoop_beats_seen[d.beat] = 1'b1;
      if (x.snoop_beats_seen == 2'b11) by_snoop_tag.delete(tag);
    end else begin
      fail("link data with an unexpected tag space");
    end
  endtask

  task automatic drive_home();
    bit rsp_driven;
    rsp_driven = 1'b0;
    ls_ot_rsp.valid <= 1'b0;
    ls_ot_dat.valid <= 1'b0;
    if (dead) return;
    foreach (link_rsp_queue[i]) begin
      if (link_rsp_queue[i].due <= cycle) begin
        link_item_c item;
        txn_c x;
        item = link_rsp_queue[i];
        link_rsp_queue.delete(i);
        x = item.owner;
        ls_ot_rsp.valid <= 1'b1;
        ls_ot_rsp.data  <= item.msg;
        rsp_driven = 1'b1;
        case (item.msg.op)
          LRSP_ERR_COMP: begin
            x.home_error = 1'b1;
            x.home_replied = 1'b1;
            x.error_taken_cycle = cycle + 1;
            home_error_unlogged.push_back(x);
            home_busy[x.addr] = null;
            // the tracker retires a refused read as soon as its ErrComp is
            // queued, so the next request for the line may issue from here on
            if (x.op != FREQ_WB) end_txn(x);
          end
          LRSP_WB_PULL: begin
            x.pulled = 1'b1;
            x.pull_cycle = cycle;
          end
          default: begin
            x.comp_cycle = cycle;
            home_busy[x.addr] = null;
            end_txn(x);
            wbs_done++;
          end
        endcase
        break;
      end
    end
    if (link_dat_queue.size() > 0 && link_dat_queue[0].due <= cycle) begin
      link_item_c item;
      item = link_dat_queue.pop_front();
      ls_ot_dat.valid <= 1'b1;
      ls_ot_dat.data  <= item.dat;
      if (item.dat.beat) begin
        item.owner.home_data_cycle = cycle;
        item.owner.home_replied = 1'b1;
        item.owner.home_poison  = item.owner.grant == GRANT_ERR;
      end
    end else if (p_stray > 0 && !strays_stopped && cycle > last_stray + 8 && chance(p_stray)) begin
      // a flit from a socket that homes nothing here matches no entry
      last_stray = cycle;
      strays_sent++;
      ls_ot_dat.valid <= 1'b1;
      ls_ot_dat.data <= '{
          socket: 2'd2,
          tag: {TAG_OUT, 6'(rand_range(0, 63))},
          beat: 1'b0,
          meta: 2'(GRANT_S),
          data: '0
      };
    end
    if (p_stray > 0 && !strays_stopped && !rsp_driven && cycle > last_stray + 8 && chance(
            p_stray
        )) begin
      // so does a writeback completion for an entry in another tag space
      link_msg_t msg;
      msg = '0;
      msg.socket = home_socket;
      msg.vc = VC_RSP;
      msg.op = LRSP_WB_COMP;
      msg.addr = block_line(1, 1);
      msg.dst_tag = {TAG_SNP, 6'(rand_range(0, 63))};
      last_stray = cycle;
      strays_sent++;
      ls_ot_rsp.valid <= 1'b1;
      ls_ot_rsp.data  <= msg;
    end
    if (p_stray > 0 && !strays_stopped && cycle > last_stray + 8 && chance(
            p_stray
        ) && !outstanding.exists(
            (REQUESTERS - 1) * MAX_TXN + MAX_TXN - 1
        )) begin
      // and writeback data from an agent with no writeback open
      fab_item_c item;
      item = new();
      item.due = cycle;
      item.is_dat = 1'b1;
      item.stray = 1'b1;
      item.dat = '0;
      item.dat.op = FDAT_WB_DATA;
      item.dat.dst = NODE_BRIDGE;
      item.dat.src = node_t'(REQUESTERS - 1);
      item.dat.tag = 8'(MAX_TXN - 1);
      fab_dat_queue.push_back(item);
      last_stray = cycle;
    end
  endtask

  task automatic link_death();
    dead = 1'b1;
    dead_cycle = cycle;
    // requests on each line at the death, counted for the drain bound
    foreach (all_txns[i]) begin
      txn_c x;
      x = all_txns[i];
      if (!x.port_error && !x.ended && (x.arrived || x.complete_cycle < 0)) begin
        line_open[x.addr]++;
        if (line_open[x.addr] > drain_lines_seen) drain_lines_seen = line_open[x.addr];
      end
      if (!x.port_error && x.complete_cycle < 0) begin
        drain_place[x.id] = -1;
        if (x.arrived && !x.ended) begin
          foreach (lines[x.addr].queue[k]) if (lines[x.addr].queue[k] == x) drain_place[x.id] = k;
        end
      end
    end
    link_usable <= 1'b0;
    link_rsp_queue.delete();
    link_dat_queue.delete();
    // CompAcks still queued in the tracker are lost with the link
    pending_forward.delete();
    // held snoop data is dropped with the link
    held_takes.delete();

    // Snoop data owed over the link is lost with it, sent in part or not at
    // all. The tracker must still free the writeback entry that holds it.
    snoop_lost += by_snoop_tag.size();
    foreach (by_snoop_tag[tag]) begin
      if (cycle - by_snoop_tag[tag].take_cycle > snoop_lost_age)
        snoop_lost_age = cycle - by_snoop_tag[tag].take_cycle;
      if (trace) $display("[%0d] snoop data tag %h lost", cycle, tag);
    end
    by_snoop_tag.delete();
    // writebacks that wait on the link end silently
    foreach (all_txns[i]) begin
      if (all_txns[i].op == FREQ_WB && all_txns[i].active) end_txn(all_txns[i]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // DRAINED READS
  // ---------------------------------------------------------------------------
  // A read whose request reached the link port and whose line the home had
  // not fully sent by the death is drained with poisoned data and logged once
  // as ERR_REMOTE_ERROR. The log may come at any cycle from the death up to
  // two cycles after the last beat leaves the tracker. Drained reads leave
  // one at a time, so their events come in the same order.
  function automatic bit drained_read(txn_c x);
    return dead && x.op != FREQ_WB && (x.link_issued || x.link_offered) && !x.home_replied;
  endfunction

  // A stream never withdraws valid, so an offered read is committed to the link.
  function automatic void link_offer(link_msg_t m);
    if (m.vc != VC_REQ || m.op == LREQ_WB || !lines.exists(m.addr)) return;
    foreach (lines[m.addr].queue[i]) begin
      txn_c x;
      x = lines[m.addr].queue[i];
      if (!x.ended && x.op != FREQ_WB) begin
        // the home model checks the offers it takes before the death
        if (dead && !link_req_held && (x.link_issued || x.link_offered)) begin
          fail($sformatf("line %h: link request after the death while txn %0d is open", m.addr, x.id
               ));
        end
        if (trace && !x.link_offered)
          $display("[%0d] link req offered txn %0d line %h", cycle, x.id, m.addr);
        x.link_offered = 1'b1;
        return;
      end
    end
  endfunction

  task automatic tracker_data(fab_dat_t dat);
    txn_c x;
    int   key;
    key = int'(dat.dst) * MAX_TXN + int'(dat.tag);
    if (dat.dst >= REQUESTERS || !outstanding.exists(key)) return;  // checked at the egress
    x = outstanding[key];
    x.port_beats_seen[dat.beat] = 1'b1;
    if (x.port_beats_seen != 2'b11 || !dat.poison || !drained_read(x)) return;
    if (x.drain_cycle >= 0) fail($sformatf("txn %0d: drained data handed to the port twice", x.id));
    x.drain_cycle = cycle;
    if (drain_early.size() > 0) drain_match(x, drain_early.pop_front());
    else drain_unlogged.push_back(x);
  endtask

  function automatic void drain_match(txn_c x, line_addr_t addr);
    if (addr != x.addr) begin
      fail(
          $sformatf(
          "txn %0d: drained read of line %h, its ERR_REMOTE_ERROR names line %h", x.id, x.addr, addr
          ));
      return;
    end
    drained_events++;
    if (trace) $display("[%0d] drained read txn %0d line %h logged", cycle, x.id, x.addr);
  endfunction

  // open reads of a line that can still be drained, less the events already owed to them
  function automatic int drain_room(line_addr_t addr);
    int count;
    count = 0;
    foreach (all_txns[i]) begin
      txn_c x;
      x = all_txns[i];
      if (x.addr == addr && x.op != FREQ_WB && !x.port_error && !x.home_replied &&
          x.done_cycle < 0 && x.drain_cycle < 0) begin
        count++;
      end
    end
    foreach (drain_early[i]) if (drain_early[i] == addr) count--;
    return count;
  endfunction

  // Every ERR_REMOTE_ERROR must match a home error completion or a drained
  // read of its line. Poisoned data from the home leaves nothing to match, so
  // an event for it fails here.
  task automatic remote_error_event(err_event_t event_in);
    if (event_in.source != SRC_OUT_TRACKER) begin
      fail($sformatf(
           "ERR_REMOTE_ERROR for line %h with source %s", event_in.addr, event_in.source.name()));
    end
    if (home_error_match(event_in.addr)) return;
    if (dead && drain_unlogged.size() > 0) begin
      drain_match(drain_unlogged.pop_front(), event_in.addr);
    end else if (dead && drain_room(event_in.addr) > 0) begin
      drain_early.push_back(event_in.addr);
    end else begin
      fail($sformatf(
           "ERR_REMOTE_ERROR for line %h with no drained read or home error", event_in.addr));
    end
  endtask

  task automatic drain_events_due();
    while (drain_unlogged.size() > 0 && cycle >= drain_unlogged[0].drain_cycle + 2) begin
      txn_c x;
      x = drain_unlogged.pop_front();
      fail($sformatf("txn %0d: drained read of line %h not logged as ERR_REMOTE_ERROR", x.id, x.addr
           ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // HOME ERROR COMPLETIONS
  // ---------------------------------------------------------------------------
  // Each LRSP_ERR_COMP the tracker takes owes one ERR_REMOTE_ERROR with the
  // line of its read. The log may come at any cycle from the one in which the
  // tracker takes it up to two cycles after the tracker hands the read's
  // FRSP_ERR_COMP to the port, the margin a drained read gets.
  function automatic bit home_error_match(line_addr_t addr);
    foreach (home_error_unlogged[i]) begin
      txn_c x;
      x = home_error_unlogged[i];
      if (x.addr == addr && x.error_taken_cycle <= cycle) begin
        home_error_unlogged.delete(i);
        home_error_events++;
        if (dead) home_error_events_dead++;
        if (trace) $display("[%0d] home error of txn %0d line %h logged", cycle, x.id, x.addr);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic tracker_response(fab_rsp_t rsp);
    txn_c x;
    int   key;
    key = int'(rsp.dst) * MAX_TXN + int'(rsp.tag);
    if (rsp.op != FRSP_ERR_COMP || rsp.dst >= REQUESTERS || !outstanding.exists(key)) return;
    x = outstanding[key];
    if (x.home_error && x.error_sent_cycle < 0) x.error_sent_cycle = cycle;
  endtask

  task automatic home_error_events_due();
    foreach (home_error_unlogged[i]) begin
      txn_c x;
      x = home_error_unlogged[i];
      if (x.error_sent_cycle >= 0 && cycle >= x.error_sent_cycle + 2) begin
        fail($sformatf("txn %0d: home error completion of line %h not logged as ERR_REMOTE_ERROR",
                       x.id, x.addr));
        home_error_unlogged.delete(i);
        return;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // OPEN ENTRIES BY HOME
  // ---------------------------------------------------------------------------
  // The model knows an entry is open while its home has a read to answer and
  // while the agent holds the CompAck of delivered data. The forwarded
  // CompAck can wait in the send register after its entry has retired, so
  // the home's wait for it is not counted. The flag may trail a window by
  // its own register, so a window counts from its third cycle. A model with
  // nothing open or on its way for 200 cycles allows no flag, since every
  // entry retires within 64 cycles of its last event.
  int busy_must_run = 0;
  int busy_idle_run = 0;
  int busy_checked = 0;  // cycles in which the flag had to be set
  int busy_ack_checked = 0;  // of those, with a CompAck held by an agent

  function automatic bit model_busy(output bit ack_held);
    bit busy;
    busy = 1'b0;
    ack_held = 1'b0;
    foreach (all_txns[i]) begin
      txn_c x;
      x = all_txns[i];
      if (x.port_error || x.op == FREQ_WB || dead) continue;
      if (x.link_issued && !x.home_replied) busy = 1'b1;
      if (x.beats_seen == 2'b11 && !x.compack_sent && !x.delivered_error) begin
        busy = 1'b1;
        ack_held = 1'b1;
      end
    end
    return busy;
  endfunction

  function automatic bit model_idle();
    if (outstanding.size() > 0 || pending_forward.size() > 0 || held_takes.size() > 0 ||
        by_snoop_tag.size() > 0 || link_rsp_queue.size() > 0 || link_dat_queue.size() > 0 ||
        fab_rsp_queue.size() > 0 || fab_dat_queue.size() > 0) begin
      return 1'b0;
    end
    foreach (all_txns[i]) if (!all_txns[i].port_error && !all_txns[i].ended) return 1'b0;
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    bit ack_held;
    if (!rst_n) begin
      busy_must_run <= 0;
      busy_idle_run <= 0;
    end else begin
      busy_must_run <= model_busy(ack_held) ? busy_must_run + 1 : 0;
      busy_idle_run <= model_idle() ? busy_idle_run + 1 : 0;
      if (busy_must_run >= 2) begin
        busy_checked++;
        if (ack_held) busy_ack_checked++;
        if (!ot_home_busy[home_socket]) fail("entry open toward the home, no home busy flag");
      end
      if (busy_idle_run >= 200 && ot_home_busy != '0) fail("home busy flag with no entry open");
      for (int s = 0; s < MAX_SOCKETS; s++) begin
        if (socket_t'(s) != home_socket && ot_home_busy[s]) begin
          fail($sformatf("home busy flag for socket %0d, which homes no line", s));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CROSSING-SNOOP DRIVER
  // ---------------------------------------------------------------------------
  task automatic search_answer();
    // answer to the search two edges back
    if (search_check) begin
      if (!ot_search.rsp_valid) fail("search not answered in the next cycle");
      else begin
        search_state_count[ot_search.rsp_state]++;
        if (!search_allowed[ot_search.rsp_state]) begin
          fail($sformatf(
               "search answered %s, allowed %b", ot_search.rsp_state.name(), search_allowed));
        end
        if (ot_search.rsp_hit != (ot_search.rsp_state != SRCH_NONE)) fail("search hit flag wrong");
        if (search_check_hand == HAND_SEND || search_check_hand == HAND_DROP) begin
          txn_c x;
          x = search_check_release;
          if (search_check_hand == HAND_SEND && dead) begin
            snoop_lost++;
            snoop_lost_late++;
            releases++;
          end else if (search_check_hand == HAND_SEND) begin
            x.snoop_meta = search_check_meta;
            by_snoop_tag[int'(x.snoop_tag)] = x;
            releases++;
          end else begin
            drops++;
          end
        end else if (ot_search.rsp_state == SRCH_DATA && search_check_take) begin
          txn_c x;
          // a writeback that completed in the search cycle still held the data
          x = (search_check_last != null) ? search_check_last : search_check_txn;
          if (x.entry < 0) x.entry = int'(ot_search.rsp_tag.index);
          if (ot_search.rsp_tag != {TAG_OUT, 6'(x.entry)}) fail("search named the wrong entry");
          x.taken = 1'b1;
          x.take_cycle = search_check_cycle;
          x.snoop_tag = search_check_tag;
          x.snoop_meta = search_check_meta;
          // a take answered after the death owes its data to a dead link
          if (search_check_hand == HAND_HOLD) begin
            if (!dead) held_takes.push_back(x);
            holds++;
          end else if (dead) begin
            snoop_lost++;
            snoop_lost_late++;
          end else begin
            by_snoop_tag[int'(search_check_tag)] = x;
          end
          if (trace)
            $display(
                "[%0d] take txn %0d tag %h cycle %0d",
                cycle,
                x.id,
                search_check_tag,
                search_check_cycle
            );
          takes++;
        end
      end
    end else if (ot_search.rsp_valid) begin
      fail("search answer without a request");
    end

    // expectation for the search of the last cycle
    search_check = search_sent;
    if (search_sent) begin
      txn_c x;
      search_allowed = search_expect(search_sent_addr, search_sent_cycle, x, search_check_last);
      if (trace)
        $display(
            "[%0d] search line %h take %0d allowed %b txn %0d",
            cycle,
            search_sent_addr,
            search_sent_take,
            search_allowed,
            (x == null) ? -1 : x.id
        );
      search_check_txn   = x;
      search_check_take  = search_sent_take;
      search_check_cycle = search_sent_cycle;
      search_check_tag   = search_sent_tag;
      search_check_meta  = search_sent_meta;
      search_check_hand  = search_sent_hand;
      search_check_release = search_sent_release;
      searches++;
    end
  endtask

  function automatic bit tag_held(tag_t tag);
    foreach (held_takes[i]) if (held_takes[i].snoop_tag == tag) return 1'b1;
    return 1'b0;
  endfunction

  task automatic drive_search();
    search_sent = 1'b0;
    ot_search.req_valid <= 1'b0;
    if (p_hold > 0 && !dead && held_takes.size() > 0 && chance(20)) begin
      int i;
      txn_c x;
      i = $urandom % held_takes.size();
      x = held_takes[i];
      held_takes.delete(i);
      search_sent = 1'b1;
      search_sent_addr = x.addr;
      search_sent_take = 1'b1;
      search_sent_hand = chance(75) ? HAND_SEND : HAND_DROP;
      search_sent_release = x;
      search_sent_tag = x.snoop_tag;
      search_sent_meta = 2'($urandom_range(1, 3));
      search_sent_cycle = cycle;
      ot_search.req_valid <= 1'b1;
      ot_search.req_addr <= search_sent_addr;
      ot_search.req_take <= 1'b1;
      ot_search.req_hand <= search_sent_hand;
      ot_search.req_socket <= home_socket;
      ot_search.req_tag <= search_sent_tag;
      ot_search.req_meta <= search_sent_meta;
    end else if (p_search > 0 && !dead && chance(p_search)) begin
      line_addr_t addr;
      txn_c candidates[$];
      foreach (all_txns[i]) begin
        if (all_txns[i].op == FREQ_WB && all_txns[i].wb_go && !all_txns[i].ended) begin
          candidates.push_back(all_txns[i]);
        end
      end
      if (candidates.size() > 0 && chance(80)) begin
        addr = candidates[$urandom%candidates.size()].addr;
      end else begin
        addr = block_line(1, rand_range(0, pool_lines - 1));
      end
      search_sent = 1'b1;
      search_sent_addr = addr;
      search_sent_take = chance(50);
      // snoop tags rotate and skip those whose data is still owed
      do begin
        snoop_tag_next  = (snoop_tag_next + 1) % RSNP_ENTRIES;
        search_sent_tag = {TAG_SNP, 6'(snoop_tag_next)};
      end while (by_snoop_tag.exists(
          int'(search_sent_tag)
      ) || (search_check && search_check_tag == search_sent_tag) || tag_held(search_sent_tag));
      search_sent_hand = (p_hold > 0 && search_sent_take && chance(p_hold)) ? HAND_HOLD :
          HAND_AT_ONCE;
      search_sent_release = null;
      search_sent_meta  = chance(50) ? 2'(DMETA_SNP_I) : 2'(DMETA_SNP_S);
      search_sent_cycle = cycle;
      ot_search.req_valid <= 1'b1;
      ot_search.req_addr <= addr;
      ot_search.req_take <= search_sent_take;
      ot_search.req_hand <= search_sent_hand;
      ot_search.req_socket <= home_socket;
      ot_search.req_tag <= search_sent_tag;
      ot_search.req_meta <= search_sent_meta;
    end
  endtask

  // ---------------------------------------------------------------------------
  // DIRECTED BYPASS SEQUENCES
  // ---------------------------------------------------------------------------
  // Owner o on line A holds its CompAck. Its release and a new request for A
  // are placed at a swept offset, so that the owner retires in the cycle
  // before or in the cycle in which the new request is allocated. The
  // hand-over variant parks a second request behind o first.
  task automatic wait_txn_data(int r, line_addr_t addr);
    bit found;
    found = 1'b0;
    while (!found) begin
      @(posedge clk);
      foreach (all_txns[i]) begin
        if (all_txns[i].requester == r && all_txns[i].addr == addr && all_txns[i].beats_seen == 2'b11 &&
            all_txns[i].done_cycle < 0)
          found = 1'b1;
      end
    end
  endtask

  task automatic wait_idle();
    bit work;
    work = 1'b1;
    while (work) begin
      @(posedge clk);
      work = outstanding.size() > 0 || directed.size() > 0 || link_rsp_queue.size() > 0 ||
          link_dat_queue.size() > 0 || fab_rsp_queue.size() > 0;
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic release_compacks(int due);
    while (held_compacks.size() > 0) begin
      txn_c x;
      x = held_compacks.pop_front();
      send_compack(x, due);
    end
  endtask

  task automatic run_directed();
    int iteration;
    iteration = 0;
    hold_compack[0] = 1'b1;
    hold_compack[1] = 1'b1;
    hold_compack[3] = 1'b1;
    for (int offset = -14; offset <= 14; offset++) begin
      line_addr_t addr;
      int release_cycle;
      addr = block_line(2, iteration++);
      directed.push_back('{due: cycle + 1, requester: 0, op: FREQ_RD_SHARED, addr: addr});
      if (directed_mode == 3) begin
        directed.push_back('{due: cycle + 4, requester: 1, op: FREQ_RD_OWN, addr: addr});
        directed.push_back('{due: cycle + 7, requester: 3, op: FREQ_RD_SHARED, addr: addr});
      end
      wait_txn_data(0, addr);
      repeat (4) @(posedge clk);
      release_cycle = cycle + 20;
      // owner's CompAck first; the parked request keeps its own held
      begin
        txn_c owner;
        owner = held_compacks.pop_front();
        send_compack(owner, release_cycle);
      end
      directed.push_back('{due: release_cycle + offset, requester: 2, op: FREQ_RD_SHARED,
                         addr: addr});
      if (directed_mode == 3) begin
        wait_txn_data(1, addr);
        release_compacks(cycle + 1);
        wait_txn_data(3, addr);
        release_compacks(cycle + 1);
      end
      wait_idle();
    end
  endtask

  // ---------------------------------------------------------------------------
  // UNIT TRAFFIC THROUGH THE PORT
  // ---------------------------------------------------------------------------
  // The inbound tracker and export engine are replaced by message sources
  // and sinks. Every message is checked for order per source or destination,
  // and every egress class against the credits the fabric has granted.
  localparam int UNIT_SOURCES = 7;  // it req, xs req, it snp, it rsp, xs rsp, it dat, xs dat
  localparam int CLASSES = 5;  // read, writeback, snoop, response, data credits
  localparam int UNIT_BLOCK = 100;

  bit units_mode;
  bit units_on;  // sources still generate
  int units_until = 6000;
  int p_units = 30;
  int starve_class = -1;
  int starve_from = 1000;
  int starve_to = 4000;
  int starve_slack;
  int unit_seq = 0;
  bit unit_valid[UNIT_SOURCES];
  fab_req_t expect_req[2][$];
  fab_snp_t expect_snp_out[$];
  fab_rsp_t expect_rsp_out[2][$];
  fab_dat_t expect_dat_out[2][$];
  fab_rsp_t expect_it_rsp[$];
  fab_rsp_t expect_xs_rsp[$];
  fab_dat_t expect_it_dat[$];
  fab_snp_t expect_foreign[$];
  fab_snp_t expect_self[$];
  int evict_drops_sent = 0;
  int no_entry_events = 0;
  int egress_granted[CLASSES];
  int egress_received[CLASSES];
  int egress_owed[CLASSES];
  int class_in_window[CLASSES];
  int snp_in_credits = 0;
  int unit_messages = 0;

  function automatic int unit_source(line_addr_t addr);
    return int'(addr[LINE_W-1-:RANGE_ADDR_W]) - UNIT_BLOCK;
  endfunction

  function automatic void egress_take(int c);
    egress_received[c]++;
    egress_owed[c]++;
    if (c == fair_class) fair_due.push_back(cycle + fair_return);
    if (egress_received[c] > egress_granted[c])
      fail($sformatf("egress class %0d sent without a credit", c));
    if (starve_class >= 0 && cycle >= starve_from && cycle < starve_to) class_in_window[c]++;
  endfunction

  task automatic unit_egress_checks();
    if (fab_req_out_valid) begin
      int source;
      fab_req_t expected;
      egress_take(fab_req_out.op == FREQ_WB ? 1 : 0);
      source = unit_source(fab_req_out.addr);
      if (source < 0 || source > 1 || expect_req[source].size() == 0) begin
        fail("request egress with no source message");
      end else begin
        expected = expect_req[source].pop_front();
        if (fab_req_out != expected)
          fail($sformatf("request egress out of order from source %0d", source));
        unit_messages++;
      end
    end
    if (fab_snp_out_valid) begin
      egress_take(2);
      if (expect_snp_out.size() == 0 || fab_snp_out != expect_snp_out.pop_front()) begin
        fail("snoop egress out of order");
      end
      unit_messages++;
    end
  endtask

  function automatic bit unit_response(fab_rsp_t rsp);
    int source;
    if (rsp.dst < NODE_HOME_BASE) return 1'b0;
    source = unit_source(rsp.addr) - 3;
    if (source < 0 || source > 1 || expect_rsp_out[source].size() == 0 ||
        rsp != expect_rsp_out[source].pop_front()) begin
      fail("response egress out of order");
    end
    unit_messages++;
    return 1'b1;
  endfunction

  function automatic bit unit_data(fab_dat_t dat);
    int source;
    if (dat.dst < NODE_HOME_BASE) return 1'b0;
    source = unit_source(dat.addr) - 5;
    if (source < 0 || source > 1 || expect_dat_out[source].size() == 0 ||
        dat != expect_dat_out[source].pop_front()) begin
      fail("data egress out of order");
    end
    unit_messages++;
    return 1'b1;
  endfunction

  task automatic unit_ingress_checks();
    if (fp_it_rsp.valid && fp_it_rsp.ready) begin
      if (expect_it_rsp.size() == 0 || fp_it_rsp.data != expect_it_rsp.pop_front()) begin
        fail("response routed to the inbound tracker out of order");
      end
    end
    if (fp_xs_rsp.valid && fp_xs_rsp.ready) begin
      if (expect_xs_rsp.size() == 0 || fp_xs_rsp.data != expect_xs_rsp.pop_front()) begin
        fail("response routed to the export engine out of order");
      end
    end
    if (fp_it_dat.valid && fp_it_dat.ready) begin
      if (expect_it_dat.size() == 0 || fp_it_dat.data != expect_it_dat.pop_front()) begin
        fail("data routed to the inbound tracker out of order");
      end
    end
    if (fp_xs_snp.valid && fp_xs_snp.ready) begin
      if (fp_xs_snp.data.self_snoop) begin
        if (expect_self.size() == 0 || fp_xs_snp.data != expect_self.pop_front())
          fail("self-snoop out of order");
      end else begin
        if (expect_foreign.size() == 0 || fp_xs_snp.data != expect_foreign.pop_front()) begin
          fail("foreign snoop out of order");
        end
      end
    end
    snp_in_credits += int'(fab_snp_in_credit);
    if (snp_in_credits + expect_foreign.size() > XSNP_ENTRIES)
      fail("more snoop credits than snoop entries");
  endtask

  // unit sources toward the fabric, one message held per source until taken
  task automatic drive_units();
    logic fired[UNIT_SOURCES];
    fired[0] = it_fp_req.valid && it_fp_req.ready;
    fired[1] = xs_fp_req.valid && xs_fp_req.ready;
    fired[2] = it_fp_snp.valid && it_fp_snp.ready;
    fired[3] = it_fp_rsp.valid && it_fp_rsp.ready;
    fired[4] = xs_fp_rsp.valid && xs_fp_rsp.ready;
    fired[5] = it_fp_dat.valid && it_fp_dat.ready;
    fired[6] = xs_fp_dat.valid && xs_fp_dat.ready;
    units_on = units_mode && cycle < units_until;
    for (int u = 0; u < UNIT_SOURCES; u++) begin
      if (fired[u]) unit_valid[u] = 1'b0;
      if (units_on && !unit_valid[u] && chance(p_units)) begin
        line_addr_t addr;
        addr = block_line(UNIT_BLOCK + u, unit_seq++);
        unit_valid[u] = 1'b1;
        case (u)
          0, 1: begin
            fab_req_t req;
            req = '{
                op: chance(40) ? FREQ_WB : (chance(50) ? FREQ_RD_SHARED : FREQ_RD_OWN),
                addr: addr,
                src: NODE_BRIDGE,
                txn: {TAG_IN, 6'(unit_seq)},
                self_snoop: 1'b1
            };
            if (req.op == FREQ_WB) req.self_snoop = 1'b0;
            expect_req[u].push_back(req);
            if (u == 0) it_fp_req.data <= req;
            else xs_fp_req.data <= req;
          end
          2: begin
            fab_snp_t snp;
            snp = '{
                op: FSNP_INV,
                addr: addr,
                self_snoop: 1'b0,
                req_node: NODE_BRIDGE,
                req_txn: 8'(unit_seq),
                home_node: NODE_BRIDGE,
                home_tag: 8'(unit_seq)
            };
            expect_snp_out.push_back(snp);
            it_fp_snp.data <= snp;
          end
          3, 4: begin
            fab_rsp_t rsp;
            rsp = '{
                op: FRSP_COMP_ACK,
                dst: NODE_HOME_BASE,
                src: NODE_BRIDGE,
                tag: 8'(unit_seq),
                addr: addr
            };
            expect_rsp_out[u-3].push_back(rsp);
            if (u == 3) it_fp_rsp.data <= rsp;
            else xs_fp_rsp.data <= rsp;
          end
          default: begin
            fab_dat_t dat;
            dat = '0;
            dat.op = FDAT_WB_DATA;
            dat.dst = NODE_HOME_BASE;
            dat.src = NODE_BRIDGE;
            dat.tag = 8'(unit_seq);
            dat.beat = 1'(unit_seq);
            dat.addr = addr;
            dat.data = make_beat(addr, unit_seq, 0);
            expect_dat_out[u-5].push_back(dat);
            if (u == 5) it_fp_dat.data <= dat;
            else xs_fp_dat.data <= dat;
          end
        endcase
      end
    end
    it_fp_req.valid  <= unit_valid[0];
    xs_fp_req.valid  <= unit_valid[1];
    it_fp_snp.valid  <= unit_valid[2];
    it_fp_rsp.valid  <= unit_valid[3];
    xs_fp_rsp.valid  <= unit_valid[4];
    it_fp_dat.valid  <= unit_valid[5];
    xs_fp_dat.valid  <= unit_valid[6];
    fp_xs_snp.ready  <= !chance(backpressure);
    fp_it_rsp.ready  <= !chance(backpressure);
    fp_xs_rsp.ready  <= !chance(backpressure);
    fp_it_dat.ready  <= !chance(backpressure);

    // messages from the fabric toward the other units
    fab_snp_in_valid <= 1'b0;
    if (units_on && chance(p_units / 2)) begin
      fab_snp_t snp;
      bit self;
      self = chance(50);
      snp = '{
          op: FSNP_SHARED,
          addr: block_line(UNIT_BLOCK + 8, unit_seq++),
          self_snoop: self,
          req_node: 5'd3,
          req_txn: 8'(unit_seq),
          home_node: NODE_HOME_BASE,
          home_tag: 8'(unit_seq)
      };
      if (self && expect_self.size() < IN_ENTRIES) begin
        expect_self.push_back(snp);
        fab_snp_in_valid <= 1'b1;
        fab_snp_in <= snp;
      end else if (!self && snp_in_credits > 0) begin
        snp_in_credits--;
        expect_foreign.push_back(snp);
        fab_snp_in_valid <= 1'b1;
        fab_snp_in <= snp;
      end
    end
    if (units_on && chance(p_units / 3)) begin
      fab_item_c  item;
      tag_space_e space;
      item = new();
      item.due = cycle;
      space = tag_space_e'(rand_range(1, 3));
      item.rsp = '{
          op: FRSP_SNP_I,
          dst: NODE_BRIDGE,
          src: NODE_HOME_BASE,
          tag: {space, 6'(unit_seq)},
          addr: block_line(UNIT_BLOCK + 9, unit_seq++)
      };
      fab_rsp_queue.push_back(item);
    end
    if (units_on && chance(p_units / 3)) begin
      fab_item_c  item;
      tag_space_e space;
      item = new();
      item.due = cycle;
      item.is_dat = 1'b1;
      space = tag_space_e'(rand_range(1, 3));
      item.dat = '0;
      item.dat.op = chance(50) ? FDAT_DATA : FDAT_SNP_DATA;
      item.dat.dst = NODE_BRIDGE;
      item.dat.src = NODE_HOME_BASE;
      item.dat.tag = {space, 6'(unit_seq)};
      item.dat.addr = block_line(UNIT_BLOCK + 10, unit_seq++);
      item.dat.data = make_beat(item.dat.addr, unit_seq, 1);
      fab_dat_queue.push_back(item);
    end
  endtask

  function automatic bit unit_pending();
    int pending;
    pending = expect_req[0].size() + expect_req[1].size() + expect_snp_out.size() +
        expect_rsp_out[0].size() + expect_rsp_out[1].size() + expect_dat_out[0].size() +
        expect_dat_out[1].size() + expect_it_rsp.size() + expect_xs_rsp.size() +
        expect_it_dat.size() + expect_foreign.size() + expect_self.size();
    for (int u = 0; u < UNIT_SOURCES; u++) pending += int'(unit_valid[u]);
    return pending != 0;
  endfunction

  // a message toward a unit leaves the agents' queue
  function automatic void unit_ingress_sent(fab_item_c item);
    tag_space_e space;
    if (item.is_dat) begin
      space = tag_space_e'(item.dat.tag[7:6]);
      if (space == TAG_EVICT) evict_drops_sent++;
      else expect_it_dat.push_back(item.dat);
    end else begin
      space = tag_space_e'(item.rsp.tag[7:6]);
      if (space == TAG_EVICT) expect_xs_rsp.push_back(item.rsp);
      else expect_it_rsp.push_back(item.rsp);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // TEST CONTROL
  // ---------------------------------------------------------------------------
  initial begin
    int reset_cycles;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("ops=%d", ops));
    void'($value$plusargs("requesters=%d", active_requesters));
    void'($value$plusargs("quantum=%d", quantum));
    void'($value$plusargs("lines=%d", pool_lines));
    void'($value$plusargs("p_wb=%d", p_wb));
    void'($value$plusargs("p_cancel=%d", p_cancel));
    void'($value$plusargs("p_err=%d", p_err));
    void'($value$plusargs("p_poison=%d", p_poison));
    void'($value$plusargs("p_stale=%d", p_stale));
    void'($value$plusargs("p_unmapped=%d", p_unmapped));
    void'($value$plusargs("p_search=%d", p_search));
    void'($value$plusargs("p_hold=%d", p_hold));
    void'($value$plusargs("p_issue=%d", p_issue));
    void'($value$plusargs("bp=%d", backpressure));
    void'($value$plusargs("lat_min=%d", lat_min));
    void'($value$plusargs("lat_max=%d", lat_max));
    void'($value$plusargs("ack_delay=%d", ack_delay));
    void'($value$plusargs("outstanding=%d", max_outstanding));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("fatal_cycle=%d", fatal_cycle));
    void'($value$plusargs("reset_cycle=%d", reset_cycle));
    void'($value$plusargs("p_stray=%d", p_stray));
    void'($value$plusargs("distinct=%d", distinct_lines));
    void'($value$plusargs("reads_only=%d", reads_only));
    void'($value$plusargs("directed=%d", directed_mode));
    isolated_mode = $test$plusargs("isolated");
    skew_mode = $test$plusargs("skew");
    gating_mode = $test$plusargs("gating");
    trace = $test$plusargs("trace");
    units_mode = $test$plusargs("units");
    void'($value$plusargs("p_units=%d", p_units));
    void'($value$plusargs("starve_class=%d", starve_class));
    void'($value$plusargs("starve_from=%d", starve_from));
    void'($value$plusargs("starve_to=%d", starve_to));
    void'($value$plusargs("units_until=%d", units_until));
    void'($value$plusargs("fair_class=%d", fair_class));
    void'($value$plusargs("fair_return=%d", fair_return));
    void'($value$plusargs("deliver_bound=%d", deliver_bound));
    void'($value$plusargs("drain_bound=%d", drain_bound));
    void'($value$plusargs("drain_lines=%d", drain_lines));
    void'($value$plusargs("min_drained=%d", min_drained));
    void'($value$plusargs("min_home_errors=%d", min_home_errors));
    void'($value$plusargs("min_snoop_lost=%d", min_snoop_lost));
    void'($value$plusargs("min_snoop_lost_late=%d", min_snoop_lost_late));
    fresh_after_death = $test$plusargs("fresh_after_death");
    void'($urandom(seed));

    fab_req_in_valid = 1'b0;
    fab_rsp_in_valid = 1'b0;
    fab_dat_in_valid = 1'b0;
    fab_rsp_out_credit = 1'b0;
    fab_dat_out_credit = 1'b0;
    ls_ot_rsp.valid = 1'b0;
    ls_ot_dat.valid = 1'b0;
    ls_ot_rsp.data = '0;
    ls_ot_dat.data = '0;
    ot_ls_req.ready = 1'b0;
    ot_ls_rsp.ready = 1'b0;
    ot_ls_dat.ready = 1'b0;
    ot_search.req_valid = 1'b0;
    ot_search.req_addr = '0;
    ot_search.req_take = 1'b0;
    ot_search.req_hand = HAND_AT_ONCE;
    ot_search.req_socket = '0;
    ot_search.req_tag = '0;
    ot_search.req_meta = '0;
    group_force = '0;
    link_usable = isolated_mode ? 1'b0 : 1'b1;
    cfg.isolated = isolated_mode;
    cfg.rotate_quantum = 16'(quantum);
    for (int c = 0; c < CLASSES; c++) egress_owed[c] = (c == fair_class) ? 1 : 4;
    if (fair_class >= 0) fair_due.push_back(0);
    fab_snp_in_valid = 1'b0;
    fab_snp_in = '0;
    fab_req_out_credit = 1'b0;
    fab_wb_out_credit = 1'b0;
    fab_snp_out_credit = 1'b0;
    it_fp_req.valid = 1'b0;
    xs_fp_req.valid = 1'b0;
    it_fp_snp.valid = 1'b0;
    it_fp_rsp.valid = 1'b0;
    xs_fp_rsp.valid = 1'b0;
    it_fp_dat.valid = 1'b0;
    xs_fp_dat.valid = 1'b0;
    it_fp_req.data = '0;
    xs_fp_req.data = '0;
    it_fp_snp.data = '0;
    it_fp_rsp.data = '0;
    xs_fp_rsp.data = '0;
    it_fp_dat.data = '0;
    xs_fp_dat.data = '0;
    fp_xs_snp.ready = 1'b1;
    fp_it_rsp.ready = 1'b1;
    fp_xs_rsp.ready = 1'b1;
    fp_it_dat.ready = 1'b1;
    for (int r = 0; r < REQUESTERS; r++) begin
      work_left[r] = (r < active_requesters && directed_mode == 0) ? ops : 0;
      last_data_cycle[r] = 0;
    end

    // RESET
    // No credit may pulse and no output may be valid while reset is held.
    reset_cycles = 8;
    @(posedge clk);
    repeat (reset_cycles) begin
      @(posedge clk);
      if (fab_req_in_credit != 0 || fab_rsp_in_credit || fab_dat_in_credit || fab_snp_in_credit ||
          fab_rsp_out_valid || fab_dat_out_valid || ot_ls_req.valid || ot_ls_rsp.valid ||
          ot_ls_dat.valid || ot_search.rsp_valid) begin
        fail("activity during reset");
      end
    end
    rst_n <= 1'b1;

    if (directed_mode != 0) begin
      lat_min = 10;
      lat_max = 10;
      backpressure = 0;
      repeat (4) @(posedge clk);
      run_directed();
    end

    // RESET IN MID-TRAFFIC
    // The agents end their open transactions with the bridge and forget
    // their credits, as the platform does on a reset of the bridge; the
    // second phase then starts from the first credit after reset.
    if (reset_cycle >= 0) begin
      while (cycle < reset_cycle) @(posedge clk);
      mid_traffic_reset();
    end

    // COMPLETION
    while (1) begin
      bit work;
      @(posedge clk);
      work = outstanding.size() > 0 || directed.size() > 0 || link_rsp_queue.size() > 0 ||
          link_dat_queue.size() > 0 || fab_rsp_queue.size() > 0 || fab_dat_queue.size() > 0;
      foreach (all_txns[i]) if (!all_txns[i].port_error && !all_txns[i].ended) work = 1'b1;
      if (held_takes.size() > 0 && !dead) work = 1'b1;
      if (units_mode && (units_on || unit_pending())) work = 1'b1;
      for (int r = 0; r < REQUESTERS; r++) if (work_left[r] > 0) work = 1'b1;
      if (!work) break;
      foreach (outstanding[key]) begin
        if (cycle - outstanding[key].issue_cycle > 60000) begin
          fail($sformatf("txn %0d did not complete within 60000 cycles", outstanding[key].id));
          $fatal(1, "hang");
        end
      end
    end
    strays_stopped = 1'b1;
    repeat (100) @(posedge clk);
    final_checks();
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  task automatic mid_traffic_reset();
    int first_credit;
    rst_n <= 1'b0;
    $display("[%0d] reset in mid-traffic with %0d transactions open", cycle, outstanding.size());
    @(posedge clk);
    repeat (10) begin
      @(posedge clk);
      if (fab_req_in_credit != 0 || fab_rsp_in_credit || fab_dat_in_credit || fab_snp_in_credit ||
          fab_rsp_out_valid || fab_dat_out_valid || ot_ls_req.valid || ot_ls_rsp.valid ||
          ot_ls_dat.valid || ot_search.rsp_valid) begin
        fail("activity during reset");
      end
    end
    outstanding.delete();
    lines.delete();
    home_busy.delete();
    pending_forward.delete();
    by_pull.delete();
    by_snoop_tag.delete();
    held_takes.delete();
    fab_rsp_queue.delete();
    fab_dat_queue.delete();
    link_rsp_queue.delete();
    link_dat_queue.delete();
    held_compacks.delete();
    drain_unlogged.delete();
    drain_early.delete();
    home_error_unlogged.delete();
    link_req_held = 1'b0;
    foreach (all_txns[i]) begin
      all_txns[i].ended = 1'b1;
      all_txns[i].port_error = 1'b1;
    end
    for (int i = 0; i < 64; i++) pull_index_used[i] = 1'b0;
    for (int r = 0; r < REQUESTERS; r++) begin
      req_credits[r] = 0;
      in_flight[r]   = 0;
      work_left[r]   = (r < active_requesters) ? ops : 0;
    end
    rsp_in_credits = 0;
    dat_in_credits = 0;
    snp_in_credits = 0;
    for (int u = 0; u < UNIT_SOURCES; u++) unit_valid[u] = 1'b0;
    expect_req[0].delete();
    expect_req[1].delete();
    expect_snp_out.delete();
    expect_rsp_out[0].delete();
    expect_rsp_out[1].delete();
    expect_dat_out[0].delete();
    expect_dat_out[1].delete();
    expect_it_rsp.delete();
    expect_xs_rsp.delete();
    expect_it_dat.delete();
    expect_foreign.delete();
    expect_self.delete();
    no_entry_events  = 0;
    evict_drops_sent = 0;
    for (int c = 0; c < CLASSES; c++) begin
      egress_owed[c] = 4;
      egress_granted[c] = 0;
      egress_received[c] = 0;
    end
    search_sent = 1'b0;
    search_check = 1'b0;
    arb_pointer = 0;
    arb_count = 0;
    phase = 1;
    issue_now = 1'b1;
    rst_n <= 1'b1;

    // the first request goes out in the cycle its credit is seen
    first_credit = -1;
    while (first_credit < 0) begin
      @(posedge clk);
      for (int r = 0; r < REQUESTERS; r++)
      if (req_credits[r] > 0 && first_credit < 0) first_credit = cycle;
    end
    $display("[%0d] first request credit after reset", first_credit);
  endtask

  task automatic unit_final_checks();
    if (expect_req[0].size() + expect_req[1].size() + expect_snp_out.size() +
        expect_rsp_out[0].size() + expect_rsp_out[1].size() + expect_dat_out[0].size() +
        expect_dat_out[1].size() != 0) begin
      fail("unit messages not delivered to the fabric");
    end
    if (expect_it_rsp.size() + expect_xs_rsp.size() + expect_it_dat.size() + expect_foreign.size() +
        expect_self.size() != 0) begin
      fail("fabric messages not delivered to the units");
    end
    if (no_entry_events != evict_drops_sent) begin
      fail($sformatf(
           "%0d eviction-space beats dropped, %0d logged", evict_drops_sent, no_entry_events));
    end
    if (snp_in_credits != XSNP_ENTRIES)
      fail($sformatf("%0d snoop credits at the end", snp_in_credits));
    $display("STATS unit_messages=%0d evict_drops=%0d window per class=%0d/%0d/%0d/%0d/%0d",
             unit_messages, evict_drops_sent, class_in_window[0], class_in_window[1],
             class_in_window[2], class_in_window[3], class_in_window[4]);
    if (starve_class >= 0) begin
      if (class_in_window[starve_class] > starve_slack) fail("starved class sent without credits");
      for (int c = 0; c < CLASSES; c++) begin
        // reads and writebacks share each unit's request stream, so only
        // the other fabric classes must make progress
        if (c != starve_class && !(c < 2 && starve_class < 2) && class_in_window[c] == 0) begin
          fail($sformatf("class %0d stalled behind class %0d", c, starve_class));
        end
      end
    end
  endtask

  task automatic final_checks();
    real skew;
    int  t_max;
    int  t_min;
    for (int r = 0; r < REQUESTERS; r++) begin
      if (req_credits[r] != REQ_QUEUE_DEPTH)
        fail($sformatf("requester %0d holds %0d credits", r, req_credits[r]));
    end
    if (rsp_in_credits != 16 || dat_in_credits != 16) fail("ingress credits not all returned");
    if (link_rsp_queue.size() != 0 || link_dat_queue.size() != 0) fail("home still busy");
    if (by_snoop_tag.size() != 0) fail("snoop data owed at the end");
    if (held_takes.size() != 0 && !dead) fail("held snoop data never released");
    if (fatal_cycle >= 0) begin
      $display(
          "STATS snoop data lost with the link=%0d (%0d answered after the death, oldest take %0d cycles before it), test needs %0d (%0d)",
          snoop_lost, snoop_lost_late, snoop_lost_age, min_snoop_lost, min_snoop_lost_late);
    end
    if (snoop_lost < min_snoop_lost) begin
      fail($sformatf("%0d takes lost their data with the link, the test needs %0d", snoop_lost,
                     min_snoop_lost));
    end
    if (snoop_lost_late < min_snoop_lost_late) begin
      fail($sformatf("%0d takes answered after the link death, the test needs %0d",
                     snoop_lost_late, min_snoop_lost_late));
    end
    if (p_hold > 0) begin
      $display("STATS holds=%0d releases=%0d drops=%0d", holds, releases, drops);
      if (holds == 0 || releases == 0 || drops == 0) fail("hold, release or drop not reached");
    end
    if (pending_forward.size() != 0) fail("CompAck not forwarded to the home");
    if (ot_home_busy != '0) fail("home busy flag set at the end");
    $display("STATS home busy checked in %0d cycles, %0d with a CompAck held", busy_checked,
             busy_ack_checked);
    if (ack_delay > 10 && busy_ack_checked == 0) fail("no CompAck held long enough to check");
    if (units_mode) unit_final_checks();
    if (p_stray > 0) $display("STATS strays=%0d logged=%0d", strays_sent, stray_events);
    if (p_stray > 0 && strays_sent == 0) fail("no stray message sent");
    if (stray_events != strays_sent) begin
      fail($sformatf("%0d stray messages sent, %0d logged", strays_sent, stray_events));
    end
    if (u_out_tracker.u_alloc.free_count != OUT_ENTRIES) fail("tracker entries still in use");

    // DRAINED READS
    foreach (drain_unlogged[i]) begin
      fail($sformatf(
           "txn %0d: drained read of line %h not logged",
           drain_unlogged[i].id,
           drain_unlogged[i].addr
           ));
    end
    foreach (drain_early[i]) begin
      fail($sformatf("ERR_REMOTE_ERROR for line %h matched no drained read", drain_early[i]));
    end
    $display("STATS drained reads=%0d logged=%0d, test needs %0d", drained_reads, drained_events,
             min_drained);
    if (drained_events != drained_reads) begin
      fail($sformatf("%0d drained reads, %0d logged", drained_reads, drained_events));
    end
    if (drained_reads < min_drained) begin
      fail($sformatf("%0d drained reads, the test needs %0d", drained_reads, min_drained));
    end

    // HOME ERROR COMPLETIONS
    foreach (home_error_unlogged[i]) begin
      fail($sformatf(
           "txn %0d: home error completion of line %h not logged",
           home_error_unlogged[i].id,
           home_error_unlogged[i].addr
           ));
    end
    $display("STATS home errors=%0d logged=%0d (%0d after the link death), test needs %0d",
             home_errors, home_error_events, home_error_events_dead, min_home_errors);
    if (home_errors < min_home_errors) begin
      fail($sformatf("%0d home error completions, the test needs %0d", home_errors, min_home_errors));
    end

    // FAIRNESS BOUNDS
    if (deliver_bound >= 0) begin
      $display("STATS longest data wait %0d cycles, bound %0d", deliver_wait_max, deliver_bound);
      if (deliver_wait_max == 0) fail("no read data delivered");
    end
    if (drain_bound >= 0) begin
      int open_at_death;
      open_at_death = 0;
      if (dead_cycle < 0) fail("the link did not die");
      foreach (all_txns[i]) begin
        txn_c x;
        x = all_txns[i];
        if (x.issue_cycle <= dead_cycle && !x.port_error &&
            (x.complete_cycle < 0 || x.complete_cycle > dead_cycle)) begin
          open_at_death++;
          if (x.complete_cycle < 0) begin
            fail($sformatf("txn %0d open at the link death never completed", x.id));
          end else if (x.complete_cycle - dead_cycle > drain_max) begin
            drain_max = x.complete_cycle - dead_cycle;
          end
        end
      end
      $display("STATS open at the link death %0d, last completed %0d cycles after it, bound %0d",
               open_at_death, drain_max, drain_bound);
      $display("STATS most requests on one line at the link death %0d, bound assumes %0d",
               drain_lines_seen, drain_lines);
      for (int k = -1; k < OUT_ENTRIES; k++) begin
        int count;
        int longest;
        count = 0;
        longest = 0;
        foreach (drain_place[id]) begin
          if (drain_place[id] == k && all_txns[id].complete_cycle > dead_cycle) begin
            count++;
            if (all_txns[id].complete_cycle - dead_cycle > longest)
              longest = all_txns[id].complete_cycle - dead_cycle;
          end
        end
        if (count > 0 && k < 0)
          $display("STATS drain of requests queued at the port at the death: %0d, longest %0d cycles",
                   count, longest);
        else if (count > 0)
          $display("STATS drain of requests %0d places back on their line at the death: %0d, longest %0d cycles",
                   k, count, longest);
      end
      if (drain_lines >= 0 && drain_lines_seen > drain_lines)
        fail($sformatf("%0d requests on one line at the link death, drain bound assumes %0d",
                       drain_lines_seen, drain_lines));
      if (open_at_death == 0) fail("no request open at the link death");
      if (drain_max > drain_bound) fail($sformatf("drain took %0d cycles, bound %0d", drain_max,
                                                  drain_bound));
    end

    $display(
        "STATS cycles=%0d txns=%0d reads=%0d writebacks=%0d port_errors=%0d poisoned=%0d home_errors=%0d",
        cycle, all_txns.size(), reads_done, wbs_done, port_errors, poisoned, home_errors);
    $display(
        "STATS agent_cancels=%0d stale_cancels=%0d searches=%0d takes=%0d answers none/busy/data/sent=%0d/%0d/%0d/%0d",
        cancels, stale_cancels, searches, takes, search_state_count[0], search_state_count[1],
        search_state_count[2], search_state_count[3]);
    $display(
        "STATS grants=%0d quantum_rotations=%0d bypass same_cycle=%0d cycle_before=%0d handover=%0d (same cycle %0d)",
        grants, quantum_rotations, count_same_cycle, count_cycle_before, count_handover,
        count_handover_now);
    $display("STATS group_enable=%0.4f pool_full=%0.4f",
             real'(group_enabled_cycles) / real'(GROUPS * measured_cycles),
             real'(pool_full_cycles) / real'(measured_cycles));

    case (directed_mode)
      1: if (count_same_cycle == 0) fail("bypass_retire_same_cycle not hit");
      2: if (count_cycle_before == 0) fail("bypass_retire_cycle_before not hit");
      3: begin
        if (count_handover_now == 0) fail("hand-over in the allocation cycle not hit");
        if (count_handover - count_handover_now == 0) fail("hand-over in the cycle before not hit");
      end
      default: ;
    endcase
    if (quantum > 1 && quantum < 8 && quantum_rotations == 0) fail("no quantum rotation seen");
    if (p_search > 0 && !isolated_mode && takes == 0) fail("no crossing snoop took data");

    if (skew_mode) begin
      t_max = 0;
      t_min = 1 << 30;
      for (int r = 0; r < active_requesters; r++) begin
        int t;
        t = last_data_cycle[r] - first_issue_cycle;
        if (t > t_max) t_max = t;
        if (t < t_min) t_min = t;
      end
      skew = real'(t_max - t_min) / real'(t_max);
      if (trace) begin
        for (int r = 0; r < active_requesters; r++) begin
          $display("SKEW requester %0d last grant %0d last data %0d", r,
                   last_grant_cycle[r] - first_issue_cycle, last_data_cycle[r] - first_issue_cycle);
        end
      end
      $display(
          "SKEW quantum=%0d reads_per_requester=%0d t_min=%0d t_max=%0d skew=%0.4f pool_full=%0.3f",
          quantum, ops, t_min, t_max, skew, real'(pool_full_cycles) / real'(measured_cycles));
      if (real'(pool_full_cycles) / real'(measured_cycles) < 0.5) fail("pool was not saturated");
      if (skew > 0.02) fail($sformatf("execution skew %0.4f above 0.02", skew));
    end

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED %s", test_name);
    $finish;
  endtask

endmodule
