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
