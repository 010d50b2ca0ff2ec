typedef logic [LINE_DATA_W-1:0] line_data_t;

// RANDOM NUMBERS
// xorshift64 with a fixed seed, so a run repeats exactly on any simulator
class tb_rng;
  static longint unsigned state = 64'h9E37_79B9_7F4A_7C15;

  static function void seed(longint unsigned value);
    state = value * 64'h2545_F491_4F6C_DD1D + 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 1;
  endfunction

  static function int unsigned next();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state[47:16];
  endfunction

  static function int unsigned below(int unsigned bound);
    if (bound == 0) return 0;
    return next() % bound;
  endfunction

  static function bit chance(int unsigned per_mille);
    return below(1000) < per_mille;
  endfunction
endclass

// SETTINGS AND GLOBAL STATE
typedef struct {
  int socket;  // bridge whose requests are affected
  int home;  // socket across the failed link
  bit far_end;  // the error was raised at the other end
} tb_link_event_t;

class tb_cfg;
  static longint now = 0;
  static int errors = 0;
  static int max_errors = 5;
  static int verbose = 0;
  static line_addr_t trace_line = '1;  // events of this line are printed

  static int home_latency = 40;
  static int snoop_delay_max = 3;  // caching agent snoop answer
  static int ack_delay_min = 0;  // CompAck after a grant
  static int ack_delay_max = 3;
  static int wb_delay_max = 3;  // WbData after WbGo
  static int drain_limit = 200000;  // hang watchdog of a test phase
  static bit errors_allowed = 0;  // error completions on mapped lines
  static bit poison_allowed = 0;

  // egress credits the fabric grants the bridge
  static int credits_req = 8;
  static int credits_wb = 4;
  static int credits_snp = 8;
  static int credits_rsp = 16;
  static int credits_dat = 16;

  static addr_range_t map[ADDR_RANGES];

  // completion bound of the run
  static int fair = 32;  // B of the testbench agents and fabric
  static int resends = 0;  // R, REPLAY_LIMIT in runs with bit errors
  static longint request_bound = 0;
  static longint drain_bound = 0;  // Tdrain with no request ahead on the line (D = 0)
  static longint drain_step = 0;  // Tstep, added for each request ahead
  static longint detect_bound = 0;
  static bit bound_hold = 0;  // an agent or the fabric holds its answers beyond B this cycle
  static longint holds_seen = 0;  // cycles with such a hold
  static tb_link_event_t link_events[$];  // fatal link errors, in order
endclass

function automatic void tb_error(string text);
  tb_cfg::errors++;
  $display("[%0d] TB ERROR: %s", tb_cfg::now, text);
  if (tb_cfg::errors >= tb_cfg::max_errors) $fatal(1, "too many testbench errors");
endfunction

function automatic void tb_note(string text);
  if (tb_cfg::verbose != 0) $display("[%0d] %s", tb_cfg::now, text);
endfunction

function automatic void tb_trace(line_addr_t line, string text);
  if (line == tb_cfg::trace_line) $display("[%0d] line %h: %s", tb_cfg::now, line, text);
endfunction

// ADDRESS MAP
// The testbench decodes the map on its own, from the values it programs.
function automatic bit tb_decode(line_addr_t line, output socket_t home);
  logic [RANGE_ADDR_W-1:0] block;
  block = line[LINE_W-1-:RANGE_ADDR_W];
  home  = '0;
  for (int r = 0; r < ADDR_RANGES; r++) begin
    if (tb_cfg::map[r].valid && tb_cfg::map[r].base <= block && block <= tb_cfg::map[r].limit) begin
      home = tb_cfg::map[r].home;
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

function automatic line_addr_t tb_line_in_block(int block, int offset);
  line_addr_t line;
  line = line_addr_t'(block) << (RANGE_GRAIN_W - LINE_OFFSET_W);
  return line + line_addr_t'(offset);
endfunction

