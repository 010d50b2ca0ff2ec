package tb_port_rules_pkg;
  import sfx_pkg::*;
  import tb_sys_pkg::*;

  typedef enum int {
    RULE_HOME_TAG,
    RULE_FABRIC_FIELDS,
    RULE_LINK_HEADERS,
    RULE_SNP_STATE,
    RULE_LINK_TAGS,
    RULE_LINK_FIELDS,
    RULE_REPLAY_REQ,
    RULE_REPLAY_CAUSE,
    RULE_TX_LINK_DOWN,
    RULE_PM_CREDITS,
    RULE_PM_WITHDRAW,
    RULE_PM_HOLD,
    RULE_PM_RESEND,
    RULES
  } tb_rule_e;

  function automatic string rule_name(int rule);
    case (rule)
      RULE_HOME_TAG: return "home_tag";
      RULE_FABRIC_FIELDS: return "fabric_fields";
      RULE_LINK_HEADERS: return "link_headers";
      RULE_SNP_STATE: return "snp_state";
      RULE_LINK_TAGS: return "link_tags";
      RULE_LINK_FIELDS: return "link_fields";
      RULE_REPLAY_REQ: return "replay_req";
      RULE_REPLAY_CAUSE: return "replay_cause";
      RULE_TX_LINK_DOWN: return "tx_link_down";
      RULE_PM_CREDITS: return "pm_credits";
      RULE_PM_WITHDRAW: return "pm_withdraw";
      RULE_PM_HOLD: return "pm_hold";
      RULE_PM_RESEND: return "pm_resend";
      default: return "?";
    endcase
  endfunction

  // RULE SWITCHES
  // A rule is judged in every test once the RTL keeps it, and before that
  // only in its directed tests. +rule_NAME=1 or +rule_NAME=0 overrides both.
  function automatic bit rule_everywhere(int rule);
    return rule inside {RULE_FABRIC_FIELDS, RULE_LINK_FIELDS, RULE_LINK_HEADERS, RULE_LINK_TAGS, RULE_HOME_TAG,
                        RULE_SNP_STATE, RULE_REPLAY_REQ, RULE_REPLAY_CAUSE, RULE_TX_LINK_DOWN};
  endfunction

  function automatic bit rule_directed(int rule, string test);
    case (test)
      "ports_home_tag": return rule == RULE_HOME_TAG;
      "ports_err_comp": return rule == RULE_LINK_HEADERS;
      "ports_snoop_shared": return rule == RULE_SNP_STATE;
      "ports_replay_wrap": return rule == RULE_REPLAY_REQ;
      "ports_link_fall_entry": return rule == RULE_TX_LINK_DOWN;
      "ports_entry_credits": return rule == RULE_PM_CREDITS;
      "ports_withdraw_nak": return rule == RULE_PM_WITHDRAW;
      "ports_replay_entry": return rule == RULE_REPLAY_CAUSE;
      "ports_pm_race": return rule inside {RULE_PM_HOLD, RULE_PM_RESEND};
      default: return 0;
    endcase
  endfunction

  class tb_port_rules;
    static bit ready = 0;
    static bit on[RULES];
    static longint fired[RULES];
    static int shown[RULES];

    static function void setup();
      string test;
      int value;
      if (ready) return;
      ready = 1;
      if (!$value$plusargs("test=%s", test)) test = "";
      for (int r = 0; r < RULES; r++) begin
        on[r] = rule_everywhere(r) || rule_directed(r, test);
        if ($value$plusargs({"rule_", rule_name(r), "=%d"}, value)) on[r] = value != 0;
        fired[r] = 0;
        shown[r] = 0;
      end
    endfunction

    // A rule that is not judged in this test still reports its first few
    // violations, so a run shows which rules the RTL breaks.
    static function void violation(int rule, string where, string text);
      setup();
      fired[rule]++;
      if (on[rule]) begin
        tb_error($sformatf("port rule %s, %s: %s", rule_name(rule), where, text));
      end else if (shown[rule] < 3) begin
        shown[rule]++;
        $display("[%0d] port rule %s, not judged in this test, %s: %s", tb_cfg::now, rule_name(rule), where, text);
      end
    endfunction

    static function string summary();
      string text;
      text = "";
      for (int r = 0; r < RULES; r++)
        text = {text, $sformatf(" %s %0d%s", rule_name(r), fired[r], on[r] ? "" : " (not judged)")};
      return text;
    endfunction
  endclass
