// One socket's interconnect: routes by the address map, broadcasts and
// combines snoops, and keeps the credits of every class toward the bridge.
typedef struct {
  bit to_bridge;  // issuer is the bridge, else the home agent
  fab_snp_t snp;
  int pending;
  int data_count;
  line_data_t data;
  bit keep;
  bit poison;
  logic [1:0] bridge_beats;
  bit bridge_answered;
} tb_combine_t;

typedef enum int {
  CLASS_REQ,
  CLASS_WB,
  CLASS_SNP,
  CLASS_RSP,
  CLASS_DAT,
  CLASSES
} tb_class_e;

class tb_fabric;
  int socket;
  tb_ref_model ref_model;
  tb_cache_agent agent[REQUESTERS];
  tb_home_agent home;

  // toward the bridge
  fab_req_t req_queue[REQUESTERS][$];
  fab_snp_t snp_queue[$];
  fab_rsp_t rsp_queue[$];  // home agent
  fab_dat_t dat_queue[$];
  fab_rsp_t rsp_answers[$];  // caching agents and combined snoop answers
  fab_dat_t dat_answers[$];
  bit dat_from_answers;  // the beat in progress came from dat_answers
  int req_credit[REQUESTERS];
  int snp_credit;
  int rsp_credit;
  int dat_credit;
  int req_pointer;

  // egress credits granted to the bridge
  int egress_limit[CLASSES];
  int egress_owed[CLASSES];  // credits to pulse
  int egress_held[CLASSES];  // credits the bridge holds
  bit egress_hold[CLASSES];  // stop pulsing, for the out-of-credit test
  int egress_grant[CLASSES] = '{default: 0};  // credits to grant from the next reset, 0 for the tb_cfg count
  int egress_return[CLASSES] = '{default: 0};  // SNP, RSP and DAT: cycles from a use to its credit pulse, 0 at once
  longint egress_due[CLASSES][$];  // cycles in which returned credits become owed
  bit snoop_held[line_addr_t];  // home snoops of these lines wait before the bridge

  // BACKPRESSURE
  // Each cycle an offer to the bridge or a credit pulse to it is skipped with
  // this chance, but never more than stall_max cycles in a row, so the fabric
  // stays within the fairness bound B of the completion bound.
  int stall_pm = 0;
  int stall_max = 8;
  int stalled[2 * CLASSES];

  tb_combine_t combine[int];  // home snoops by home_tag, bridge snoops by 256 + tag

  // driven into the bridge
  logic req_in_valid;
  fab_req_t req_in;
  logic snp_in_valid;
  fab_snp_t snp_in;
  logic rsp_in_valid;
  fab_rsp_t rsp_in;
  logic dat_in_valid;
  fab_dat_t dat_in;
  logic [CLASSES-1:0] credit_out;

  longint bridge_snoops;
  longint bridge_requests;
  longint bridge_writebacks;
  longint snoop_txn_deviations;  // bridge snoops with a nonzero req_txn
  int snoops_by_line[line_addr_t];  // bridge snoops
  longint messages_in;

  // DAT ingress occupancy, per cycle
  longint dat_offered;  // a beat offered to the bridge
  longint dat_no_credit;  // a beat pending, no DAT credit from the bridge
  longint dat_held;  // a beat pending and a credit held, not offered by the testbench
  longint dat_empty;  // no beat pending
  longint dat_starved;  // no beat pending while the bridge had a DAT credit free
  longint req_pending;  // requester-cycles with a request queued and no credit from the bridge

  static tb_fabric sockets[$];

  function new(int socket, tb_ref_model ref_model);
    this.socket = socket;
    this.ref_model = ref_model;
    for (int a = 0; a < REQUESTERS; a++) agent[a] = new(socket, a, this, ref_model);
    home = new(socket, this, ref_model);
    ref_model.homes[socket] = home;
    sockets.push_back(this);
    reset();
  endfunction

  // Everything the models know about one line, printed before a hang is reported.
  static function void dump_line(line_addr_t line);
    foreach (sockets[s]) begin
      tb_fabric fabric;
      fabric = sockets[s];
      foreach (fabric.home.waiting[k])
        if (fabric.home.waiting[k].req.addr == line)
          $display("  home %0d: %s from node %0d waiting since %0d", s, fabric.home.waiting[k].req.op.name(),
                   fabric.home.waiting[k].req.src, fabric.home.waiting[k].arrived);
      foreach (fabric.home.ctx[tag])
        if (fabric.home.ctx[tag].req.addr == line)
          $display("  home %0d: tag %0d %s from node %0d in %s since %0d, snoop answered %0d", s, tag,
                   fabric.home.ctx[tag].req.op.name(), fabric.home.ctx[tag].req.src, fabric.home.ctx[tag].phase.name(),
                   fabric.home.ctx[tag].started, fabric.home.ctx[tag].answered);
      foreach (fabric.combine[key])
        if (fabric.combine[key].snp.addr == line)
          $display("  socket %0d: snoop key %0d %s open, %0d answers missing, bridge answered %0d", s, key,
                   fabric.combine[key].snp.op.name(), fabric.combine[key].pending, fabric.combine[key].bridge_answered);
      for (int a = 0; a < REQUESTERS; a++) begin
        if (fabric.agent[a].state_of(line) != ST_I)
          $display("  agent %0d/%0d holds %s", s, a, tb_state_name(fabric.agent[a].state_of(line)));
        foreach (fabric.agent[a].miss[txn])
          if (fabric.agent[a].miss[txn].line == line)
            $display("  agent %0d/%0d: %s tag %0d open since %0d, beats %b", s, a, fabric.agent[a].miss[txn].op.name(), txn,
                     fabric.agent[a].miss[txn].issued, fabric.agent[a].miss[txn].beats);
        if (fabric.agent[a].wb.exists(line))
          $display("  agent %0d/%0d: writeback since %0d, WbGo %0d, taken %0d", s, a, fabric.agent[a].wb[line].issued,
                   fabric.agent[a].wb[line].go, fabric.agent[a].wb[line].taken);
      end
    end
  endfunction

  function void reset();
    for (int a = 0; a < REQUESTERS; a++) begin
      agent[a].reset();
      req_queue[a].delete();
      req_credit[a] = 0;
    end
    home.reset();
    snp_queue.delete();
    rsp_queue.delete();
    dat_queue.delete();
    rsp_answers.delete();
    dat_answers.delete();
    dat_from_answers = 0;
    snp_credit = 0;
    rsp_credit = 0;
    dat_credit = 0;
    combine.delete();
    snoop_held.delete();
    foreach (stalled[k]) stalled[k] = 0;
    egress_limit[CLASS_REQ] = tb_cfg::credits_req;
    egress_limit[CLASS_WB]  = tb_cfg::credits_wb;
    egress_limit[CLASS_SNP] = tb_cfg::credits_snp;
    egress_limit[CLASS_RSP] = tb_cfg::credits_rsp;
    egress_limit[CLASS_DAT] = tb_cfg::credits_dat;
    for (int c = 0; c < CLASSES; c++) begin
      if (egress_grant[c] > 0) egress_limit[c] = egress_grant[c];
      egress_due[c].delete();
      egress_owed[c] = egress_limit[c];
      egress_held[c] = 0;
      egress_hold[c] = 0;
    end
    req_in_valid = 0;
    snp_in_valid = 0;
    rsp_in_valid = 0;
    dat_in_valid = 0;
    credit_out = '0;
  endfunction

  // FROM THE AGENTS
  // Lines homed here go to the home agent, every other line to the bridge,
  // which answers unmapped ones with ErrComp.
  function void ca_request(int id, fab_req_t req);
    socket_t home_socket;
    if (tb_decode(req.addr, home_socket) && int'(home_socket) == socket) home.receive_req(req, 0);
    else req_queue[id].push_back(req);
  endfunction

  function void ca_response(fab_rsp_t rsp);
    if (rsp.dst == NODE_BRIDGE) rsp_answers.push_back(rsp);
    else if (rsp.dst == home.node) home.receive_rsp(rsp);
    else tb_error($sformatf("socket %0d: response to node %0d", socket, rsp.dst));
  endfunction

  function void ca_data(fab_dat_t dat);
    if (dat.dst == NODE_BRIDGE) dat_answers.push_back(dat);
    else if (dat.dst == home.node) home.receive_dat(dat);
    else tb_error($sformatf("socket %0d: data to node %0d", socket, dat.dst));
  endfunction

  // FROM THE HOME AGENT
  function void home_data(fab_dat_t dat);
    if (dat.dst == NODE_BRIDGE) dat_queue.push_back(dat);
    else agent[int'(dat.dst)].receive_dat(dat);
  endfunction

  function void home_response(fab_rsp_t rsp);
    if (rsp.dst == NODE_BRIDGE) rsp_queue.push_back(rsp);
    else agent[int'(rsp.dst)].receive_rsp(rsp);
  endfunction

  // Every caching agent but the requester, and the bridge unless the bridge
  // asked without a self-snoop.
  function void home_snoop(fab_snp_t snp);
    tb_combine_t entry;
    int key;
    key = int'(snp.home_tag);
    if (combine.exists(key)) tb_error($sformatf("socket %0d: home snoop tag %0d reused", socket, key));
    entry = '{default: '0};
    entry.snp = snp;
    for (int a = 0; a < REQUESTERS; a++) begin
      if (snp.req_node == node_t'(a)) continue;
      agent[a].push_snoop(snp, key);
      entry.pending++;
    end
    if (snp.req_node != NODE_BRIDGE || snp.self_snoop) begin
      snp_queue.push_back(snp);
      entry.pending++;
    end
    combine[key] = entry;
  endfunction

  function void bridge_snoop(fab_snp_t snp);
    tb_combine_t entry;
    int key;
    tb_trace(snp.addr, $sformatf("bridge %0d snoops %s tag %h", socket, snp.op.name(), snp.home_tag));
    use_egress(CLASS_SNP, "snoop");
    key = 256 + int'(snp.home_tag);
    bridge_snoops++;
    if (snoops_by_line.exists(snp.addr)) snoops_by_line[snp.addr]++;
    else snoops_by_line[snp.addr] = 1;
    if (combine.exists(key)) tb_error($sformatf("socket %0d: bridge snoop tag %h reused while open", socket, snp.home_tag));
    if (snp.req_node != NODE_BRIDGE || snp.home_node != NODE_BRIDGE || snp.self_snoop)
      tb_error($sformatf("socket %0d: bridge snoop with req_node %0d home_node %0d self_snoop %0d", socket, snp.req_node,
                         snp.home_node, snp.self_snoop));

    // Counted apart and failed at the end of the test, so that this one
    // deviation does not use up the error limit and hide the others.
    if (snp.req_txn != 0) begin
      if (snoop_txn_deviations == 0)
        $display("[%0d] socket %0d: bridge snoop of line %h carries req_txn %h (home_tag %h), expected zero", tb_cfg::now,
                 socket, snp.addr, snp.req_txn, snp.home_tag);
      snoop_txn_deviations++;
    end
    entry = '{default: '0};
    entry.to_bridge = 1;
    entry.snp = snp;
    for (int a = 0; a < REQUESTERS; a++) begin
      agent[a].push_snoop(snp, key);
      entry.pending++;
    end
    combine[key] = entry;
  endfunction

  function void snoop_answer(int key, bit with_data, line_data_t value, bit keep, bit poison);
    if (!combine.exists(key)) begin
      tb_error($sformatf("socket %0d: snoop answer for closed key %0d", socket, key));
      return;
    end
    if (with_data) begin
      combine[key].data_count++;
      combine[key].data = value;
      if (combine[key].data_count > 1)
        tb_error($sformatf("socket %0d: two dirty copies answered the snoop of line %h", socket, combine[key].snp.addr));
    end
    combine[key].keep |= keep;
    combine[key].poison |= poison;
    combine[key].pending--;
    if (combine[key].pending == 0) finish_snoop(key);
  endfunction

  function void finish_snoop(int key);
    tb_combine_t entry;
    fab_rsp_t rsp;
    fab_dat_t dat;
    entry = combine[key];
    tb_trace(entry.snp.addr, $sformatf("socket %0d snoop key %0d combined: %0d data keep %0d", socket, key,
                                       entry.data_count, entry.keep));
    combine.delete(key);
    if (!entry.to_bridge) begin
      home.snoop_result(key, entry.data_count != 0, entry.data, entry.keep, entry.poison);
      return;
    end
    if (entry.data_count != 0) begin
      dat = '0;
      dat.op = FDAT_SNP_DATA;
      dat.dst = NODE_BRIDGE;
      dat.src = home.node;
      dat.tag = entry.snp.home_tag;
      dat.state = entry.keep ? SNPST_S : SNPST_I;
      dat.addr = entry.snp.addr;
      for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
        dat.beat = beat[0];
        dat.data = entry.data[beat*BEAT_W+:BEAT_W];
        dat_answers.push_back(dat);
      end
    end else begin
      rsp = '0;
      rsp.op = entry.keep ? FRSP_SNP_S : FRSP_SNP_I;
      rsp.dst = NODE_BRIDGE;
      rsp.src = home.node;
      rsp.tag = entry.snp.home_tag;
      rsp.addr = entry.snp.addr;
      rsp_answers.push_back(rsp);
    end
  endfunction

  // BRIDGE EGRESS
  function void use_egress(tb_class_e cls, string what);
    egress_held[cls]--;
    if (egress_held[cls] < 0) begin
      tb_error($sformatf("socket %0d: bridge sent %s without a %s credit", socket, what, cls.name()));
      egress_held[cls] = 0;
    end
    if (cls == CLASS_REQ || cls == CLASS_WB) return;

    // A credit owed in cycle t pulses at the bridge in cycle t + 1.
    if (egress_return[cls] > 1) egress_due[cls].push_back(tb_cfg::now + egress_return[cls] - 1);
    else egress_owed[cls]++;
  endfunction

  function void return_egress_credit(bit wb);
    egress_owed[wb ? CLASS_WB : CLASS_REQ]++;
  endfunction

  function void bridge_req(fab_req_t req);
    bridge_requests++;
    tb_trace(req.addr, $sformatf("bridge %0d requests %s txn %h", socket, req.op.name(), req.txn));
    if (req.src != NODE_BRIDGE) tb_error($sformatf("socket %0d: bridge request with src %0d", socket, req.src));
    if (req.op == FREQ_WB) begin
      bridge_writebacks++;
      use_egress(CLASS_WB, "WbReq");
      if (req.self_snoop) tb_error($sformatf("socket %0d: bridge WbReq with self_snoop", socket));
    end else begin
      use_egress(CLASS_REQ, req.op.name());
      if (!req.self_snoop || req.op == FREQ_UPGRADE)
        tb_error($sformatf("socket %0d: bridge %s of line %h without self_snoop", socket, req.op.name(), req.addr));
    end
    home.receive_req(req, 1);
  endfunction

  function void bridge_rsp(fab_rsp_t rsp);
    int key;
    tb_trace(rsp.addr, $sformatf("bridge %0d sends %s to node %0d tag %h", socket, rsp.op.name(), rsp.dst, rsp.tag));
    use_egress(CLASS_RSP, rsp.op.name());
    case (rsp.op)
      FRSP_SNP_I, FRSP_SNP_S, FRSP_SNP_POISON: begin
        key = int'(rsp.tag);
        if (!combine.exists(key) || combine[key].to_bridge || combine[key].bridge_answered) begin
          tb_error($sformatf("socket %0d: bridge snoop answer with tag %0d matches no snoop", socket, key));
          return;
        end
        if (rsp.addr != combine[key].snp.addr)
          tb_error($sformatf("socket %0d: bridge snoop answer for line %h, snoop was %h", socket, rsp.addr, combine[key].snp.addr));
        combine[key].bridge_answered = 1;
        snoop_answer(key, 0, '0, rsp.op == FRSP_SNP_S, rsp.op == FRSP_SNP_POISON);
      end
      FRSP_COMP_ACK: begin
        if (rsp.dst != home.node) tb_error($sformatf("socket %0d: bridge CompAck to node %0d", socket, rsp.dst));
        else home.receive_rsp(rsp);
      end
      FRSP_WB_GO, FRSP_ERR_COMP, FRSP_COMP: begin
        if (rsp.dst >= REQUESTERS) tb_error($sformatf("socket %0d: bridge %s to node %0d", socket, rsp.op.name(), rsp.dst));
        else agent[int'(rsp.dst)].receive_rsp(rsp);
      end
      default: tb_error($sformatf("socket %0d: bridge response op %0d", socket, rsp.op));
    endcase
  endfunction

  function void bridge_dat(fab_dat_t dat);
    int key;
    tb_trace(dat.addr, $sformatf("bridge %0d sends %s beat %0d to node %0d tag %h data %h", socket, dat.op.name(), dat.beat,
                                 dat.dst, dat.tag, dat.data[63:0]));
    use_egress(CLASS_DAT, dat.op.name());
    case (dat.op)
      FDAT_SNP_DATA: begin
        key = int'(dat.tag);
        if (!combine.exists(key) || combine[key].to_bridge || combine[key].bridge_answered) begin
          tb_error($sformatf("socket %0d: bridge snoop data with tag %0d matches no snoop", socket, key));
          return;
        end
        if (combine[key].bridge_beats[dat.beat]) tb_error($sformatf("socket %0d: snoop data beat twice", socket));
        combine[key].bridge_beats[dat.beat] = 1'b1;
        combine[key].data[dat.beat*BEAT_W+:BEAT_W] = dat.data;
        if (combine[key].bridge_beats == 2'b11) begin
          combine[key].bridge_answered = 1;
          snoop_answer(key, 1, combine[key].data, dat.state == SNPST_S, dat.poison);
        end
      end
      FDAT_DATA: begin
        if (dat.dst >= REQUESTERS) tb_error($sformatf("socket %0d: bridge Data to node %0d", socket, dat.dst));
        else agent[int'(dat.dst)].receive_dat(dat);
      end
      FDAT_WB_DATA, FDAT_WB_CANCEL: begin
        if (dat.dst != home.node) tb_error($sformatf("socket %0d: bridge writeback data to node %0d", socket, dat.dst));
        else home.receive_dat(dat);
      end
      default: ;
    endcase
  endfunction

  // INGRESS CREDITS FROM THE BRIDGE
  function void take_credits(logic [REQUESTERS-1:0] req, logic snp, logic rsp, logic dat);
    for (int a = 0; a < REQUESTERS; a++) if (req[a]) req_credit[a]++;
    snp_credit += snp;
    rsp_credit += rsp;
    dat_credit += dat;
    for (int a = 0; a < REQUESTERS; a++)
      if (req_credit[a] > REQ_QUEUE_DEPTH) tb_error($sformatf("socket %0d: requester %0d got more than %0d credits", socket, a, REQ_QUEUE_DEPTH));
    if (snp_credit > XSNP_ENTRIES) tb_error($sformatf("socket %0d: more than %0d SNP credits", socket, XSNP_ENTRIES));
    if (rsp_credit > 16) tb_error($sformatf("socket %0d: more than 16 RSP credits", socket));
    if (dat_credit > 16) tb_error($sformatf("socket %0d: more than 16 DAT credits", socket));
  endfunction

  // CYCLE
  // Bridge outputs of this cycle are handled first, then the agents run, then
  // the next inputs of the bridge are chosen.
  function bit stall(int channel);
    if (stall_pm == 0 || stalled[channel] >= stall_max || !tb_rng::chance(stall_pm)) begin
      stalled[channel] = 0;
      return 0;
    end
    stalled[channel]++;
    return 1;
  endfunction

  function int bridge_snoops_of(line_addr_t line);
    return snoops_by_line.exists(line) ? snoops_by_line[line] : 0;
  endfunction

  function int next_snoop_of(line_addr_t line);
    foreach (snp_queue[k]) if (snp_queue[k].addr == line) return k;
    return -1;
  endfunction

  // First snoop for the bridge whose line is not held, -1 if none. A
  // self-snoop needs no credit, so it passes a foreign snoop that waits for one.
  function int next_snoop();
    foreach (snp_queue[k])
      if (!snoop_held.exists(snp_queue[k].addr) && (snp_queue[k].self_snoop || snp_credit > 0)) return k;
    return -1;
  endfunction

  // HELD ANSWERS
  // A test that holds answers or credits breaks fair backpressure, and the
  // completion bound monitor leaves out the requests open meanwhile.
  function bit holding();
    if (snoop_held.size() != 0) return 1;
    for (int c = 0; c < CLASSES; c++) if (egress_hold[c]) return 1;
    for (int a = 0; a < REQUESTERS; a++) if (agent[a].hold_acks || agent[a].hold_snoops) return 1;
    return 0;
  endfunction

  function bit queued();
    if (snp_queue.size() != 0 || rsp_backlog() != 0 || dat_backlog() != 0) return 1;
    for (int a = 0; a < REQUESTERS; a++) if (agent[a].snoops.size() != 0 || agent[a].acks.size() != 0) return 1;
    return 0;
  endfunction

  // The answers that a hold kept back reach the bridge as a burst once it
  // ends, so the hold lasts for the monitor until every queue toward the
  // bridge has drained.
  static function void update_hold();
    bit held;
    bit busy;
    held = 0;
    busy = 0;
    foreach (sockets[s]) begin
      if (sockets[s].holding()) held = 1;
      if (sockets[s].queued()) busy = 1;
    end
    tb_cfg::bound_hold = held || (tb_cfg::bound_hold && busy);
    if (tb_cfg::bound_hold) tb_cfg::holds_seen++;
  endfunction

  // ORDER TOWARD THE BRIDGE
  // The agents' answers go ahead of home-agent traffic, so the bridge is
  // offered them within the fairness bound even behind a burst of grants. The
  // two queues carry lines of different homes (remote lines for the bridge as
  // home, local lines for its proxy requests), so no line's order changes.
  // The beats of one line are not split by the other queue.
  function int rsp_backlog();
    return rsp_queue.size() + rsp_answers.size();
  endfunction

  function int dat_backlog();
    return dat_queue.size() + dat_answers.size();
  endfunction

  function fab_dat_t next_dat();
    fab_dat_t dat;
    bit from_answers;
    if (dat_from_answers) from_answers = dat_answers.size() != 0;
    else if (dat_queue.size() != 0 && dat_queue[0].beat != 1'b0) from_answers = 0;
    else from_answers = dat_answers.size() != 0;
    dat = from_answers ? dat_answers.pop_front() : dat_queue.pop_front();
    dat_from_answers = from_answers && dat.beat == 1'b0 && dat.op != FDAT_WB_CANCEL;
    return dat;
  endfunction

  function void tick();
    int a;
    int k_snp;
    for (int k = 0; k < REQUESTERS; k++) agent[k].tick();
    home.tick();

    req_in_valid = 0;
    for (int k = 0; k < REQUESTERS; k++) if (req_queue[k].size() != 0 && req_credit[k] == 0) req_pending++;
    if (!stall(CLASS_REQ)) for (int k = 0; k < REQUESTERS; k++) begin
      a = (req_pointer + k) % REQUESTERS;
      if (req_queue[a].size() != 0 && req_credit[a] > 0) begin
        req_in_valid = 1;
        req_in = req_queue[a].pop_front();
        req_credit[a]--;
        req_pointer = (a + 1) % REQUESTERS;
        break;
      end
    end

    snp_in_valid = 0;
    k_snp = next_snoop();
    if (k_snp >= 0 && !stall(CLASS_SNP)) begin
      snp_in_valid = 1;
      snp_in = snp_queue[k_snp];
      snp_queue.delete(k_snp);
      if (!snp_in.self_snoop) snp_credit--;
    end

    rsp_in_valid = 0;
    if (rsp_backlog() != 0 && rsp_credit > 0 && !stall(CLASS_RSP)) begin
      rsp_in_valid = 1;
      rsp_in = rsp_answers.size() != 0 ? rsp_answers.pop_front() : rsp_queue.pop_front();
      rsp_credit--;
    end

    dat_in_valid = 0;
    if (dat_backlog() == 0) begin
      dat_empty++;
      if (dat_credit > 0) dat_starved++;
    end
    else if (dat_credit == 0) dat_no_credit++;
    else if (stall(CLASS_DAT)) dat_held++;
    else begin
      dat_in_valid = 1;
      dat_in = next_dat();
      dat_credit--;
      dat_offered++;
    end

    for (int c = 0; c < CLASSES; c++) begin
      while (egress_due[c].size() != 0 && egress_due[c][0] <= tb_cfg::now) begin
        void'(egress_due[c].pop_front());
        egress_owed[c]++;
      end
      credit_out[c] = egress_owed[c] > 0 && !egress_hold[c] && !stall(CLASSES + c);
      if (credit_out[c]) begin
        egress_owed[c]--;
        egress_held[c]++;
      end
    end
    messages_in += req_in_valid + snp_in_valid + rsp_in_valid + dat_in_valid;
  endfunction

  function bit idle();
    if (!home.idle() || combine.size() != 0) return 0;
    if (snp_queue.size() != 0 || rsp_backlog() != 0 || dat_backlog() != 0) return 0;
    for (int a = 0; a < REQUESTERS; a++) if (!agent[a].idle() || req_queue[a].size() != 0) return 0;
    return 1;
  endfunction

  // Every credit of every class must be back where it started.
  function void check_credits();
    for (int a = 0; a < REQUESTERS; a++)
      if (req_credit[a] != REQ_QUEUE_DEPTH)
        tb_error($sformatf("socket %0d: requester %0d holds %0d REQ credits at the end, expected %0d", socket, a, req_credit[a], REQ_QUEUE_DEPTH));
    if (snp_credit != XSNP_ENTRIES) tb_error($sformatf("socket %0d: %0d SNP credits at the end, expected %0d", socket, snp_credit, XSNP_ENTRIES));
    if (rsp_credit != 16) tb_error($sformatf("socket %0d: %0d RSP credits at the end, expected 16", socket, rsp_credit));
    if (dat_credit != 16) tb_error($sformatf("socket %0d: %0d DAT credits at the end, expected 16", socket, dat_credit));
    for (int c = 0; c < CLASSES; c++) begin
      tb_class_e cls;
      cls = tb_class_e'(c);
      if (egress_held[c] + egress_owed[c] + egress_due[c].size() != egress_limit[c])
        tb_error($sformatf("socket %0d: egress %s credits not all back (%0d held, %0d owed, %0d returning, %0d granted)",
                           socket, cls.name(), egress_held[c], egress_owed[c], egress_due[c].size(), egress_limit[c]));
    end
  endfunction
endclass