// LINE DATA
function automatic line_data_t tb_initial_data(line_addr_t line);
  line_data_t data;
  longint unsigned word;
  for (int k = 0; k < LINE_DATA_W / 64; k++) begin
    word = (longint'(line) << 3 | k) * 64'h9E37_79B9_7F4A_7C15;
    data[k*64+:64] = word ^ (word >> 29);
  end
  return data;
endfunction

function automatic line_data_t tb_random_data();
  line_data_t data;
  for (int k = 0; k < LINE_DATA_W / 32; k++) data[k*32+:32] = tb_rng::next();
  return data;
endfunction

function automatic string tb_state_name(moesi_e state);
  case (state)
    ST_I: return "I";
    ST_S: return "S";
    ST_E: return "E";
    ST_O: return "O";
    ST_M: return "M";
    default: return "?";
  endcase
endfunction

// COMPLETION BOUND
// Interface specification, section Completion bound. The traffic terms come
// from the lines that the agents have used so far, so the bound only grows
// during a run. P is that of the testbench PHY (sleep entry 32, exit 256).
localparam int TbPowerAllowance = 128 + 32 + 256 + 8;

function automatic longint tb_ceil_div(longint numerator, longint denominator);
  return (numerator + denominator - 1) / denominator;
endfunction

typedef struct {
  int sockets;
  int latency;  // L
  int fair;  // B
  int home_time;  // A
  int resends;  // R
  int line_requesters;  // N_R
  int home_requests;  // N_H
  int home_reads;  // M_H
  int exported;  // X_H
  bit set_full;  // E
} tb_bound_in_t;

typedef struct {
  longint hop;
  longint snoop;
  longint local_txn;
  longint self_snoop;
  longint inbound;
  longint outbound;
  longint alloc;
  longint request;
  longint drain;
  longint drain_step;
  longint detect;
} tb_bound_t;

function automatic longint tb_max(longint a, longint b);
  return a > b ? a : b;
endfunction

function automatic tb_bound_t tb_bound_terms(tb_bound_in_t in);
  tb_bound_t t;
  longint slot, req_credits, snp_credits, in_entries, queued, entry, pack_wait, issuers;
  longint foreign, ack_entry, pin_release, pin_wait, evict, evict_wait, park;
  longint rsp_send, dat_send, first, port_wait;
  slot = in.sockets == 2 ? 1 : 2;
  req_credits = in.sockets == 2 ? 64 : 21;
  snp_credits = in.sockets == 2 ? 32 : 10;
  in_entries = req_credits * (in.sockets - 1);
  pack_wait = 16;

  // link message and remote snoop
  queued = REPLAY_DEPTH + tb_ceil_div(req_credits + snp_credits + LINK_RSP_CREDITS, 3);
  t.hop = in.latency + 8 + slot * queued + in.resends * (2 * REPLAY_DEPTH + slot * REPLAY_DEPTH + 2 * in.latency + 16);
  entry = 3 * in.fair + 9;
  issuers = (in.exported < in_entries ? in.exported : in_entries) + (in.home_reads < XSNP_ENTRIES ? in.home_reads : XSNP_ENTRIES) +
      (in.set_full ? EVICT_ENTRIES : 0);
  t.snoop = tb_ceil_div(issuers, snp_credits) * (2 * t.hop + entry);
  if (in.sockets > 2) t.snoop += TbPowerAllowance;

  // home socket
  foreign = t.snoop + 10;
  t.local_txn = in.home_time + tb_ceil_div(in.home_reads, XSNP_ENTRIES) * foreign + 2 * in.fair;
  ack_entry = 2 * t.hop + 3 * in.fair + 10;
  pin_release = tb_max(in.home_time + 2 * ack_entry,
                   in.fair + in.home_requests * t.local_txn + in.home_time + 2 * t.hop + 2 * in.fair + 10);
  pin_wait = in.set_full ? tb_ceil_div(in_entries, FILTER_WAYS) * pin_release : 0;
  evict = in.set_full ? pack_wait + t.snoop + 3 * in.fair + in.home_requests * t.local_txn + in.home_time + 2 : 0;
  evict_wait = tb_ceil_div(in_entries, EVICT_ENTRIES) * evict;
  t.self_snoop = 6 + pin_wait + evict_wait + (in.set_full ? pack_wait + t.snoop : 0) + t.snoop + in.fair;
  park = tb_max(tb_max(ack_entry, foreign), evict);
  t.inbound = park + in.fair + in.home_requests * t.local_txn + in.home_time + t.self_snoop + ack_entry + 2 * slot +
      2 * in.fair;

  // requesting socket
  t.outbound = (tb_max(tb_ceil_div(in.exported < OUT_ENTRIES ? in.exported : OUT_ENTRIES, req_credits), 1) - 1) *
      (t.inbound + 2 * t.hop) + 2 * t.hop + (in.sockets - 1) * t.inbound + 2 * in.fair;
  t.alloc = tb_ceil_div(2 * REQUESTERS, OUT_ENTRIES / in.line_requesters) * t.outbound;
  t.request = TbPowerAllowance + t.alloc + in.line_requesters * t.outbound;

  // lost link
  // Every response and data source of the fabric port counts as busy
  // (G_R = 4, G_D = 3), because the agents' traffic goes on during a drain.
  // In quad a request still queued at the port waits for the entries of the
  // other links, so it adds Talloc.
  rsp_send = 4 * (in.fair + 3);
  dat_send = 3 * (in.fair + 3);
  first = tb_max((2 * OUT_ENTRIES + 3) * dat_send + in.fair + 8, (OUT_ENTRIES + 2) * rsp_send);
  port_wait = in.sockets == 2 ? 2 * REQUESTERS * (rsp_send + in.fair + 74) : t.alloc;
  t.drain = first + port_wait + (OUT_ENTRIES + 2) * rsp_send;
  t.drain_step = OUT_ENTRIES * rsp_send + 66;
  t.detect = 9 * (112 + slot * REPLAY_DEPTH + 2 * in.latency + 16);
  return t;
endfunction

// TRAFFIC TERMS
// Every line an agent asks for is noted here, before its request leaves.
class tb_footprint;
  static bit used[line_addr_t][int];  // by holder id
  static int requesters[line_addr_t][int];  // distinct agents by socket
  static int local_lines[int];  // lines of each home used by its own agents
  static int exported[int];  // lines of each home used by other sockets
  static int set_lines[int][int];  // exported lines of each home by filter set
  static bit local_seen[line_addr_t];
  static bit exported_seen[line_addr_t];
  static int max_out = 4;  // largest request count an agent may have open
  static tb_bound_in_t in = '{sockets: 2, latency: 12, fair: 16, home_time: 40, resends: 0, line_requesters: 1,
                              home_requests: 0, home_reads: 0, exported: 0, set_full: 0};
  static tb_bound_t terms;

  static function void update();
    terms = tb_bound_terms(in);
    tb_cfg::request_bound = terms.request;
    tb_cfg::drain_bound = terms.drain;
    tb_cfg::drain_step = terms.drain_step;
    tb_cfg::detect_bound = terms.detect;
  endfunction

  static function void start(int sockets, int latency, int resends);
    in.sockets = sockets;
    in.latency = latency;
    in.fair = tb_cfg::fair;
    in.resends = resends;
    update();
  endfunction

  static function void note(line_addr_t line, int who, int agent_max_out);
    socket_t home;
    int socket;
    int home_socket;
    int count;
    bit changed;
    if (!tb_decode(line, home)) return;
    if (used.exists(line) && used[line].exists(who)) return;
    home_socket = int'(home);
    socket = who / REQUESTERS;
    used[line][who] = 1;
    count = requesters.exists(line) && requesters[line].exists(socket) ? requesters[line][socket] + 1 : 1;
    requesters[line][socket] = count;
    changed = 0;
    if (agent_max_out > max_out) max_out = agent_max_out;
    if (socket == home_socket) begin
      if (count > in.home_requests) begin
        in.home_requests = count;
        changed = 1;
      end
      if (!local_seen.exists(line)) begin
        local_seen[line] = 1;
        local_lines[home_socket] = local_lines.exists(home_socket) ? local_lines[home_socket] + 1 : 1;
      end
    end else begin
      if (count > in.line_requesters) begin
        in.line_requesters = count;
        changed = 1;
      end
      if (!exported_seen.exists(line)) begin
        int set;
        exported_seen[line] = 1;
        exported[home_socket] = exported.exists(home_socket) ? exported[home_socket] + 1 : 1;
        set = int'(line % FILTER_SETS);
        set_lines[home_socket][set] = set_lines.exists(home_socket) && set_lines[home_socket].exists(set) ?
            set_lines[home_socket][set] + 1 : 1;
        if (exported[home_socket] > in.exported) begin
          in.exported = exported[home_socket];
          changed = 1;
        end
        if (set_lines[home_socket][set] > FILTER_WAYS && !in.set_full) begin
          in.set_full = 1;
          changed = 1;
        end
      end
    end
    foreach (local_lines[h]) begin
      count = local_lines[h] < REQUESTERS * max_out ? local_lines[h] : REQUESTERS * max_out;
      if (count > in.home_reads) begin
        in.home_reads = count;
        changed = 1;
      end
    end
    if (changed) update();
  endfunction

  static function string text();
    return $sformatf("N_R %0d, N_H %0d, M_H %0d, X_H %0d, E %0d, L %0d, B %0d, R %0d", in.line_requesters, in.home_requests,
                     in.home_reads, in.exported, in.set_full, in.latency, in.fair, in.resends);
  endfunction
endclass

// Requests at s for lines of the peer drain at once, those at the peer once
// its own replays run out.
function automatic void tb_link_fatal(int s, int peer, string why);
  tb_link_event_t event_near;
  tb_link_event_t event_far;
  $display("[%0d] socket %0d: fatal link error toward socket %0d, %s", tb_cfg::now, s, peer, why);
  event_near = '{socket: s, home: peer, far_end: 0};
  event_far = '{socket: peer, home: s, far_end: 1};
  tb_cfg::link_events.push_back(event_near);
  tb_cfg::link_events.push_back(event_far);
endfunction