endpackage

// FABRIC EGRESS RULES
module tb_fabric_rules
  import sfx_pkg::*;
  import tb_sys_pkg::*;
  import tb_port_rules_pkg::*;
#(
    parameter string NAME = "socket 0"
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 rsp_out_valid,
    input logic [FAB_RSP_W-1:0] rsp_out,
    input logic                 dat_out_valid,
    input logic [FAB_DAT_W-1:0] dat_out
);
  longint dat_ops[4];  // beats sent by fab_dat_op_e

  initial begin
    tb_port_rules::setup();
    for (int k = 0; k < 4; k++) dat_ops[k] = 0;
  end

  always @(posedge clk) begin
    fab_dat_t dat;
    fab_rsp_t rsp;
    if (rst_n === 1'b1 && dat_out_valid === 1'b1) begin
      dat = fab_dat_t'(dat_out);
      dat_ops[dat.op]++;
      if (dat.op != FDAT_DATA && dat.home_tag != 0)
        tb_port_rules::violation(RULE_HOME_TAG, NAME, $sformatf("%s beat %0d of line %h to node %0d tag %h carries home_tag %h, expected zero",
                                 fab_dat_op_e'(dat.op), dat.beat, dat.addr, dat.dst, dat.tag, dat.home_tag));
      if (dat.src != NODE_BRIDGE)
        tb_port_rules::violation(RULE_FABRIC_FIELDS, NAME, $sformatf("%s of line %h from node %0d", fab_dat_op_e'(dat.op),
                                 dat.addr, dat.src));
      if ((dat.op == FDAT_WB_DATA || dat.op == FDAT_WB_CANCEL) && dat.state != 0)
        tb_port_rules::violation(RULE_FABRIC_FIELDS, NAME, $sformatf("%s of line %h with state %0d, expected zero",
                                 fab_dat_op_e'(dat.op), dat.addr, dat.state));
      if (dat.op == FDAT_SNP_DATA && dat.state > SNPST_S)
        tb_port_rules::violation(RULE_FABRIC_FIELDS, NAME, $sformatf("FDAT_SNP_DATA of line %h with state %0d", dat.addr,
                                 dat.state));
      if (dat.op == FDAT_WB_CANCEL && dat.beat != 0)
        tb_port_rules::violation(RULE_FABRIC_FIELDS, NAME, $sformatf("FDAT_WB_CANCEL of line %h on beat 1", dat.addr));
    end
    if (rst_n === 1'b1 && rsp_out_valid === 1'b1) begin
      rsp = fab_rsp_t'(rsp_out);
      if (rsp.src != NODE_BRIDGE || rsp.op == FRSP_COMP || rsp.op > FRSP_SNP_POISON)
        tb_port_rules::violation(RULE_FABRIC_FIELDS, NAME, $sformatf("response op %0d of line %h from node %0d", rsp.op,
                                 rsp.addr, rsp.src));
    end
  end
endmodule

// LINK RULES AT ONE END
// Flits sent by the bridge are taken at phy_tx_*, flits it receives at the
// PHY's output. Every event of a cycle is judged on the transmit side first,
// because a flit sent in a cycle cannot depend on what arrives in it.
module tb_link_rules
  import sfx_pkg::*;
  import tb_sys_pkg::*;
  import tb_port_rules_pkg::*;
#(
    parameter string NAME = "socket 0 link 0",
    parameter int SOCKET = 0,
    parameter int PEER = 1,
    parameter int BEATS = 1,  // PHY beats per flit
    parameter int REQ_CREDITS = 64,
    parameter int SNP_CREDITS = 32
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    ignore,    // isolated, the link is held down
    input logic                    link_up,
    input logic                    tx_valid,
    input logic [FLIT_W/BEATS-1:0] tx_data,
    input logic                    rx_valid,
    input logic [FLIT_W/BEATS-1:0] rx_data,
    input logic [             1:0] pm_req,
    input logic                    pm_ack
);
  localparam int LANE_W = FLIT_W / BEATS;
  localparam int ReplayTimeout = 2 * REPLAY_DEPTH;
  localparam int HandshakeResend = 128;
  // A resend may wait for the flit in its slot and, during a withdrawal, for
  // a whole replay, which goes first.
  localparam int ResendSlack = 8 * BEATS;
  localparam int ReplaySlack = REPLAY_DEPTH * BEATS;
  // A time-out request may already be on its way when the awaited flit
  // arrives at the port.
  localparam int ReplaySettle = 16;
  localparam int Initial[VCS] = '{REQ_CREDITS, SNP_CREDITS, LINK_RSP_CREDITS, LINK_DAT_CREDITS};

  longint cycle;
  bit up;  // link seen up since reset and never down since
  bit dead;  // the link fell or was held down, nothing more to judge until reset

  // framing
  int tx_beat;
  int rx_beat;
  logic [FLIT_W-1:0] tx_flit;
  logic [FLIT_W-1:0] rx_flit;
  bit rx_discard;  // beats from a power-state entry up to the first gap
  bit entered;  // pm_ack reports standby or sleep

  // sequence numbers and credits
  int tx_next_seq;  // next new sequence number
  int tx_oldest;  // oldest unacknowledged sequence number
  longint tx_first;  // first-time sequenced flits
  int rx_expected;
  longint accepted[VCS];  // messages accepted in order, by VC
  longint returned[VCS];  // credits returned in first-time flits, by VC

  // contexts of the peer that wait for an answer from this end
  localparam int OpenRequest = 0;  // by the request's src_tag
  localparam int OpenPull = 1;  // by the LRSP_WB_PULL's src_tag
  localparam int OpenSnoop = 2;  // by the snoop's src_tag
  int open_contexts[int];  // count by kind and tag

  // replay requests
  bit awaiting;  // a drop is not yet made good
  bit entitled;  // the first drop still owes its request
  longint last_drop;
  longint last_entry;
  longint made_good;  // cycle the awaited flit arrived
  longint replay_requests;
  longint drops;

  // power handshake
  bit req_open;  // LCTL_PM_REQ sent, neither answered nor withdrawn
  logic [1:0] req_target;
  longint req_last;
  bit withdrawing;
  longint wake_last;
  bit peer_withdrew;  // LCTL_PM_WAKE received, no LCTL_PM_REQ since
  longint ctl_sent[8];
  longint ctl_received[8];
  longint nak_active_sent;

  function automatic void clear_handshake();
    req_open = 0;
    withdrawing = 0;
    peer_withdrew = 0;
  endfunction

  function automatic void clear();
    up = 0;
    dead = 0;
    tx_beat = 0;
    rx_beat = 0;
    rx_discard = 0;
    entered = 0;
    tx_next_seq = 0;
    tx_oldest = 0;
    tx_first = 0;
    rx_expected = 0;
    awaiting = 0;
    entitled = 0;
    for (int v = 0; v < VCS; v++) begin
      accepted[v] = 0;
      returned[v] = 0;
    end
    last_drop = -1;
    last_entry = -1;
    made_good = -1000;
    open_contexts.delete();
    clear_handshake();
  endfunction

  initial begin
    tb_port_rules::setup();
    cycle = 0;
    replay_requests = 0;
    drops = 0;
    nak_active_sent = 0;
    for (int k = 0; k < 8; k++) begin
      ctl_sent[k] = 0;
      ctl_received[k] = 0;
    end
    clear();
  end

  function automatic void violation(int rule, string text);
    tb_port_rules::violation(rule, NAME, text);
  endfunction

  function automatic string ctl_text(int ctl, logic [FLIT_PAYLOAD_W-1:0] payload);
    return $sformatf("%s(%0d)", link_ctl_e'(ctl), payload[6:0]);
  endfunction

  // Entry conditions that the sending end can be judged on from the wire.
  function automatic void check_entry_conditions(string what);
    longint owed;
    for (int v = 0; v < VCS; v++) begin
      owed = Initial[v] + accepted[v] - returned[v];
      if (owed != 0)
        violation(RULE_PM_CREDITS, $sformatf("%s sent while %0d credits of VC %0d are not returned to the peer (%0d accepted, %0d returned)",
                                             what, owed, v, accepted[v], returned[v]));
    end
    if (tx_oldest != tx_next_seq)
      violation(RULE_PM_CREDITS, $sformatf("%s sent with sequence numbers %0d to %0d unacknowledged", what, tx_oldest,
                                           (tx_next_seq + 127) % 128));
  endfunction

  // An answer names a context that the peer opened on this link and that is
  // still waiting. The last answer to it closes it.
  function automatic int open_count(int kind, tag_t tag);
    int key;
    key = kind * 256 + int'(tag);
    return open_contexts.exists(key) ? open_contexts[key] : 0;
  endfunction

  function automatic void open_context(int kind, tag_t tag);
    open_contexts[kind*256+int'(tag)] = open_count(kind, tag) + 1;
  endfunction

  function automatic void close_if_open(int kind, tag_t tag);
    if (open_count(kind, tag) > 0) open_contexts[kind*256+int'(tag)]--;
  endfunction

  function automatic void answer(int kind, tag_t tag, bit last, string what);
    if (open_count(kind, tag) == 0)
      violation(RULE_LINK_TAGS, $sformatf("%s names %h, which has nothing open toward this end", what, tag));
    else if (last) close_if_open(kind, tag);
  endfunction

  function automatic void check_header(flit_hdr_t header, int slot);
    tag_t src;
    tag_t dst;
    string what;
    bit src_ok;
    bit dst_ok;
    bit poison;
    src = header.src_tag;
    dst = header.dst_tag;
    what = $sformatf("header %0d (VC %0d op %0d line %h src_tag %h dst_tag %h poison %0d state %0d)", slot, header.vc,
                     header.op, header.addr, header.src_tag, header.dst_tag, header.poison, header.state);
    if (header.reserved != 0) violation(RULE_LINK_HEADERS, {what, " has reserved bits set"});
    src_ok = 1;
    dst_ok = 1;
    poison = 0;
    case (header.vc)
      VC_REQ: begin
        if (header.op > LREQ_WB) violation(RULE_LINK_HEADERS, {what, " has no REQ opcode"});
        src_ok = src.space == TAG_OUT;
        dst_ok = dst == 0;
      end
      VC_SNP: begin
        if (header.op > LSNP_INV) violation(RULE_LINK_HEADERS, {what, " has no SNP opcode"});
        src_ok = src.space == TAG_IN || (src.space == TAG_SNP && src.index < XSNP_ENTRIES) ||
            (src.space == TAG_EVICT && src.index < EVICT_ENTRIES);
        dst_ok = dst == 0;
      end
      VC_RSP:
      case (header.op)
        LRSP_COMP_ACK: begin
          src_ok = src.space == TAG_OUT;
          dst_ok = dst == 0;
        end
        LRSP_SNP_I, LRSP_SNP_S: begin
          src_ok = src.space == TAG_SNP && src.index < RSNP_ENTRIES;
          dst_ok = dst.space != TAG_OUT;
        end
        LRSP_SNP_POISON: begin
          src_ok = (src.space == TAG_SNP && src.index < RSNP_ENTRIES) || src == 0;
          dst_ok = dst.space != TAG_OUT;
          poison = 1;
        end
        LRSP_WB_PULL, LRSP_WB_COMP: begin
          src_ok = src.space == TAG_IN;
          dst_ok = dst.space == TAG_OUT;
        end
        LRSP_WB_CANCEL: begin
          src_ok = src.space == TAG_OUT;
          dst_ok = dst.space == TAG_IN;
        end
        LRSP_ERR_COMP: begin
          src_ok = src == 0;
          dst_ok = dst.space == TAG_OUT;
          poison = 1;
        end
        default: violation(RULE_LINK_HEADERS, {what, " has no RSP opcode"});
      endcase
      default: violation(RULE_LINK_HEADERS, {what, " names VC_DAT"});
    endcase
    if (!src_ok) violation(RULE_LINK_HEADERS, {what, ": src_tag outside the opcode table"});
    if (!dst_ok) violation(RULE_LINK_HEADERS, {what, ": dst_tag outside the opcode table"});
    if (header.poison != poison) violation(RULE_LINK_HEADERS, $sformatf("%s: poison must be %0d", what, poison));
    if (header.vc == VC_RSP)
      case (header.op)
        LRSP_SNP_I, LRSP_SNP_S, LRSP_SNP_POISON: answer(OpenSnoop, dst, 1, {what, ", a snoop answer,"});
        LRSP_WB_PULL: answer(OpenRequest, dst, 0, {what, ", a pull,"});
        LRSP_WB_COMP, LRSP_ERR_COMP: answer(OpenRequest, dst, 1, {what, ", a completion,"});
        LRSP_WB_CANCEL: answer(OpenPull, dst, 1, {what, ", a cancel,"});
        default: ;
      endcase
    if (header.vc == VC_RSP && header.op == LRSP_SNP_I && header.state != SNPST_I)
      violation(RULE_SNP_STATE, {what, ": LRSP_SNP_I must carry SNPST_I"});
    else if (header.vc == VC_RSP && header.op == LRSP_SNP_S && header.state != SNPST_S)
      violation(RULE_SNP_STATE, {what, ": LRSP_SNP_S must carry SNPST_S"});
    else if (!(header.vc == VC_RSP && header.op inside {LRSP_SNP_I, LRSP_SNP_S}) && header.state != 0)
      violation(RULE_LINK_HEADERS, {what, ": state must be zero"});
  endfunction

  // TRANSMIT
  function automatic void sent(logic [FLIT_W-1:0] flit);
    flit_trailer_t trailer;
    flit_hdr_t header;
    logic [FLIT_PAYLOAD_W-1:0] payload;
    int ctl;
    bit first;
    trailer = flit[FLIT_W-1:FLIT_PAYLOAD_W];
    payload = flit[FLIT_PAYLOAD_W-1:0];
    ctl = int'(trailer.kind_field[2:0]);
    case (trailer.kind)
      FLIT_CONTROL, FLIT_DATA: begin
        first = int'(trailer.seq) == tx_next_seq;
        if (req_open)
          violation(RULE_PM_HOLD, $sformatf("sequenced flit seq %0d sent while LCTL_PM_REQ(%0d) is neither answered nor withdrawn",
                                            trailer.seq, req_target));
        if (first) begin
          tx_next_seq = (tx_next_seq + 1) % 128;
          tx_first++;
          returned[trailer.credit_vc] += trailer.credit_count;
          if (trailer.kind == FLIT_DATA) begin
            data_tag_t data_tag;
            data_tag = trailer.kind_field;
            if (data_tag.tag.space == TAG_OUT)
              answer(OpenRequest, data_tag.tag, data_tag.beat,
                     $sformatf("read data flit beat %0d to %h", data_tag.beat, data_tag.tag));
            else if (data_tag.meta == DMETA_WB_DATA)
              answer(OpenPull, data_tag.tag, data_tag.beat, $sformatf("writeback data flit beat %0d to %h", data_tag.beat,
                                                                        data_tag.tag));
            else if (data_tag.meta == DMETA_POISON && data_tag.beat && open_count(OpenSnoop, data_tag.tag) == 0)
              close_if_open(OpenPull, data_tag.tag);
            else if (data_tag.beat) close_if_open(OpenSnoop, data_tag.tag);
          end
          if (trailer.kind == FLIT_CONTROL) begin
            if (trailer.kind_field != 0) violation(RULE_LINK_FIELDS, "control flit with a nonzero kind field");
            if (payload[255:252] != 0) violation(RULE_LINK_FIELDS, "control flit with payload bits 255:252 set");
            for (int h = 0; h < HDRS_PER_FLIT; h++) begin
              header = payload[h*HDR_W+:HDR_W];
              if (header.valid) check_header(header, h);
              else if (header != 0) violation(RULE_LINK_FIELDS, $sformatf("empty header slot %0d not all zero", h));
            end
          end
        end
      end
      FLIT_IDLE: begin
        if (payload != 0 || trailer.kind_field != 0 || trailer.credit_count != 0 || trailer.credit_vc != 0 ||
            trailer.seq != 0)
          violation(RULE_LINK_FIELDS, "idle flit with a nonzero field");
      end
      default: begin
        ctl_sent[ctl]++;
        if (trailer.kind_field[KIND_FIELD_W-1:3] != 0 || ctl > LCTL_PM_WAKE || trailer.credit_count != 0 ||
            trailer.credit_vc != 0 || trailer.seq != 0)
          violation(RULE_LINK_FIELDS, $sformatf("link flit %0d with a nonzero field or no link_ctl_e", ctl));
        if (ctl == LCTL_REPLAY_REQ) begin
          replay_requests++;
          if (payload[FLIT_PAYLOAD_W-1:SEQ_W] != 0 || int'(payload[SEQ_W-1:0]) != (int'(trailer.ack) + 1) % 128)
            violation(RULE_REPLAY_REQ, $sformatf("LCTL_REPLAY_REQ payload %h with ack %0d, expected %h", payload[15:0],
                                                 trailer.ack, (int'(trailer.ack) + 1) % 128));
          if (entitled) entitled = 0;
          else if (!awaiting && cycle - made_good > ReplaySettle)
            violation(RULE_REPLAY_CAUSE, $sformatf("LCTL_REPLAY_REQ(%0d) sent with no dropped flit awaiting its replay since the last power-state entry (last drop %0d cycles ago, last entry %0d cycles ago)",
                                                   payload[SEQ_W-1:0], last_drop < 0 ? -1 : cycle - last_drop,
                                                   last_entry < 0 ? -1 : cycle - last_entry));
        end else if (ctl <= LCTL_PM_WAKE) begin
          if (payload[FLIT_PAYLOAD_W-1:2] != 0 || payload[1:0] > PM_SLEEP)
            violation(RULE_LINK_FIELDS, $sformatf("%s payload %h", link_ctl_e'(ctl), payload[15:0]));
          if ((ctl == LCTL_PM_REQ || ctl == LCTL_PM_ACK) && payload[1:0] == PM_ACTIVE)
            violation(RULE_LINK_FIELDS, $sformatf("%s for PM_ACTIVE", link_ctl_e'(ctl)));
          if (ctl == LCTL_PM_WAKE && payload[1:0] != PM_ACTIVE)
            violation(RULE_LINK_FIELDS, $sformatf("LCTL_PM_WAKE carries %0d", payload[1:0]));
        end
        case (ctl)
          LCTL_PM_REQ: begin
            if (!req_open) begin
              check_entry_conditions(ctl_text(ctl, payload));
              req_open = 1;
              req_target = payload[1:0];
            end
            withdrawing = 0;
            req_last = cycle;
          end
          LCTL_PM_ACK: check_entry_conditions(ctl_text(ctl, payload));
          LCTL_PM_NAK: begin
            if (payload[1:0] == PM_ACTIVE) nak_active_sent++;
            if (peer_withdrew && payload[1:0] != PM_ACTIVE)
              violation(RULE_PM_WITHDRAW, $sformatf("LCTL_PM_NAK(%0d) sent after the peer withdrew with LCTL_PM_WAKE, expected LCTL_PM_NAK(PM_ACTIVE)",
                                                    payload[1:0]));
          end
          LCTL_PM_WAKE: begin
            if (req_open || withdrawing) begin
              req_open = 0;
              withdrawing = 1;
              wake_last = cycle;
            end
          end
          default: ;
        endcase
      end
    endcase
  endfunction

  // RECEIVE
  function automatic void dropped();
    drops++;
    last_drop = cycle;
    if (!awaiting) begin
      awaiting = 1;
      entitled = 1;
    end
  endfunction

  function automatic void received(logic [FLIT_W-1:0] flit);
    flit_trailer_t trailer;
    flit_hdr_t header;
    logic [FLIT_PAYLOAD_W-1:0] payload;
    int ctl;
    int window;
    int distance;
    trailer = flit[FLIT_W-1:FLIT_PAYLOAD_W];
    payload = flit[FLIT_PAYLOAD_W-1:0];
    if (trailer.crc !== tb_crc16({flit[FLIT_PAYLOAD_W+31:FLIT_PAYLOAD_W], payload})) begin
      dropped();
      return;
    end

    // an ack inside the unacknowledged window frees up to it
    window = (tx_next_seq - tx_oldest + 128) % 128;
    distance = (int'(trailer.ack) - tx_oldest + 128) % 128;
    if (distance < window) tx_oldest = (int'(trailer.ack) + 1) % 128;

    ctl = int'(trailer.kind_field[2:0]);
    case (trailer.kind)
      FLIT_CONTROL, FLIT_DATA: begin
        withdrawing = 0;
        if (int'(trailer.seq) != rx_expected) begin
          dropped();
          return;
        end
        rx_expected = (rx_expected + 1) % 128;
        if (awaiting) made_good = cycle;
        awaiting = 0;
        if (trailer.kind == FLIT_DATA) begin
          accepted[VC_DAT]++;
        end else begin
          for (int h = 0; h < HDRS_PER_FLIT; h++) begin
            header = payload[h*HDR_W+:HDR_W];
            if (!header.valid) continue;
            accepted[header.vc]++;
            if (header.vc == VC_REQ) open_context(OpenRequest, header.src_tag);
            if (header.vc == VC_SNP) open_context(OpenSnoop, header.src_tag);
            if (header.vc == VC_RSP && header.op == LRSP_WB_PULL) open_context(OpenPull, header.src_tag);
          end
        end
      end
      FLIT_LINK: begin
        ctl_received[ctl]++;
        case (ctl)
          LCTL_PM_ACK: if (req_open && payload[1:0] == req_target) req_open = 0;
          LCTL_PM_NAK: begin
            if (req_open && payload[1:0] == req_target) req_open = 0;
            if (withdrawing && payload[1:0] == PM_ACTIVE) withdrawing = 0;
          end
          LCTL_PM_REQ: begin
            peer_withdrew = 0;
            if (req_open && SOCKET > PEER) req_open = 0;
          end
          LCTL_PM_WAKE: peer_withdrew = 1;
          default: ;
        endcase
      end
      default: ;
    endcase
  endfunction

  always @(posedge clk) begin
    bit entry_now;
    if (rst_n !== 1'b1) begin
      clear();
    end else begin
      cycle++;
      if (link_up !== 1'b1 && tx_valid === 1'b1)
        violation(RULE_TX_LINK_DOWN, "phy_tx_valid high while phy_link_up is low");
      if (up && (link_up !== 1'b1 || ignore === 1'b1)) dead = 1;
      if (link_up === 1'b1 && ignore !== 1'b1 && !dead) begin
        up = 1;

        // transmit side
        if (tx_valid === 1'b1) begin
          tx_flit[tx_beat*LANE_W+:LANE_W] = tx_data;
          tx_beat = (tx_beat + 1) % BEATS;
          if (tx_beat == 0) sent(tx_flit);
        end else begin
          tx_beat = 0;
        end
        if (req_open && cycle - req_last > HandshakeResend + ResendSlack) begin
          violation(RULE_PM_RESEND, $sformatf("LCTL_PM_REQ(%0d) not resent for %0d cycles while unanswered", req_target,
                                              cycle - req_last));
          req_last = cycle;
        end
        if (withdrawing && cycle - wake_last > HandshakeResend + ResendSlack + ReplaySlack) begin
          violation(RULE_PM_RESEND, $sformatf("LCTL_PM_WAKE not resent for %0d cycles while the withdrawal is unconfirmed",
                                              cycle - wake_last));
          wake_last = cycle;
        end

        // A replay awaited at an entry is cleared there, and the beats in
        // flight at the entry are dropped up to the first gap.
        entry_now = pm_ack === 1'b1 && pm_req != PM_ACTIVE;
        if (entry_now && !entered) begin
          last_entry = cycle;
          awaiting = 0;
          entitled = 0;
          clear_handshake();
          rx_discard = 1;
        end
        entered = entry_now;

        // receive side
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

  final begin
    string text;
    text = "";
    for (int k = 0; k <= LCTL_PM_WAKE; k++) text = {text, $sformatf(" %0d/%0d", ctl_sent[k], ctl_received[k])};
    $display("port rules, %s: %0d replay requests for %0d drops, link flits sent/received by link_ctl_e%s", NAME,
             replay_requests, drops, text);
  end
endmodule
