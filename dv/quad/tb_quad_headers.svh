// LINK HEADER LOG
// While header_log_on is set, every header and data flit that a bridge hands
// to its PHY is kept with its cycle, so that tests can read tags and timing.
typedef struct {
  longint cycle;
  int from;
  int to;
  bit data;  // data flit, tag in data_tag
  flit_hdr_t header;
  data_tag_t data_tag;
} quad_flit_note_t;

quad_flit_note_t header_log[$];
bit header_log_on = 0;
longint fall_cycle[SOCKETS][LINKS] = '{default: -1};  // set when a test drops the link

function automatic void log_flit(int from, int to, logic [FLIT_W-1:0] flit);
  flit_trailer_t trailer;
  quad_flit_note_t note;
  trailer = flit[FLIT_W-1:FLIT_PAYLOAD_W];
  note.cycle = tb_cfg::now;
  note.from = from;
  note.to = to;
  note.header = '0;
  note.data_tag = '0;
  if (trailer.kind == FLIT_DATA) begin
    note.data = 1;
    note.data_tag = trailer.kind_field;
    header_log.push_back(note);
  end else if (trailer.kind == FLIT_CONTROL) begin
    note.data = 0;
    for (int h = 0; h < HDRS_PER_FLIT; h++) begin
      note.header = flit[h*HDR_W+:HDR_W];
      if (note.header.valid) header_log.push_back(note);
    end
  end
endfunction

for (genvar s = 0; s < SOCKETS; s++) begin : g_header_log
  for (genvar l = 0; l < LINKS; l++) begin : g_link
    logic [FLIT_W-1:0] assembled;
    int beat = 0;

    // A beat may still leave in the cycle in which the fall is seen.
    always @(posedge clk) begin
      if (fall_cycle[s][l] >= 0 && tb_cfg::now > fall_cycle[s][l] + 2 && tx_valid[s][l] === 1'b1)
        tb_error($sformatf("socket %0d: beat sent on link %0d, %0d cycles after it fell", s, l, tb_cfg::now - fall_cycle[s][l]));
      if (bridge_rst_n[s] !== 1'b1 || tx_valid[s][l] !== 1'b1) begin
        beat = 0;
      end else begin
        assembled[beat*LANE_W+:LANE_W] = tx_data[s][l*LANE_W+:LANE_W];
        beat = (beat + 1) % BEATS;
        if (beat == 0 && header_log_on) log_flit(s, peer_of(s, l), assembled);
      end
    end
  end
end

// First header on from -> to with this VC and line at or after a cycle, -1 if none.
function automatic int find_header(int from, int to, vc_e vc, line_addr_t line, longint after);
  foreach (header_log[k])
    if (!header_log[k].data && header_log[k].from == from && header_log[k].to == to && header_log[k].cycle >= after &&
        header_log[k].header.vc == vc && header_log[k].header.addr == line)
      return k;
  return -1;
endfunction

// First response on from -> to addressed to this tag at or after a cycle, -1 if none.
function automatic int find_response_to(int from, int to, tag_t tag, longint after);
  foreach (header_log[k])
    if (!header_log[k].data && header_log[k].from == from && header_log[k].to == to && header_log[k].cycle >= after &&
        header_log[k].header.vc == VC_RSP && header_log[k].header.dst_tag == tag)
      return k;
  return -1;
endfunction

// First data flit on from -> to at or after a cycle, -1 if none.
function automatic int find_data(int from, int to, longint after);
  foreach (header_log[k])
    if (header_log[k].data && header_log[k].from == from && header_log[k].to == to && header_log[k].cycle >= after)
      return k;
  return -1;
endfunction

// FABRIC SNOOP ANSWERS
// The bridge's answer to a home-agent snoop of watch_line at socket watch_socket.
line_addr_t watch_line = '1;
int watch_socket = 0;
longint watch_cycle = -1;  // cycle of the answer, -1 while none
int watch_answers = 0;
string watch_kind;

always @(negedge clk) begin
  fab_rsp_t rsp;
  fab_dat_t dat;
  if (rst_n) begin
    rsp = fab_rsp_t'(rsp_out[watch_socket]);
    dat = fab_dat_t'(dat_out[watch_socket]);
    if (rsp_out_valid[watch_socket] === 1'b1 && rsp.addr == watch_line &&
        rsp.op inside {FRSP_SNP_I, FRSP_SNP_S, FRSP_SNP_POISON}) begin
      if (watch_answers == 0) begin
        watch_cycle = tb_cfg::now;
        watch_kind = rsp.op.name();
      end
      watch_answers++;
    end
    if (dat_out_valid[watch_socket] === 1'b1 && dat.addr == watch_line && dat.op == FDAT_SNP_DATA && dat.beat == 1'b0) begin
      if (watch_answers == 0) begin
        watch_cycle = tb_cfg::now;
        watch_kind = dat.poison ? "poisoned SnpData" : "SnpData";
      end
      watch_answers++;
    end
  end
end

function automatic void watch_answer(int s, line_addr_t line);
  watch_socket = s;
  watch_line = line;
  watch_cycle = -1;
  watch_answers = 0;
  watch_kind = "";
endfunction
