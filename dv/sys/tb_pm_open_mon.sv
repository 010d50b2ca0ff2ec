// Link power entry at one bridge link while work of that bridge still waits on the link.
module tb_pm_open_mon
  import sfx_pkg::*;
  import tb_sys_pkg::*;
#(
    parameter string NAME = "socket 0 link 0",
    parameter int SOCKET = 0,
    parameter int PEER = 1,
    parameter int BEATS = 1  // PHY beats per flit
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    ignore,         // isolated, the link is held down
    input logic                    link_up,
    input logic                    tx_valid,
    input logic [FLIT_W/BEATS-1:0] tx_data,
    input logic                    rx_valid,
    input logic [FLIT_W/BEATS-1:0] rx_data,
    input logic [             1:0] pm_req,
    input logic                    pm_ack,
    input logic                    req_in_valid,
    input logic [   FAB_REQ_W-1:0] req_in,
    input logic                    rsp_out_valid,
    input logic [   FAB_RSP_W-1:0] rsp_out,
    input logic                    dat_in_valid,
    input logic [   FAB_DAT_W-1:0] dat_in
);
  localparam int LANE_W = FLIT_W / BEATS;
  localparam int Shown = 3;

  // An outbound request is open from its acceptance at the fabric port until
  // its last message has left on the link (CompAck of a read) or its answer
  // has been accepted from the link (completion of a writeback), or until
  // the bridge ends it on the fabric with an error.
  typedef struct {
    line_addr_t line;
    bit writeback;
    bit has_data;  // the agent sent its WbData
    int tag;  // outbound entry of its LREQ_WB, -1 before
    longint since;
  } open_req_t;

  bit judged;  // violations fail the test
  longint cycle;
  bit up;
  bit dead;

  int tx_beat;
  int rx_beat;
  logic [FLIT_W-1:0] tx_flit;
  logic [FLIT_W-1:0] rx_flit;
  bit rx_discard;
  bit entered;
  int tx_next_seq;
  int rx_expected;

  open_req_t requests[int];  // by requester node and txn
  longint snoops[int];  // own snoops awaiting an answer, by src_tag, cycle sent
  line_addr_t snoop_line[int];
  longint pulls[int];  // own LRSP_WB_PULL awaiting data or a cancel, by src_tag
  line_addr_t peer_reads[int];  // peer's reads by their src_tag, for the CompAck table
  int compacks[line_addr_t];  // grants sent to the peer, awaiting its LRSP_COMP_ACK
  longint compack_since[line_addr_t];

  bit req_open;  // LCTL_PM_REQ sent, handshake not yet over
  bit ack_due;  // LCTL_PM_REQ received, not yet answered
  longint judged_flits;
  longint violations;
  longint snoops_sent;
  int shown;

  function automatic void clear();
    up = 0;
    dead = 0;
    tx_beat = 0;
    rx_beat = 0;
    rx_discard = 0;
    entered = 0;
    tx_next_seq = 0;
    rx_expected = 0;
    requests.delete();
    snoops.delete();
    snoop_line.delete();
    pulls.delete();
    peer_reads.delete();
    compacks.delete();
    compack_since.delete();
    req_open = 0;
    ack_due = 0;
  endfunction

  initial begin
    string test;
    int value;
    if (!$value$plusargs("test=%s", test)) test = "";
    judged = test.substr(0, 6) == "pm_open";
    if ($value$plusargs("pm_open=%d", value)) judged = value != 0;
    cycle = 0;
    judged_flits = 0;
    violations = 0;
    snoops_sent = 0;
    shown = 0;
    clear();
  end

  // WORK WAITING ON THE LINK
  function automatic string open_text();
    string text;
    int count;
    longint oldest;
    string first;
    text = "";
    count = 0;
    oldest = -1;
    first = "";
    foreach (requests[key])
      if (oldest < 0 || requests[key].since < oldest) begin
        oldest = requests[key].since;
        first = requests[key].writeback ? "writeback" : "read";
        first = $sformatf("%s of line %h from node %0d txn %h, open for %0d cycles", first, requests[key].line,
                          key / 256, key % 256, cycle - requests[key].since);
      end
    if (requests.size() != 0) text = $sformatf("%0d outbound requests (oldest: %s)", requests.size(), first);
    foreach (snoops[tag]) begin
      if (text != "") text = {text, ", "};
      text = {text, $sformatf("snoop %h of line %h sent %0d cycles ago", tag, snoop_line[tag], cycle - snoops[tag])};
    end
    foreach (pulls[tag]) begin
      if (text != "") text = {text, ", "};
      text = {text, $sformatf("pull %h sent %0d cycles ago", tag, cycle - pulls[tag])};
    end
    foreach (compacks[line])
      if (compacks[line] != 0) begin
        if (text != "") text = {text, ", "};
        text = {text, $sformatf("%0d grants of line %h awaiting LRSP_COMP_ACK for %0d cycles", compacks[line], line,
                                cycle - compack_since[line])};
      end
    return text;
  endfunction

  function automatic void judge(string what);
    string text;
    judged_flits++;
    text = open_text();
    if (text == "") return;
    violations++;
    if (judged) begin
      tb_error($sformatf("%s: %s sent while work waits on the link: %s", NAME, what, text));
    end else if (shown < Shown) begin
      shown++;
      $display("[%0d] %s, not judged in this test: %s sent while work waits on the link: %s", tb_cfg::now, NAME, what,
               text);
    end
  endfunction

  function automatic void close_read(line_addr_t line);
    int pick;
    pick = -1;
    foreach (requests[key])
      if (!requests[key].writeback && requests[key].line == line &&
          (pick < 0 || requests[key].since < requests[pick].since))
        pick = key;
    if (pick >= 0) requests.delete(pick);
  endfunction

  // Writebacks of one line are active one at a time, so the LREQ_WB belongs
  // to the one whose data has come and that has no LREQ_WB yet.
  function automatic void bind_writeback(line_addr_t line, int tag);
    foreach (requests[key])
      if (requests[key].writeback && requests[key].has_data && requests[key].tag < 0 && requests[key].line == line) begin
        requests[key].tag = tag;
        return;
      end
  endfunction

  function automatic void close_writeback(int tag);
    foreach (requests[key])
      if (requests[key].writeback && requests[key].tag == tag) begin
        requests.delete(key);
        return;
      end
  endfunction

  // FLITS SENT
  function automatic void sent(logic [FLIT_W-1:0] flit);
    flit_trailer_t trailer;
    flit_hdr_t header;
    data_tag_t data_tag;
    logic [FLIT_PAYLOAD_W-1:0] payload;
    int ctl;
    trailer = flit[FLIT_W-1:FLIT_PAYLOAD_W];
    payload = flit[FLIT_PAYLOAD_W-1:0];
    case (trailer.kind)
      FLIT_CONTROL, FLIT_DATA: begin
        if (int'(trailer.seq) != tx_next_seq) return;
        tx_next_seq = (tx_next_seq + 1) % 128;
        if (trailer.kind == FLIT_DATA) begin
          data_tag = trailer.kind_field;
          if (data_tag.tag.space == TAG_OUT && data_tag.beat && peer_reads.exists(int'(data_tag.tag))) begin
            line_addr_t line;
            line = peer_reads[int'(data_tag.tag)];
            if (!compacks.exists(line) || compacks[line] == 0) compack_since[line] = cycle;
            compacks[line] = compacks.exists(line) ? compacks[line] + 1 : 1;
            peer_reads.delete(int'(data_tag.tag));
          end
          return;
        end
        for (int h = 0; h < HDRS_PER_FLIT; h++) begin
          header = payload[h*HDR_W+:HDR_W];
          if (!header.valid) continue;
          if (header.vc == VC_REQ && header.op == LREQ_WB) bind_writeback(header.addr, int'(header.src_tag));
          if (header.vc == VC_SNP) begin
            snoops_sent++;
            snoops[int'(header.src_tag)] = cycle;
            snoop_line[int'(header.src_tag)] = header.addr;
          end
          if (header.vc == VC_RSP && header.op == LRSP_COMP_ACK) close_read(header.addr);
          if (header.vc == VC_RSP && header.op == LRSP_WB_PULL) pulls[int'(header.src_tag)] = cycle;
        end
      end
      FLIT_LINK: begin
        ctl = int'(trailer.kind_field[2:0]);
        case (ctl)
          LCTL_PM_REQ: begin
            if (!req_open) judge($sformatf("LCTL_PM_REQ(%0d)", payload[1:0]));
            req_open = 1;
          end
          LCTL_PM_ACK: begin
            if (ack_due) judge($sformatf("LCTL_PM_ACK(%0d)", payload[1:0]));
            ack_due = 0;
          end
          LCTL_PM_NAK: ack_due = 0;
          LCTL_PM_WAKE: req_open = 0;
          default: ;
        endcase
      end
      default: ;
    endcase
  endfunction

  // FLITS ACCEPTED
  function automatic void received(logic [FLIT_W-1:0] flit);
    flit_trailer_t trailer;
    flit_hdr_t header;
    data_tag_t data_tag;
    logic [FLIT_PAYLOAD_W-1:0] payload;
    int tag;
    trailer = flit[FLIT_W-1:FLIT_PAYLOAD_W];
    payload = flit[FLIT_PAYLOAD_W-1:0];
    if (trailer.crc !== tb_crc16({flit[FLIT_PAYLOAD_W+31:FLIT_PAYLOAD_W], payload})) return;
    case (trailer.kind)
      FLIT_CONTROL, FLIT_DATA: begin
        if (int'(trailer.seq) != rx_expected) return;
        rx_expected = (rx_expected + 1) % 128;
        if (trailer.kind == FLIT_DATA) begin
          data_tag = trailer.kind_field;
          tag = int'(data_tag.tag);
          if (data_tag.tag.space == TAG_OUT || !data_tag.beat) return;
          if (data_tag.meta == DMETA_WB_DATA) pulls.delete(tag);
          else if (snoops.exists(tag)) snoops.delete(tag);
          else if (data_tag.meta == DMETA_POISON) pulls.delete(tag);
          return;
        end
        for (int h = 0; h < HDRS_PER_FLIT; h++) begin
          header = payload[h*HDR_W+:HDR_W];
          if (!header.valid) continue;
          tag = int'(header.dst_tag);
          if (header.vc == VC_REQ && header.op != LREQ_WB) peer_reads[int'(header.src_tag)] = header.addr;
          if (header.vc != VC_RSP) continue;
          case (header.op)
            LRSP_SNP_I, LRSP_SNP_S, LRSP_SNP_POISON: snoops.delete(tag);
            LRSP_WB_COMP, LRSP_ERR_COMP: close_writeback(tag);
            LRSP_WB_CANCEL: pulls.delete(tag);
            LRSP_COMP_ACK:
            if (compacks.exists(header.addr) && compacks[header.addr] > 0) begin
              compacks[header.addr]--;
              compack_since[header.addr] = cycle;
            end
            default: ;
          endcase
        end
      end
      FLIT_LINK:
      case (int'(trailer.kind_field[2:0]))
        LCTL_PM_REQ: begin
          ack_due = 1;
          req_open = 0;
        end
        LCTL_PM_ACK, LCTL_PM_NAK: req_open = 0;
        default: ;
      endcase
      default: ;
    endcase
  endfunction

  // FABRIC SIDE
  function automatic void fabric();
    fab_req_t req;
    fab_rsp_t rsp;
    fab_dat_t dat;
    socket_t home;
    open_req_t entry;
    int key;
    if (req_in_valid === 1'b1) begin
      req = fab_req_t'(req_in);
      if (int'(req.src) < REQUESTERS && tb_decode(req.addr, home) && int'(home) == PEER) begin
        entry = '{line: req.addr, writeback: req.op == FREQ_WB, has_data: 0, tag: -1, since: cycle};
        requests[int'(req.src) * 256 + int'(req.txn)] = entry;
      end
    end
    if (rsp_out_valid === 1'b1) begin
      rsp = fab_rsp_t'(rsp_out);
      key = int'(rsp.dst) * 256 + int'(rsp.tag);
      if (rsp.op == FRSP_ERR_COMP && requests.exists(key)) requests.delete(key);
    end
    if (dat_in_valid === 1'b1) begin
      dat = fab_dat_t'(dat_in);
      key = int'(dat.src) * 256 + int'(dat.tag);
      if (dat.op == FDAT_WB_CANCEL && requests.exists(key) && requests[key].writeback) requests.delete(key);
      if (dat.op == FDAT_WB_DATA && requests.exists(key) && requests[key].writeback) requests[key].has_data = 1;
    end
  endfunction

  always @(posedge clk) begin
    bit entry_now;
    if (rst_n !== 1'b1) begin
      clear();
    end else begin
      cycle++;
      fabric();
      if (up && (link_up !== 1'b1 || ignore === 1'b1)) dead = 1;
      if (link_up === 1'b1 && ignore !== 1'b1 && !dead) begin
        up = 1;
        if (tx_valid === 1'b1) begin
          tx_flit[tx_beat*LANE_W+:LANE_W] = tx_data;
          tx_beat = (tx_beat + 1) % BEATS;
          if (tx_beat == 0) sent(tx_flit);
        end else begin
          tx_beat = 0;
        end

        // beats in flight at an entry are dropped up to the first gap
        entry_now = pm_ack === 1'b1 && pm_req != PM_ACTIVE;
        if (entry_now && !entered) begin
          rx_discard = 1;
          req_open = 0;
          ack_due = 0;
        end
        entered = entry_now;
        if (rx_valid !== 1'b1) begin
          rx_beat = 0;
          rx_discard = 0;
        end else if (!rx_discard) begin
          rx_flit[rx_beat*LANE_W+:LANE_W] = rx_data;
          rx_beat = (rx_beat + 1) % BEATS;
          if (rx_beat == 0) received(rx_flit);
        end
      end
    end
  end

  final
    $display("pm_open, %s: %0d handshake flits judged, %0d sent while work waited on the link%s", NAME, judged_flits,
             violations, judged ? "" : " (not judged)");
endmodule
