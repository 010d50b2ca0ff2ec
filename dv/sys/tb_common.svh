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
  static int request_bound = 3500680;  // Treq of the default duo build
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
// Treq of the interface specification, section Completion bound, computed from
// its terms with A = 40, B = 16, BI_PACK_TIMEOUT = 16 and ROTATE_QUANTUM = 1.
// Bit errors add REPLAY_LIMIT resends to the link term h.
function automatic longint tb_ceil_div(longint numerator, longint denominator);
  return (numerator + denominator - 1) / denominator;
endfunction

function automatic longint tb_request_bound(int sockets, int latency, bit bit_errors, int line_requesters,
                                            int home_requests);
  longint home_time, fair, pack_wait, quantum, replay_limit;
  longint link_req, link_snp, queued, hop, snoop_entry, t_snp, t_loc, t_ack, t_rel, w_pin, t_self, t_hold, t_ev;
  longint w_home, t_out, t_arb;
  home_time = 40;
  fair = 16;
  pack_wait = 16;
  quantum = 1;
  replay_limit = 8;
  link_req = sockets == 2 ? 64 : 21;
  link_snp = sockets == 2 ? 32 : 10;
  queued = 64 + tb_ceil_div(link_req + link_snp + LINK_RSP_CREDITS, 3);
  hop = latency + 8 + queued + (sockets > 2 ? 1 : 0);
  if (bit_errors) hop += replay_limit * (128 + 64 + 2 * latency + 16);
  snoop_entry = 3 * fair + 9;
  t_snp = 4 * hop + 2 * snoop_entry;
  t_loc = home_time + t_snp + 2 * fair;
  t_ack = 2 * hop + 2 * fair + 8;
  t_rel = 2 * hop + 3 * fair + t_ack + 10;
  if (fair + home_requests * t_loc + home_time + 2 * hop + 2 * fair + 10 > t_rel)
    t_rel = fair + home_requests * t_loc + home_time + 2 * hop + 2 * fair + 10;
  w_pin = tb_ceil_div(80, 16) * t_rel;
  t_self = 6 + w_pin + (pack_wait + t_snp) + t_snp + fair;
  t_hold = 3 + fair + home_requests * t_loc + home_time + t_self + 2 + hop + 5 + 2 * fair + hop + t_ack + 3 + fair;
  t_ev = pack_wait + t_snp + 3 * fair + home_requests * t_loc + home_time + 2;
  w_home = (sockets - 2) * t_hold + t_ev;
  t_out = 2 * w_home + 2 * t_hold + 2 * hop + 4;
  t_arb = tb_ceil_div((line_requesters - 1) * quantum + 1, OUT_ENTRIES / line_requesters) * t_out;
  return t_arb + line_requesters * t_out;
endfunction
