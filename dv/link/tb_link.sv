// Two links back to back through a PHY model with latency, bit errors and drops.
module tb_link;
  import sfx_pkg::*;

  localparam int SOCKETS = 2;
  localparam int SIDES = 2;
  localparam int HDR_VCS = 3;
  localparam int LATENCY_MAX = PHY_LATENCY_MAX;

  // flit classes for error injection
  localparam int CLASS_IDLE = 0;
  localparam int CLASS_CONTROL = 1;  // control flit with headers
  localparam int CLASS_DATA = 2;
  localparam int CLASS_LINK = 3;
  localparam int CLASS_CREDIT = 4;  // control flit without headers
  localparam int CLASSES = 5;

  // ---------------------------------------------------------------------------
  // CONFIGURATION
  // ---------------------------------------------------------------------------
  string test_name;
  int seed = 1;
  int latency = 12;
  int messages = 400;  // per side and VC
  int rate_hdr = 30;  // percent of cycles a header source offers a message
  int rate_dat = 30;
  int backpressure = 20;  // percent of cycles rx_req/rx_snp are not ready
  int credit_delay = 40;  // REQ and SNP entries are held 1 to this many cycles
  int err_mask = 0;  // classes that get bit errors
  int err_rate = 0;  // one flit in err_rate of those classes, 0 for none
  int drop_rate = 0;  // one flit in drop_rate dropped, 0 for none
  int drop_last_mask = 0;  // classes whose last sequenced flit before an idle flit is dropped
  int drop_last_rate = 0;  // one such flit in drop_last_rate, 0 for none
  int bi_percent = 30;
  int replay_limit_cfg = 8;
  int bi_timeout_cfg = 16;
  int filter_delay = 100;
  int link_up_delay = 20;
  int max_cycles = 200000;
  int pm_on = 0;  // CTRL.pm_enable; the register's reset value is 1
  int standby_idle_cfg = 64;
  int standby_idle_side0 = -1;  // side 0's own threshold when not negative
  int sleep_idle_cfg = 1024;
  logic debug = 1'b0;

  // ---------------------------------------------------------------------------
  // CLOCK, RESET AND DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;
  longint cycle = 0;
  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  logic       [SIDES-1:0] filter_ready;
  logic       [SIDES-1:0] isolated;
  logic       [SIDES-1:0] link_up;
  logic       [SIDES-1:0] tx_req_valid;
  link_msg_t              tx_req            [SIDES];
  logic       [SIDES-1:0] tx_req_ready;
  logic       [SIDES-1:0] tx_snp_valid;
  link_msg_t              tx_snp            [SIDES];
  logic       [SIDES-1:0] tx_snp_ready;
  logic       [SIDES-1:0] tx_rsp_valid;
  link_msg_t              tx_rsp            [SIDES];
  logic       [SIDES-1:0] tx_rsp_ready;
  logic       [SIDES-1:0] tx_dat_valid;
  link_dat_t              tx_dat            [SIDES];
  logic       [SIDES-1:0] tx_dat_ready;
  logic       [SIDES-1:0] rx_req_valid;
  link_msg_t              rx_req            [SIDES];
  logic       [SIDES-1:0] rx_req_ready;
  logic       [SIDES-1:0] rx_snp_valid;
  link_msg_t              rx_snp            [SIDES];
  logic       [SIDES-1:0] rx_snp_ready;
  logic       [SIDES-1:0] rx_rsp_valid;
  link_msg_t              rx_rsp            [SIDES];
  logic       [SIDES-1:0] rx_dat_valid;
  link_dat_t              rx_dat            [SIDES];
  logic       [SIDES-1:0] req_credit_return;
  logic       [SIDES-1:0] snp_credit_return;
  logic       [SIDES-1:0] phy_tx_valid;
  flit_t                  phy_tx_flit       [SIDES];
  logic       [SIDES-1:0] phy_rx_valid;
  flit_t                  phy_rx_flit       [SIDES];
  pm_state_e              phy_pm_req        [SIDES];
  logic       [SIDES-1:0] phy_pm_ack;
  logic       [SIDES-1:0] phy_wake;
  logic       [SIDES-1:0] pm_hold;
  logic       [SIDES-1:0] pm_wake;
  pm_state_e              pm_state          [SIDES];
  logic       [SIDES-1:0] count_slot;
  logic       [SIDES-1:0] count_data_first;
  logic       [SIDES-1:0] count_replayed;
  logic       [SIDES-1:0] fatal;
  logic       [SIDES-1:0] busy;
  err_event_t             err               [SIDES][3];  // one per error condition

  for (genvar s = 0; s < SIDES; s++) begin : g_side
    sfx_cfg_if cfg (
        .clk  (clk),
        .rst_n(rst_n)
    );

    assign cfg.socket_id = socket_t'(s);
    assign cfg.isolated = isolated[s];
    assign cfg.replay_limit = 8'(replay_limit_cfg);
    assign cfg.bi_pack_timeout = 8'(bi_timeout_cfg);
    assign cfg.pm_enable = pm_on != 0;
    assign cfg.standby_idle = 16'(s == 0 && standby_idle_side0 >= 0 ? standby_idle_side0 :
                                  standby_idle_cfg);
    assign cfg.sleep_idle = 16'(sleep_idle_cfg);

    sfx_link #(
        .LINK   (0),
        .SOCKETS(SOCKETS)
    ) u_link (
        .clk              (clk),
        .rst_n            (rst_n),
        .cfg              (cfg.user),
        .filter_ready     (filter_ready[s]),
        .tx_req_valid     (tx_req_valid[s]),
        .tx_req           (tx_req[s]),
        .tx_req_ready     (tx_req_ready[s]),
        .tx_snp_valid     (tx_snp_valid[s]),
        .tx_snp           (tx_snp[s]),
        .tx_snp_ready     (tx_snp_ready[s]),
        .tx_rsp_valid     (tx_rsp_valid[s]),
        .tx_rsp           (tx_rsp[s]),
        .tx_rsp_ready     (tx_rsp_ready[s]),
        .tx_dat_valid     (tx_dat_valid[s]),
        .tx_dat           (tx_dat[s]),
        .tx_dat_ready     (tx_dat_ready[s]),
        .rx_req_valid     (rx_req_valid[s]),
        .rx_req           (rx_req[s]),
        .rx_req_ready     (rx_req_ready[s]),
        .rx_snp_valid     (rx_snp_valid[s]),
        .rx_snp           (rx_snp[s]),
        .rx_snp_ready     (rx_snp_ready[s]),
        .rx_rsp_valid     (rx_rsp_valid[s]),
        .rx_rsp           (rx_rsp[s]),
        .rx_dat_valid     (rx_dat_valid[s]),
        .rx_dat           (rx_dat[s]),
        .req_credit_return(req_credit_return[s]),
        .snp_credit_return(snp_credit_return[s]),
        .pm_hold          (pm_hold[s]),
        .pm_wake          (pm_wake[s]),
        .pm_state         (pm_state[s]),
        .phy_tx_valid     (phy_tx_valid[s]),
        .phy_tx_flit      (phy_tx_flit[s]),
        .phy_rx_valid     (phy_rx_valid[s]),
        .phy_rx_flit      (phy_rx_flit[s]),
        .phy_link_up      (link_up[s]),
        .phy_pm_req       (phy_pm_req[s]),
        .phy_pm_ack       (phy_pm_ack[s]),
        .phy_wake         (phy_wake[s]),
        .count_slot       (count_slot[s]),
        .count_data_first (count_data_first[s]),
        .count_replayed   (count_replayed[s]),
        .fatal            (fatal[s]),
        .busy             (busy[s]),
        .err              (err[s])
    );
  end

  // ---------------------------------------------------------------------------
  // FAILURES
  // ---------------------------------------------------------------------------
  int failures = 0;

  function automatic void fail(string text);
    failures++;
    $display("%0t ERROR: %s", $time, text);
  endfunction

  // ---------------------------------------------------------------------------
  // REFERENCE CRC, BIT-SERIAL
  // ---------------------------------------------------------------------------
  function automatic logic [15:0] crc_serial(logic [CRC_MSG_W-1:0] msg, int bits);
    logic [15:0] crc;
    logic feedback;
    crc = 16'hFFFF;
    for (int i = bits - 1; i >= 0; i--) begin
      feedback = crc[15] ^ msg[i];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc = crc ^ 16'h1021;
    end
    return crc;
  endfunction

  function automatic logic [15:0] flit_crc(flit_t flit);
    return crc_serial({flit.trailer[31:0], flit.payload}, CRC_MSG_W);
  endfunction

  function automatic int flit_class(flit_t flit);
    flit_hdr_t hdr;
    case (flit.trailer.kind)
      FLIT_IDLE: return CLASS_IDLE;
      FLIT_DATA: return CLASS_DATA;
      FLIT_LINK: return CLASS_LINK;
      default: begin
        for (int i = 0; i < HDRS_PER_FLIT; i++) begin
          hdr = flit_hdr_t'(flit.payload[i*HDR_W+:HDR_W]);
          if (hdr.valid) return CLASS_CONTROL;
        end
        return CLASS_CREDIT;
      end
    endcase
  endfunction

  // CRC unit under direct test
  logic [CRC_MSG_W-1:0] crc_message;
  logic [CRC_W-1:0] crc_result;

  // ---------------------------------------------------------------------------
  // SOURCES
  // ---------------------------------------------------------------------------
  link_msg_t hdr_pending[SIDES][HDR_VCS][$];
  link_dat_t dat_pending[SIDES][$];
  int generated[SIDES][VCS];  // messages or data flits put into the pending queues
  int sent[SIDES][VCS];  // accepted by the transmitter
  longint accept_cycle[SIDES][HDR_VCS][line_addr_t];
  int serial = 0;

  link_msg_t expect_hdr[SIDES][HDR_VCS][$];  // by sending side
  link_dat_t expect_dat[SIDES][$];
  int received[SIDES][VCS];  // by receiving side

  function automatic link_msg_t random_msg(int vc, logic back_invalidation);
    link_msg_t msg;
    msg = '0;
    msg.socket = socket_t'($urandom_range(0, 3));
    msg.vc = vc_e'(vc);
    msg.op = 4'($urandom_range(0, 7));
    msg.addr = {10'($urandom), 32'(serial)};
    msg.src_tag = tag_t'($urandom);
    msg.dst_tag = tag_t'($urandom);
    msg.state = 2'($urandom);
    msg.poison = 1'($urandom);
    if (vc == VC_SNP) begin
      msg.src_tag.space = back_invalidation ? TAG_EVICT : TAG_SNP;
    end
    serial++;
    return msg;
  endfunction

  task automatic queue_hdr(int side, int vc, link_msg_t msg);
    hdr_pending[side][vc].push_back(msg);
    generated[side][vc]++;
  endtask

  task automatic queue_line(int side);
    link_dat_t dat;
    dat = '0;
    dat.socket = socket_t'($urandom_range(0, 3));
    dat.tag = tag_t'($urandom);
    dat.meta = 2'($urandom);
    for (int b = 0; b < BEATS_PER_LINE; b++) begin
      dat.beat = 1'(b);
      for (int w = 0; w < BEAT_W / 32; w++) dat.data[w*32+:32] = $urandom;
      dat_pending[side].push_back(dat);
      generated[side][VC_DAT]++;
    end
  endtask

  // random traffic generation
  int to_generate[SIDES][VCS];
  logic traffic_on = 1'b0;

  always @(posedge clk) begin
    if (traffic_on) begin
      for (int s = 0; s < SIDES; s++) begin
        for (int v = 0; v < HDR_VCS; v++) begin
          if (to_generate[s][v] > 0 && hdr_pending[s][v].size() < 2 && $urandom_range(
                  0, 99
              ) < rate_hdr) begin
            queue_hdr(s, v, random_msg(v, v == VC_SNP && $urandom_range(0, 99) < bi_percent));
            to_generate[s][v]--;
          end
        end
        if (to_generate[s][VC_DAT] > 0 && dat_pending[s].size() < 4 && $urandom_range(
                0, 99
            ) < rate_dat) begin
          queue_line(s);
          to_generate[s][VC_DAT] -= 2;
        end
      end
    end
  end

  // Drivers: a message is offered from the head of its pending queue and held
  // until accepted. A driver offers with probability rate per cycle.
  logic [SIDES-1:0] offer_req, offer_snp, offer_rsp, offer_dat;

  always @(posedge clk) begin
    if (!rst_n) begin
      tx_req_valid <= '0;
      tx_snp_valid <= '0;
      tx_rsp_valid <= '0;
      tx_dat_valid <= '0;
    end else begin
      for (int s = 0; s < SIDES; s++) begin
        // handshakes of the cycle that ends now
        if (tx_req_valid[s] && tx_req_ready[s]) accept_hdr(s, VC_REQ);
        if (tx_snp_valid[s] && tx_snp_ready[s]) accept_hdr(s, VC_SNP);
        if (tx_rsp_valid[s] && tx_rsp_ready[s]) accept_hdr(s, VC_RSP);
        if (tx_dat_valid[s] && tx_dat_ready[s]) begin
          expect_dat[s].push_back(dat_pending[s].pop_front());
          sent[s][VC_DAT]++;
        end
        // offers for the next cycle; an offer already made is kept
        tx_req_valid[s] <= next_offer(
            tx_req_valid[s] && !tx_req_ready[s], hdr_pending[s][VC_REQ].size(), rate_hdr
        );
        tx_snp_valid[s] <= next_offer(
            tx_snp_valid[s] && !tx_snp_ready[s], hdr_pending[s][VC_SNP].size(), rate_hdr
        );
        tx_rsp_valid[s] <= next_offer(
            tx_rsp_valid[s] && !tx_rsp_ready[s], hdr_pending[s][VC_RSP].size(), rate_hdr
        );
        tx_dat_valid[s] <= next_offer(
            tx_dat_valid[s] && !tx_dat_ready[s], dat_pending[s].size(), rate_dat
        );
        // data follows the queue heads after this edge's pops
        tx_req[s] <= hdr_pending[s][VC_REQ].size() != 0 ? hdr_pending[s][VC_REQ][0] : '0;
        tx_snp[s] <= hdr_pending[s][VC_SNP].size() != 0 ? hdr_pending[s][VC_SNP][0] : '0;
        tx_rsp[s] <= hdr_pending[s][VC_RSP].size() != 0 ? hdr_pending[s][VC_RSP][0] : '0;
        tx_dat[s] <= dat_pending[s].size() != 0 ? dat_pending[s][0] : '0;
      end
    end
  end

  function automatic logic next_offer(logic held, int pending, int rate);
    if (held) return 1'b1;
    // the head was popped at this edge if it was accepted
    return pending > 0 && $urandom_range(0, 99) < rate;
  endfunction

  function automatic void accept_hdr(int side, int vc);
    link_msg_t msg;
    msg = hdr_pending[side][vc].pop_front();
    expect_hdr[side][vc].push_back(msg);
    accept_cycle[side][vc][msg.addr] = cycle;
    sent[side][vc]++;
  endfunction

  // ---------------------------------------------------------------------------
  // POWER INPUTS
  // ---------------------------------------------------------------------------
  // Entries held by the consumers stand for tracker entries that wait on the
  // link, and messages not yet offered stand for requests decoded upstream.
  // Both are set up at the falling edge from the state of the rising one.
  logic wake_from_queue = 1'b1;
  logic [SIDES-1:0] hold_force = '0;
  longint offer_cycle[SIDES][line_addr_t];  // first cycle a REQ header was offered

  always @(negedge clk) begin
    for (int s = 0; s < SIDES; s++) begin
      pm_hold[s] <= hold_force[s] || req_release[s].size() != 0 || snp_release[s].size() != 0;
      pm_wake[s] <= (s == 0 && mgr_link_wake[0]) || wake_from_queue && (hdr_pending[s][VC_REQ].size() != 0 ||
          hdr_pending[s][VC_SNP].size() != 0 || hdr_pending[s][VC_RSP].size() != 0 ||
          dat_pending[s].size() != 0 || to_generate[s][VC_REQ] > 0 ||
          to_generate[s][VC_SNP] > 0 || to_generate[s][VC_RSP] > 0 ||
          to_generate[s][VC_DAT] > 0);
    end
  end

  always @(posedge clk) begin
    for (int s = 0; s < SIDES; s++) begin
      if (rst_n && tx_req_valid[s] && !offer_cycle[s].exists(tx_req[s].addr)) begin
        offer_cycle[s][tx_req[s].addr] = cycle;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CONSUMERS AND SCOREBOARD
  // ---------------------------------------------------------------------------
  longint req_release[SIDES][$];
  longint snp_release[SIDES][$];
  int req_pulses[SIDES];
  int snp_pulses[SIDES];
  longint last_delivery = 0;
  logic [SIDES-1:0] req_stall = '0;  // the receiver takes no REQ

  function automatic link_msg_t strip(link_msg_t msg);
    msg.socket = '0;
    return msg;
  endfunction

  function automatic link_dat_t strip_dat(link_dat_t dat);
    dat.socket = '0;
    return dat;
  endfunction

  int latency_min[VCS] = '{1000000, 1000000, 1000000, 1000000};

  function automatic int max_long(int a, longint b);
    return (longint'(a) > b) ? a : int'(b);
  endfunction

  function automatic int min_int(int a, int b);
    return a < b ? a : b;
  endfunction

  function automatic void check_hdr(int side, int vc, link_msg_t got);
    int peer;
    link_msg_t want;
    peer = 1 - side;
    if (expect_hdr[peer][vc].size() == 0) begin
      fail($sformatf("side %0d VC %0d: message %h delivered but none outstanding", side, vc, got));
      return;
    end
    want = expect_hdr[peer][vc].pop_front();
    if (accept_cycle[peer][vc].exists(want.addr)) begin
      latency_min[vc] = min_int(latency_min[vc], int'(cycle - accept_cycle[peer][vc][want.addr]));
    end
    if (debug) $display("%0d deliver side %0d vc %0d addr %h", cycle, side, vc, got.addr);
    if (strip(got) != strip(want)) begin
      fail($sformatf("side %0d VC %0d: got %h, expected %h", side, vc, strip(got), strip(want)));
    end
    received[side][vc]++;
    last_delivery = cycle;
  endfunction

  // one entry freed per cycle and class at most
  function automatic int pick_release(int side, logic snoop);
    if (snoop) begin
      foreach (snp_release[side][i]) begin
        if (snp_release[side][i] <= cycle) begin
          snp_release[side].delete(i);
          return 1;
        end
      end
    end else begin
      foreach (req_release[side][i]) begin
        if (req_release[side][i] <= cycle) begin
          req_release[side].delete(i);
          return 1;
        end
      end
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_req_ready <= '0;
      rx_snp_ready <= '0;
      req_credit_return <= '0;
      snp_credit_return <= '0;
    end else begin
      for (int s = 0; s < SIDES; s++) begin
        if (rx_req_valid[s] && rx_req_ready[s]) begin
          check_hdr(s, VC_REQ, rx_req[s]);
          req_release[s].push_back(cycle + longint'($urandom_range(1, credit_delay)));
        end
        if (rx_snp_valid[s] && rx_snp_ready[s]) begin
          check_hdr(s, VC_SNP, rx_snp[s]);
          snp_release[s].push_back(cycle + longint'($urandom_range(1, credit_delay)));
        end
        if (rx_rsp_valid[s]) check_hdr(s, VC_RSP, rx_rsp[s]);
        if (rx_dat_valid[s]) begin
          if (expect_dat[1-s].size() == 0) begin
            fail($sformatf("side %0d: data flit delivered but none outstanding", s));
          end else if (strip_dat(rx_dat[s]) != strip_dat(expect_dat[1-s][0])) begin
            fail($sformatf(
                 "side %0d: data tag %h beat %0d, expected tag %h beat %0d",
                 s,
                 rx_dat[s].tag,
                 rx_dat[s].beat,
                 expect_dat[1-s][0].tag,
                 expect_dat[1-s][0].beat
                 ));
            void'(expect_dat[1-s].pop_front());
          end else begin
            void'(expect_dat[1-s].pop_front());
          end
          received[s][VC_DAT]++;
          last_delivery = cycle;
        end
        rx_req_ready[s] <= $urandom_range(0, 99) >= backpressure && !req_stall[s];
        rx_snp_ready[s] <= $urandom_range(0, 99) >= backpressure;
        req_credit_return[s] <= 1'(pick_release(s, 1'b0));
        snp_credit_return[s] <= 1'(pick_release(s, 1'b1));
        req_pulses[s] += int'(req_credit_return[s]);
        snp_pulses[s] += int'(snp_credit_return[s]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PHY POWER MODEL
  // ---------------------------------------------------------------------------
  // One state for the link: it enters standby or sleep only while both ends
  // request it, carries flits until the entry time has passed, and leaves on
  // the first end that requests active, raising phy_wake at the other end.
  localparam int PHY_ACTIVE = 0;
  localparam int PHY_ENTER = 1;
  localparam int PHY_LOW = 2;
  localparam int PHY_EXIT = 3;
  localparam int STANDBY_ENTRY = 8;
  localparam int STANDBY_EXIT = 32;
  localparam int SLEEP_ENTRY = 32;
  localparam int SLEEP_EXIT = 256;

  int phy_state = PHY_ACTIVE;
  pm_state_e phy_target = PM_ACTIVE;
  int phy_timer = 0;
  logic lanes_on;
  int pm_entries[3];  // PHY entries by state
  longint pm_cycles[3];  // cycles by state that side 0's end sees acknowledged
  logic residency_on = 1'b0;
  logic after_entry = 1'b0;  // from an entry to the start of the next one
  longint exit_end_cycle = -1;  // last cycle of the latest exit
  int sleep_exit_time = SLEEP_EXIT;
  int ack_skew = 0;  // side 1 sees the entry acknowledgement this many cycles late
  int low_cycles = 0;  // cycles since the PHY reached standby or sleep
  logic [SIDES-1:0] entry_ack_held;
  int held_flits = 0;  // flits side 1 sent while its entry acknowledgement was held

  function automatic int entry_time(pm_state_e target);
    return target == PM_SLEEP ? SLEEP_ENTRY : STANDBY_ENTRY;
  endfunction

  function automatic int exit_time(pm_state_e target);
    return target == PM_SLEEP ? sleep_exit_time : STANDBY_EXIT;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      phy_state  <= PHY_ACTIVE;
      phy_target <= PM_ACTIVE;
      phy_timer  <= 0;
    end else begin
      case (phy_state)
        PHY_ACTIVE: begin
          if (phy_pm_req[0] == phy_pm_req[1] && phy_pm_req[0] != PM_ACTIVE) begin
            phy_state  <= PHY_ENTER;
            phy_target <= phy_pm_req[0];
            phy_timer  <= entry_time(phy_pm_req[0]) - 1;
          end
        end
        PHY_ENTER: begin
          after_entry = 1'b0;
          if (phy_timer <= 1) begin
            after_entry = 1'b1;
            phy_state <= PHY_LOW;
            pm_entries[phy_target]++;
            if (debug) $display("%0d PHY enters %s", cycle, phy_target.name());
          end else begin
            phy_timer <= phy_timer - 1;
          end
        end
        PHY_LOW: begin
          if (phy_pm_req[0] != phy_target || phy_pm_req[1] != phy_target) begin
            phy_state <= PHY_EXIT;
            phy_timer <= exit_time(phy_target) - 1;
          end
        end
        default: begin
          if (phy_timer <= 1) begin
            phy_state <= PHY_ACTIVE;
            exit_end_cycle = cycle;
            if (debug) $display("%0d PHY active", cycle);
          end else begin
            phy_timer <= phy_timer - 1;
          end
        end
      endcase
      if (residency_on && phy_pm_ack[0]) pm_cycles[phy_pm_req[0]]++;
      low_cycles <= phy_state == PHY_LOW ? low_cycles + 1 : 0;
    end
  end

  // The two ends of a real PHY see the entry in different cycles. Until its
  // own acknowledgement an end still sends idle and link flits, which the PHY
  // drops because its lanes are off.
  always_comb begin
    lanes_on = phy_state == PHY_ACTIVE || phy_state == PHY_ENTER;
    for (int s = 0; s < SIDES; s++) begin
      entry_ack_held[s] = s == 1 && phy_state == PHY_LOW && low_cycles < ack_skew;
      phy_pm_ack[s] = (phy_state == PHY_ACTIVE && phy_pm_req[s] == PM_ACTIVE) ||
          (phy_state == PHY_LOW && phy_pm_req[s] == phy_target && !entry_ack_held[s]);
      phy_wake[s] = (phy_state == PHY_LOW || phy_state == PHY_EXIT) &&
          phy_pm_req[s] != PM_ACTIVE && phy_pm_req[1-s] == PM_ACTIVE;
    end
  end

  // ---------------------------------------------------------------------------
  // PHY MODEL
  // ---------------------------------------------------------------------------
  logic [LATENCY_MAX-1:0] pipe_valid[SIDES];
  flit_t pipe_flit[SIDES][LATENCY_MAX];
  logic inject_on = 1'b0;
  int corrupt_all_from[SIDES] = '{-1, -1};  // corrupt every flit of a side from this cycle
  int corrupt_next[SIDES] = '{0, 0};  // corrupt this many of the next flits of a side
  longint lose_all_from[SIDES] = '{-1, -1};  // lose every flit of a side whole from this cycle
  int lost[SIDES];
  logic [SIDES-1:0] corrupt_in_entry = '0;  // corrupt the flits of a side during a PHY entry
  int injected[SIDES][CLASSES];
  int dropped[SIDES];
  int pm_err_ctl = 0;  // handshake flit kinds (link_ctl_e bits) that get bit errors
  int pm_err_rate = 0;  // one in pm_err_rate of those flits
  int pm_corrupted[SIDES][8];
  int pm_err_next[8];  // corrupt the next flits of a handshake kind, either side
  int dropped_last[SIDES][CLASSES];  // last flits of a burst dropped, by class
  logic last_entry_kept[SIDES];  // the flit that entered the pipe last cycle was kept
  int last_entry_class[SIDES];
  logic last_entry_sequenced[SIDES];  // and sent for the first time

  // A sequenced flit followed by an idle flit is the last of its burst. It is
  // still in the pipe one cycle later, so it can be taken out there. Only
  // first sends are dropped, so that the resend gets through.
  always @(posedge clk) begin
    flit_t flit;
    logic valid;
    logic drop_previous;
    int bit_index;
    for (int s = 0; s < SIDES; s++) begin
      flit  = phy_tx_flit[s];
      valid = phy_tx_valid[s] && lanes_on;
      drop_previous = 1'b0;
      if (rst_n && inject_on && drop_last_rate > 0 && latency > 1 && valid &&
          flit.trailer.kind == FLIT_IDLE && last_entry_kept[s] && last_entry_sequenced[s] &&
          drop_last_mask[last_entry_class[s]] && $urandom_range(1, drop_last_rate) == 1) begin
        drop_previous = 1'b1;
        dropped_last[s][last_entry_class[s]]++;
        dropped[s]++;
      end
      if (rst_n && phy_tx_valid[s] && !lanes_on) begin
        if (!(entry_ack_held[s] && phy_pm_req[s] == phy_target)) begin
          fail($sformatf("side %0d: flit offered while the PHY is in standby or sleep", s));
        end else if (flit.trailer.kind == FLIT_CONTROL || flit.trailer.kind == FLIT_DATA) begin
          fail($sformatf("side %0d: sequenced flit offered while committed", s));
        end else begin
          held_flits++;
        end
      end
      if (valid && lose_all_from[s] >= 0 && cycle >= lose_all_from[s]) begin
        valid = 1'b0;
        lost[s]++;
      end
      if (valid && flit.trailer.kind == FLIT_LINK && pm_err_next[flit.trailer.kind_field[2:0]] > 0)
      begin
        pm_err_next[flit.trailer.kind_field[2:0]]--;
        bit_index = $urandom_range(0, FLIT_W - 1);
        flit[bit_index] = ~flit[bit_index];
        pm_corrupted[s][phy_tx_flit[s].trailer.kind_field[2:0]]++;
      end else if (valid && flit.trailer.kind == FLIT_LINK && pm_err_rate > 0 &&
          pm_err_ctl[flit.trailer.kind_field[2:0]] && $urandom_range(
              1, pm_err_rate
          ) == 1) begin
        bit_index = $urandom_range(0, FLIT_W - 1);
        flit[bit_index] = ~flit[bit_index];
        pm_corrupted[s][phy_tx_flit[s].trailer.kind_field[2:0]]++;
      end else if (valid && (corrupt_next[s] > 0 || corrupt_in_entry[s] && phy_state == PHY_ENTER))
      begin
        if (corrupt_next[s] > 0) corrupt_next[s]--;
        bit_index = $urandom_range(0, FLIT_W - 1);
        flit[bit_index] = ~flit[bit_index];
        injected[s][flit_class(phy_tx_flit[s])]++;
      end else if (valid && inject_on && err_rate > 0 && err_mask[flit_class(
              flit
          )] && $urandom_range(
              1, err_rate
          ) == 1) begin
        bit_index = $urandom_range(0, FLIT_W - 1);
        flit[bit_index] = ~flit[bit_index];
        injected[s][flit_class(phy_tx_flit[s])]++;
      end else if (valid && corrupt_all_from[s] >= 0 && cycle >= corrupt_all_from[s]) begin
        bit_index = $urandom_range(0, FLIT_W - 1);
        flit[bit_index] = ~flit[bit_index];
        injected[s][flit_class(phy_tx_flit[s])]++;
      end else if (valid && inject_on && drop_rate > 0 && $urandom_range(1, drop_rate) == 1) begin
        valid = 1'b0;
        dropped[s]++;
      end
      last_entry_kept[s] <= valid && rst_n;
      last_entry_class[s] <= flit_class(phy_tx_flit[s]);
      last_entry_sequenced[s] <= (phy_tx_flit[s].trailer.kind == FLIT_DATA ||
          phy_tx_flit[s].trailer.kind == FLIT_CONTROL) &&
          phy_tx_flit[s].trailer.seq == next_new_seq[s];
      pipe_valid[s] <= {
        pipe_valid[s][LATENCY_MAX-2:1], pipe_valid[s][0] && !drop_previous, valid && rst_n
      };
      pipe_flit[s][0] <= flit;
      for (int i = 1; i < LATENCY_MAX; i++) pipe_flit[s][i] <= pipe_flit[s][i-1];
    end
  end

  always_comb begin
    for (int s = 0; s < SIDES; s++) begin
      phy_rx_valid[s] = pipe_valid[1-s][latency-1];
      phy_rx_flit[s]  = pipe_flit[1-s][latency-1];
    end
  end

  // ---------------------------------------------------------------------------
  // WIRE MONITOR, TRANSMIT SIDE
  // ---------------------------------------------------------------------------
  // Checks every flit as sent: CRC against the serial reference, the
  // trailer rules, first sends against replays, data lines back to back.
  logic [SEQ_W-1:0] next_new_seq[SIDES];
  flit_t first_copy[SIDES][REPLAY_DEPTH * 2];
  logic last_was_beat0[SIDES];
  flit_t last_beat0[SIDES];
  int new_flits[SIDES][CLASSES];
  int replayed[SIDES];
  int wire_slots[SIDES];  // flits at the PHY, one in every slot while up and active
  int event_slots[SIDES];  // the link's counter events
  int event_data_first[SIDES];
  int event_replayed[SIDES];
  logic [SEQ_W-1:0] watched_seq = '0;  // side 0 flit whose resends are counted
  longint watched_from = -1;
  int watched_resends = 0;
  longint first_send_cycle[SIDES][REPLAY_DEPTH * 2];
  int lines_checked[SIDES];
  int flits_by_headers[SIDES][HDRS_PER_FLIT+1];
  int flits_three_mixed[SIDES];
  int flits_three_same[SIDES][HDR_VCS];
  int replay_requests_sent[SIDES];
  int replay_requests_zero[SIDES];  // naming sequence number 0
  int replay_requests_after_entry[SIDES];
  pm_state_e pm_flit_payload[SIDES][8];  // state carried by the last one sent
  int pm_flits[SIDES][8];  // handshake flits sent, by link_ctl_e
  longint pm_flit_cycle[SIDES][8];  // last one sent
  longint first_wire[SIDES][line_addr_t];  // first send of a header
  int header_delay[SIDES][VCS][line_addr_t];
  int header_flit_size[SIDES][line_addr_t];
  int header_flit_vcs[SIDES][line_addr_t];
  logic [SIDES-1:0] filter_ready_d1, filter_ready_d2;
  logic [SIDES-1:0] link_up_d1 = '0;
  logic [SIDES-1:0] isolated_d1 = '0;

  // slot accounting window
  logic window_on = 1'b0;
  int window_slots[SIDES];
  int window_useful[SIDES];
  int window_data_bubbles[SIDES];
  int window_headers[SIDES];

  always @(posedge clk) begin
    flit_t flit;
    flit_hdr_t hdr;
    int count;
    int vcs;
    logic is_new;
    filter_ready_d1 <= filter_ready;
    link_up_d1 <= link_up;
    isolated_d1 <= isolated;
    filter_ready_d2 <= filter_ready_d1;
    if (!rst_n) begin
      for (int s = 0; s < SIDES; s++) begin
        next_new_seq[s]   <= '0;
        last_was_beat0[s] <= 1'b0;
      end
    end else begin
      for (int s = 0; s < SIDES; s++) begin
        flit = phy_tx_flit[s];
        // link_up and isolated are inputs, so the output follows a cycle later
        if (phy_tx_valid[s] && (fatal[s] || isolated_d1[s] || !link_up_d1[s])) begin
          fail($sformatf("side %0d: flit sent while fatal, isolated or link down", s));
        end
        if (phy_tx_valid[s] && !link_up[s]) begin
          fail($sformatf("side %0d: flit sent in a cycle with phy_link_up low", s));
        end
        if (window_on) begin
          window_slots[s]++;
        end
        event_slots[s] += int'(count_slot[s]);
        event_data_first[s] += int'(count_data_first[s]);
        event_replayed[s] += int'(count_replayed[s]);
        if (phy_tx_valid[s]) begin
          wire_slots[s]++;
          if (flit.trailer.crc != flit_crc(flit)) begin
            fail($sformatf(
                 "side %0d: flit CRC %h, reference %h", s, flit.trailer.crc, flit_crc(flit)));
          end
          is_new = 1'b0;
          if (flit.trailer.kind == FLIT_DATA || flit.trailer.kind == FLIT_CONTROL) begin
            if (flit.trailer.seq == next_new_seq[s]) begin
              is_new = 1'b1;
              next_new_seq[s] <= next_new_seq[s] + 1'b1;
              first_send_cycle[s][flit.trailer.seq] = cycle;
              first_copy[s][flit.trailer.seq] = flit;
              new_flits[s][flit_class(flit)]++;
              if (flit.trailer.credit_vc == VC_REQ && flit.trailer.credit_count != 0 &&
                  !filter_ready_d2[s]) begin
                fail($sformatf("side %0d: REQ credit returned before filter_ready", s));
              end
            end else begin
              replayed[s]++;
              if (s == 0 && watched_from >= 0 && flit.trailer.seq == watched_seq) watched_resends++;
              if ({flit.trailer[31:16], flit.trailer[8:0], flit.payload} !=
                  {first_copy[s][flit.trailer.seq].trailer[31:16],
                   first_copy[s][flit.trailer.seq].trailer[8:0],
                   first_copy[s][flit.trailer.seq].payload}) begin
                fail($sformatf(
                     "side %0d: replay of seq %0d differs from the first send", s, flit.trailer.seq
                     ));
              end
            end
          end else if (flit.trailer.credit_count != 0) begin
            fail($sformatf("side %0d: credits in an unsequenced flit", s));
          end
          if (debug && flit.trailer.kind != FLIT_IDLE && flit.trailer.kind != FLIT_LINK)
            $display(
                "%0d side %0d flit kind %0d seq %0d ack %0d%s",
                cycle,
                s,
                flit.trailer.kind,
                flit.trailer.seq,
                flit.trailer.ack,
                is_new ? "" : " resent"
            );
          if (flit.trailer.kind == FLIT_LINK) begin
            if (debug && flit.trailer.kind_field[2:0] == LCTL_REPLAY_REQ)
              $display("%0d side %0d sends replay request %0d", cycle, s, flit.payload[6:0]);
            if (flit.trailer.kind_field[2:0] == LCTL_REPLAY_REQ) begin
              replay_requests_sent[s]++;
              // the number one above the flit's own ack, modulo 128
              if (int'(flit.payload[SEQ_W-1:0]) != (int'(flit.trailer.ack) + 1) % 128 ||
                  flit.payload[255:SEQ_W] != '0 || flit.trailer.seq != '0) begin
                fail($sformatf("side %0d: replay request payload %h with ack %0d", s,
                               flit.payload, flit.trailer.ack));
              end
              if (flit.payload[SEQ_W-1:0] == '0) replay_requests_zero[s]++;
              if (after_entry) replay_requests_after_entry[s]++;
            end else begin
              pm_flits[s][flit.trailer.kind_field[2:0]]++;
              pm_flit_cycle[s][flit.trailer.kind_field[2:0]] = cycle;
              pm_flit_payload[s][flit.trailer.kind_field[2:0]] = pm_state_e'(flit.payload[1:0]);
              if (debug)
                $display(
                    "%0d side %0d sends %s(%0d)",
                    cycle,
                    s,
                    link_ctl_e'(flit.trailer.kind_field[2:0]),
                    flit.payload[1:0]
                );
              if (flit.payload[255:2] != '0 || flit.trailer.seq != '0) begin
                fail($sformatf("side %0d: handshake flit with nonzero unused bits", s));
              end
            end
          end

          // data lines
          if (last_was_beat0[s]) begin
            if (!(is_new && flit.trailer.kind == FLIT_DATA && flit.trailer.kind_field[8] == 1'b1 &&
                  flit.trailer.kind_field[7:0] == last_beat0[s].trailer.kind_field[7:0])) begin
              fail($sformatf("side %0d: second data flit of a line not back to back", s));
            end else begin
              lines_checked[s]++;
            end
          end
          last_was_beat0[s] <= is_new && flit.trailer.kind == FLIT_DATA &&
              flit.trailer.kind_field[8] == 1'b0;
          last_beat0[s] <= flit;
          if (is_new && flit.trailer.kind == FLIT_DATA && window_on) begin
            window_useful[s]++;
          end

          // header packing
          if (is_new && flit.trailer.kind == FLIT_CONTROL) begin
            count = 0;
            vcs   = 0;
            for (int i = 0; i < HDRS_PER_FLIT; i++) begin
              hdr = flit_hdr_t'(flit.payload[i*HDR_W+:HDR_W]);
              if (hdr.valid && debug)
                $display(
                    "%0d wire side %0d seq %0d slot %0d vc %0d addr %h",
                    cycle,
                    s,
                    flit.trailer.seq,
                    i,
                    hdr.vc,
                    hdr.addr
                );
              if (hdr.valid) begin
                count++;
                vcs = vcs | (1 << int'(hdr.vc));
              end
            end
            flits_by_headers[s][count]++;
            if (window_on) window_headers[s] += count;
            if (count == 3 && vcs == 7) flits_three_mixed[s]++;
            for (int v = 0; v < HDR_VCS; v++) begin
              if (count == 3 && vcs == (1 << v)) flits_three_same[s][v]++;
            end
            for (int i = 0; i < HDRS_PER_FLIT; i++) begin
              hdr = flit_hdr_t'(flit.payload[i*HDR_W+:HDR_W]);
              if (hdr.valid && !first_wire[s].exists(hdr.addr)) first_wire[s][hdr.addr] = cycle;
              if (hdr.valid && accept_cycle[s][hdr.vc].exists(hdr.addr)) begin
                header_delay[s][hdr.vc][hdr.addr] = int'(cycle - accept_cycle[s][hdr.vc][hdr.addr]);
                header_flit_size[s][hdr.addr] = count;
                header_flit_vcs[s][hdr.addr] = vcs;
              end
            end
          end
        end else begin
          // a link that goes down may stop in the middle of a line
          if (last_was_beat0[s] && link_up[s] && !fatal[s]) begin
            fail($sformatf("side %0d: gap after the first data flit of a line", s));
          end
          last_was_beat0[s] <= 1'b0;
        end
        if (window_on && phy_tx_valid[s] && !(is_new && flit.trailer.kind == FLIT_DATA)) begin
          window_data_bubbles[s]++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // WIRE MONITOR, RECEIVE SIDE
  // ---------------------------------------------------------------------------
  // A reference receiver written from the link rules: a flit counts once,
  // when its CRC is good and its sequence number is the next expected one.
  logic [SEQ_W-1:0] ref_expected[SIDES];
  int credits_returned[SIDES][VCS];  // returned by the sending side
  int ref_bad[SIDES];  // bad flits that reached the receiver of this side
  int good_replay_requests[SIDES];  // received by this side
  logic [SEQ_W-1:0] ref_acked[SIDES];  // last ack that reached this side
  int ack_wait_max[SIDES];  // longest wait from a first send to its ack at the PHY
  longint last_good_cycle[SIDES];  // a flit with a good CRC reached this side
  int silence_run[SIDES];  // cycles without a good flit while the lanes carry flits
  int silence_max[SIDES];
  longint wake_received_cycle[SIDES] = '{-1, -1};  // LCTL_PM_WAKE with a good CRC

  always @(posedge clk) begin
    flit_t flit;
    logic [SEQ_W-1:0] step;
    if (!rst_n) begin
      for (int s = 0; s < SIDES; s++) begin
        ref_expected[s] <= '0;
        ref_acked[s] = '1;
      end
    end else begin
      for (int s = 0; s < SIDES; s++) begin
        flit = phy_rx_flit[s];
        if (phy_rx_valid[s] && !fatal[s] && !isolated[s] && link_up[s] &&
            flit.trailer.crc == flit_crc(flit)) begin
          last_good_cycle[s] = cycle;
          if (flit.trailer.kind == FLIT_LINK && flit.trailer.kind_field[2:0] == LCTL_PM_WAKE) begin
            wake_received_cycle[s] = cycle;
          end
          step = flit.trailer.ack - ref_acked[s];
          if (step != '0 && step <= SEQ_W'(REPLAY_DEPTH)) begin
            for (int k = 1; k <= int'(step); k++) begin
              ack_wait_max[s] = max_long(ack_wait_max[s],
                                         cycle - first_send_cycle[s][SEQ_W'(ref_acked[s] + SEQ_W'(k))]);
            end
            ref_acked[s] = flit.trailer.ack;
          end
        end
        if (!link_up[s] || fatal[s] || fatal[1-s] || isolated[s] || !lanes_on ||
            (phy_rx_valid[s] && flit.trailer.crc == flit_crc(flit))) begin
          silence_run[s] = 0;
        end else begin
          silence_run[s]++;
          silence_max[s] = silence_run[s] > silence_max[s] ? silence_run[s] : silence_max[s];
        end
        if (phy_rx_valid[s] && !fatal[s] && !isolated[s] && link_up[s]) begin
          if (flit.trailer.crc != flit_crc(flit)) begin
            ref_bad[s]++;
          end else if ((flit.trailer.kind == FLIT_DATA || flit.trailer.kind == FLIT_CONTROL) &&
                       flit.trailer.seq == ref_expected[s]) begin
            ref_expected[s] <= ref_expected[s] + 1'b1;
            credits_returned[1-s][flit.trailer.credit_vc] += int'(flit.trailer.credit_count);
          end else if (flit.trailer.kind == FLIT_LINK &&
                       flit.trailer.kind_field[2:0] == LCTL_REPLAY_REQ) begin
            good_replay_requests[s]++;
          end
        end
      end
    end
  end

  // error events
  int err_count[SIDES][16];
  always @(posedge clk) begin
    for (int s = 0; s < SIDES; s++) begin
      for (int e = 0; e < 3; e++) begin
        if (rst_n && err[s][e].valid) begin
          err_count[s][err[s][e].code]++;
          if (err[s][e].source != SRC_LINK0)
            fail($sformatf("side %0d: error source %0d", s, err[s][e].source));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // TEST HELPERS
  // ---------------------------------------------------------------------------
  int full_credit[VCS];

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    link_up = '0;
    filter_ready = '0;
    wait_cycles(8);
    rst_n = 1'b1;
    fork
      begin
        wait_cycles(link_up_delay);
        link_up = '1;
      end
      begin
        wait_cycles(filter_delay);
        filter_ready = '1;
      end
    join_none
  endtask

  function automatic logic sources_done();
    for (int s = 0; s < SIDES; s++) begin
      for (int v = 0; v < VCS; v++) begin
        if (to_generate[s][v] > 0) return 1'b0;
        if (v < HDR_VCS && hdr_pending[s][v].size() != 0) return 1'b0;
      end
      if (dat_pending[s].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic traffic_done();
    for (int s = 0; s < SIDES; s++) begin
      for (int v = 0; v < VCS; v++) begin
        if (to_generate[s][v] > 0) return 1'b0;
        if (v < HDR_VCS && (hdr_pending[s][v].size() != 0 || expect_hdr[s][v].size() != 0))
          return 1'b0;
      end
      if (dat_pending[s].size() != 0 || expect_dat[s].size() != 0) return 1'b0;
      if (req_release[s].size() != 0 || snp_release[s].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Waits until every message is delivered and both links are idle.
  task automatic drain(int limit);
    longint start;
    longint done_at;
    int quiet;
    start   = cycle;
    done_at = -1;
    quiet   = 0;
    while (quiet < 200) begin
      @(posedge clk);
      if (sources_done()) begin
        if (done_at < 0) done_at = cycle;
        if (cycle - done_at > 300) inject_on = 1'b0;
      end
      quiet = (traffic_done() && busy == '0) ? quiet + 1 : 0;
      if (fatal != '0) begin
        show_state();
        $fatal(1, "fatal link error during traffic, ERR_REPLAY_LIMIT %0d %0d",
               err_count[0][ERR_REPLAY_LIMIT], err_count[1][ERR_REPLAY_LIMIT]);
      end
      if (cycle - start > limit) begin
        $display("drain: busy %b, traffic done %0d", busy, traffic_done());
        show_state();
        $fatal(1, "watchdog: link did not drain within %0d cycles", limit);
      end
    end
  endtask

  // End-of-test checks: messages, credits per VC, error counts.
  task automatic final_checks();
    int expect_returned;
    for (int s = 0; s < SIDES; s++) begin
      for (int v = 0; v < VCS; v++) begin
        if (sent[s][v] != generated[s][v]) begin
          fail($sformatf(
               "side %0d VC %0d: %0d generated, %0d sent", s, v, generated[s][v], sent[s][v]));
        end
        if (received[1-s][v] != sent[s][v]) begin
          fail($sformatf(
               "side %0d VC %0d: %0d sent, %0d received", s, v, sent[s][v], received[1-s][v]));
        end
        // side s returns its initial slots plus one per message it freed
        expect_returned = full_credit[v] + received[s][v];
        if (credits_returned[s][v] != expect_returned) begin
          fail($sformatf(
               "side %0d VC %0d: %0d credits returned, expected %0d",
               s,
               v,
               credits_returned[s][v],
               expect_returned
               ));
        end
      end
      if (req_pulses[s] != received[s][VC_REQ] || snp_pulses[s] != received[s][VC_SNP]) begin
        fail($sformatf("side %0d: credit pulses do not match deliveries", s));
      end
      if (g_side_credit(
              s, VC_REQ
          ) != full_credit[VC_REQ] || g_side_credit(
              s, VC_SNP
          ) != full_credit[VC_SNP] || g_side_credit(
              s, VC_RSP
          ) != full_credit[VC_RSP] || g_side_credit(
              s, VC_DAT
          ) != full_credit[VC_DAT]) begin
        fail($sformatf("side %0d: transmit credit counters not full at the end", s));
      end
      if (err_count[s][ERR_CRC] != ref_bad[s]) begin
        fail($sformatf(
             "side %0d: %0d CRC events, %0d bad flits arrived", s, err_count[s][ERR_CRC], ref_bad[s]
             ));
      end
      if (fatal[s]) fail($sformatf("side %0d: fatal link error", s));
      // LINK_SLOTS, LINK_DATA_FIRST and LINK_REPLAYED count these events
      if (event_slots[s] != wire_slots[s] || event_data_first[s] != new_flits[s][CLASS_DATA] ||
          event_replayed[s] != replayed[s]) begin
        fail($sformatf(
             "side %0d: counter events slots %0d data %0d replayed %0d, wire %0d %0d %0d",
             s,
             event_slots[s],
             event_data_first[s],
             event_replayed[s],
             wire_slots[s],
             new_flits[s][CLASS_DATA],
             replayed[s]
             ));
      end
    end
    $display("sent A: %0d %0d %0d %0d  B: %0d %0d %0d %0d", sent[0][0], sent[0][1], sent[0][2],
             sent[0][3], sent[1][0], sent[1][1], sent[1][2], sent[1][3]);
    for (int v = 0; v < HDR_VCS; v++) begin
      if (latency_min[v] < 1000000) begin
        $display("VC %0d: shortest transmit handshake to receive handshake %0d cycles", v,
                 latency_min[v]);
      end
    end
    $display("replayed A %0d B %0d, injected A %p B %p, dropped A %0d B %0d, lines %0d %0d",
             replayed[0], replayed[1], injected[0], injected[1], dropped[0], dropped[1],
             lines_checked[0], lines_checked[1]);
    $display("longest run without a good flit on a live link: A %0d B %0d cycles",
             silence_max[0], silence_max[1]);
    $display("longest wait from a first send to its ack at the PHY: A %0d B %0d cycles",
             ack_wait_max[0], ack_wait_max[1]);
    // Without errors nothing is resent, so the ack time-out never fires early.
    if (errors_made() == 0 && replayed[0] + replayed[1] != 0) begin
      fail($sformatf("%0d flits resent with no flit corrupted or dropped", replayed[0] + replayed[1]
           ));
    end
  endtask

  function automatic int errors_made();
    int total;
    total = dropped[0] + dropped[1];
    for (int s = 0; s < SIDES; s++) begin
      for (int c = 0; c < CLASSES; c++) total += injected[s][c];
      for (int k = 0; k < 8; k++) total += pm_corrupted[s][k];
    end
    return total;
  endfunction

  function automatic int g_side_credit(int s, int v);
    if (s == 0) return int'(g_side[0].u_link.u_tx.u_credit.credit[v]);
    return int'(g_side[1].u_link.u_tx.u_credit.credit[v]);
  endfunction

  task automatic finish();
    if (failures == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $fatal(1, "TEST FAILED %s with %0d errors", test_name, failures);
    end
    $finish;
  endtask

  function automatic void show_state();
    $display("power states %0d %0d, transmitters busy %b %b, receivers busy %b %b",
             g_side[0].u_link.pm_fsm, g_side[1].u_link.pm_fsm, g_side[0].u_link.tx_busy,
             g_side[1].u_link.tx_busy, g_side[0].u_link.rx_busy, g_side[1].u_link.rx_busy);
    for (int s = 0; s < SIDES; s++) begin
      $display("side %0d: busy %b fatal %b to_generate %p sent %p received %p", s, busy[s],
               fatal[s], to_generate[s], sent[s], received[s]);
      $display("  pending %0d %0d %0d %0d expect %0d %0d %0d %0d releases %0d %0d",
               hdr_pending[s][0].size(), hdr_pending[s][1].size(), hdr_pending[s][2].size(),
               dat_pending[s].size(), expect_hdr[s][0].size(), expect_hdr[s][1].size(),
               expect_hdr[s][2].size(), expect_dat[s].size(), req_release[s].size(),
               snp_release[s].size());
    end
  endfunction

  // cycle watchdog
  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      show_state();
      $fatal(1, "watchdog: %0d cycles", max_cycles);
    end
  end

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  task automatic start_random(int per_vc);
    for (int s = 0; s < SIDES; s++) begin
      for (int v = 0; v < VCS; v++) to_generate[s][v] = (v == VC_DAT) ? 2 * per_vc : per_vc;
    end
    traffic_on = 1'b1;
  endtask

  task automatic test_random();
    reset_dut();
    wait_cycles(50);
    inject_on = 1'b1;
    start_random(messages);
    drain(max_cycles);
    final_checks();
  endtask

  task automatic test_data_b2b();
    test_random();
    for (int s = 0; s < SIDES; s++) begin
      if (lines_checked[s] != sent[s][VC_DAT] / 2) begin
        fail($sformatf(
             "side %0d: %0d lines checked back to back, %0d sent",
             s,
             lines_checked[s],
             sent[s][VC_DAT] / 2
             ));
      end
    end
  endtask

  // Clears every record of the testbench for a new run after a reset.
  function automatic void clear_records();
    for (int s = 0; s < SIDES; s++) begin
      for (int v = 0; v < VCS; v++) begin
        generated[s][v] = 0;
        sent[s][v] = 0;
        received[s][v] = 0;
        credits_returned[s][v] = 0;
        to_generate[s][v] = 0;
      end
      for (int v = 0; v < HDR_VCS; v++) begin
        hdr_pending[s][v].delete();
        expect_hdr[s][v].delete();
      end
      dat_pending[s].delete();
      expect_dat[s].delete();
      req_release[s].delete();
      snp_release[s].delete();
      req_pulses[s] = 0;
      snp_pulses[s] = 0;
      ref_bad[s] = 0;
      for (int e = 0; e < 16; e++) err_count[s][e] = 0;
    end
  endfunction

  // Reset in mid-traffic, then a message offered in the first cycle after
  // reset on every VC, then random traffic with the full end checks.
  task automatic test_reset_traffic();
    reset_dut();
    wait_cycles(50);
    start_random(100000);
    wait_cycles(1500 + $urandom_range(0, 100));
    traffic_on = 1'b0;
    rst_n = 1'b0;
    wait_cycles(2);
    if (tx_req_ready != '0 || tx_dat_ready != '0) fail("transmit queue ready in reset");
    if (rx_req_valid != '0 || rx_dat_valid != '0 || phy_tx_valid != '0) begin
      fail("valid output in reset");
    end
    wait_cycles(4);
    clear_records();
    link_up = '0;
    filter_ready = '0;
    for (int s = 0; s < SIDES; s++) begin
      for (int v = 0; v < HDR_VCS; v++) queue_hdr(s, v, random_msg(v, 1'b0));
      queue_line(s);
    end
    @(negedge clk);
    rst_n = 1'b1;
    for (int s = 0; s < SIDES; s++) begin
      tx_req_valid[s] = 1'b1;
      tx_req[s] = hdr_pending[s][VC_REQ][0];
      tx_snp_valid[s] = 1'b1;
      tx_snp[s] = hdr_pending[s][VC_SNP][0];
      tx_rsp_valid[s] = 1'b1;
      tx_rsp[s] = hdr_pending[s][VC_RSP][0];
      tx_dat_valid[s] = 1'b1;
      tx_dat[s] = dat_pending[s][0];
    end
    @(posedge clk);
    #0;
    if (tx_req_ready != '1 || tx_snp_ready != '1 || tx_rsp_ready != '1 || tx_dat_ready != '1) begin
      fail("first cycle after reset: a transmit queue refused");
    end
    fork
      begin
        wait_cycles(link_up_delay);
        link_up = '1;
      end
      begin
        wait_cycles(filter_delay);
        filter_ready = '1;
      end
    join_none
    wait_cycles(20);
    start_random(messages);
    drain(max_cycles);
    final_checks();
  endtask

  // REQ stalls at side 1 until the sender runs out of REQ credits, while the
  // other classes keep flowing.
  task automatic test_class_out_of_credit();
    int count_start[VCS];
    int count_end  [VCS];
    reset_dut();
    wait_cycles(50);
    req_stall[1] = 1'b1;
    start_random(messages);
    wait_cycles(2000);
    count_start = received[1];
    if (g_side_credit(0, VC_REQ) != 0) fail("sender still has REQ credits during the stall");
    wait_cycles(2000);
    count_end = received[1];
    if (count_end[VC_REQ] != count_start[VC_REQ]) fail("REQ delivered during the stall");
    for (int v = VC_SNP; v < VCS; v++) begin
      if (count_end[v] - count_start[v] < 100) begin
        fail($sformatf(
             "VC %0d stalled behind REQ: %0d delivered in 2000 cycles",
             v,
             count_end[v] - count_start[v]
             ));
      end
    end
    $display("during the REQ stall: SNP %0d RSP %0d DAT %0d delivered",
             count_end[VC_SNP] - count_start[VC_SNP], count_end[VC_RSP] - count_start[VC_RSP],
             count_end[VC_DAT] - count_start[VC_DAT]);
    req_stall[1] = 1'b0;
    drain(max_cycles);
    final_checks();
  endtask

  task automatic test_crc_vectors();
    logic [CRC_MSG_W-1:0] msg;
    logic [71:0] check_string;
    // reference check value of CRC-16 with this polynomial and initial value
    check_string = "123456789";
    if (crc_serial(CRC_MSG_W'(check_string), 72) != 16'h29B1) begin
      fail("serial reference CRC of 123456789 is not 29B1");
    end
    for (int n = 0; n < 3000; n++) begin
      if (n == 0) msg = '0;
      else if (n == 1) msg = '1;
      else if (n < 2 + CRC_MSG_W) msg = CRC_MSG_W'(1) << (n - 2);
      else for (int w = 0; w < CRC_MSG_W / 32; w++) msg[w*32+:32] = $urandom;
      crc_message = msg;
      #1;
      if (crc_result != crc_serial(msg, CRC_MSG_W)) begin
        fail($sformatf("CRC of %h: %h, reference %h", msg, crc_result, crc_serial(msg, CRC_MSG_W)));
      end
    end
  endtask

  task automatic test_pack_three();
    rate_hdr = 100;
    link_up_delay = 300;
    reset_dut();
    // queued before link up, so credits and headers meet at once
    for (int v = 0; v < HDR_VCS; v++) begin
      for (int i = 0; i < 3; i++) queue_hdr(0, v, random_msg(v, 1'b0));
    end
    wait_cycles(800);
    queue_hdr(0, VC_REQ, random_msg(VC_REQ, 1'b0));
    queue_hdr(0, VC_SNP, random_msg(VC_SNP, 1'b0));
    queue_hdr(0, VC_RSP, random_msg(VC_RSP, 1'b0));
    drain(20000);
    final_checks();
    for (int v = 0; v < HDR_VCS; v++) begin
      if (flits_three_same[0][v] < 1) fail($sformatf("no flit with three VC %0d headers", v));
    end
    if (flits_three_mixed[0] < 1) fail("no flit with one header of each VC");
    $display("flits by header count %p, mixed %0d", flits_by_headers[0], flits_three_mixed[0]);
  endtask

  task automatic test_bi_hold();
    link_msg_t lone, group[3], rider, plain, with_rider;
    bi_timeout_cfg = 40;
    rate_hdr = 100;
    reset_dut();
    wait_cycles(600);
    // one back-invalidation alone waits for the time-out
    lone = random_msg(VC_SNP, 1'b1);
    queue_hdr(0, VC_SNP, lone);
    wait_cycles(200);
    // three back-to-back share one flit at once
    for (int i = 0; i < 3; i++) begin
      group[i] = random_msg(VC_SNP, 1'b1);
      queue_hdr(0, VC_SNP, group[i]);
    end
    wait_cycles(200);
    // one rides with a request that comes later
    rider = random_msg(VC_SNP, 1'b1);
    queue_hdr(0, VC_SNP, rider);
    wait_cycles(8);
    with_rider = random_msg(VC_REQ, 1'b0);
    queue_hdr(0, VC_REQ, with_rider);
    wait_cycles(200);
    // an ordinary snoop is not held
    plain = random_msg(VC_SNP, 1'b0);
    queue_hdr(0, VC_SNP, plain);
    drain(20000);
    final_checks();
    check_delay("lone", VC_SNP, lone.addr, bi_timeout_cfg, bi_timeout_cfg + 6, 1);
    for (int i = 0; i < 3; i++) check_delay("group", VC_SNP, group[i].addr, 0, 8, 3);
    check_delay("rider", VC_SNP, rider.addr, 8, 16, 2);
    check_delay("plain", VC_SNP, plain.addr, 0, 6, 1);
  endtask

  task automatic check_delay(string name, int vc, line_addr_t addr, int low, int high, int size);
    int delay;
    if (!header_delay[0][vc].exists(addr)) begin
      fail($sformatf("%s: header never seen on the wire", name));
      return;
    end
    delay = header_delay[0][vc][addr];
    $display("%s: %0d cycles from accept to wire, flit of %0d headers", name, delay,
             header_flit_size[0][addr]);
    if (delay < low || delay > high)
      fail($sformatf("%s: delay %0d not in [%0d, %0d]", name, delay, low, high));
    if (header_flit_size[0][addr] != size)
      fail($sformatf("%s: flit of %0d headers, expected %0d", name, header_flit_size[0][addr], size
           ));
  endtask

  task automatic test_replay(int expect_class);
    test_random();
    if (expect_class >= 0 && injected[0][expect_class] + injected[1][expect_class] == 0) begin
      fail($sformatf("no error was injected on flit class %0d", expect_class));
    end
    if (expect_class != CLASS_IDLE && err_rate > 0 && replayed[0] + replayed[1] == 0) begin
      fail("no flit was replayed");
    end
    if (drop_rate > 0 && dropped[0] + dropped[1] == 0) fail("no flit was dropped");
  endtask

  // Bursts whose last flit is lost whole, so no gap or bad CRC shows it. The
  // last flit is data, a control flit with headers or a credit flit, by round.
  task automatic test_drop_last();
    reset_dut();
    wait_cycles(400);
    inject_on = 1'b1;
    for (int round = 0; round < 60; round++) begin
      case (round % 3)
        0: to_generate[0][VC_DAT] = 2 * $urandom_range(1, 6);
        1: to_generate[0][$urandom_range(0, HDR_VCS-1)] = $urandom_range(1, 7);
        default: to_generate[1][VC_RSP] = $urandom_range(1, 7);
      endcase
      traffic_on = 1'b1;
      drain(5000);
      inject_on = 1'b1;
      wait_cycles($urandom_range(0, 150));
    end
    inject_on = 1'b0;
    wait_cycles(500);
    final_checks();
    $display("last flits dropped, side 0: data %0d control %0d credit %0d, side 1: credit %0d",
             dropped_last[0][CLASS_DATA], dropped_last[0][CLASS_CONTROL],
             dropped_last[0][CLASS_CREDIT], dropped_last[1][CLASS_CREDIT]);
    for (int c = CLASS_CONTROL; c < CLASSES; c++) begin
      if (drop_last_mask[c] && c != CLASS_LINK && dropped_last[0][c] == 0) begin
        fail($sformatf("no last flit of class %0d dropped", c));
      end
    end
    if (replayed[0] == 0) fail("no flit was resent");
  endtask

  // Saturating one-way data: every slot of the sender must carry a new data flit.
  task automatic test_saturation(logic with_bi, int target_percent);
    int percent;
    reset_dut();
    rate_dat = 100;
    rate_hdr = 100;
    backpressure = 0;
    to_generate[0][VC_DAT] = 2 * messages;
    if (with_bi) to_generate[0][VC_SNP] = 0;
    traffic_on = 1'b1;
    fork
      begin
        // one back-invalidation per line, as in the evicting steady state
        if (with_bi) begin
          while (to_generate[0][VC_DAT] > 0) begin
            @(posedge clk);
            if (tx_dat_valid[0] && tx_dat_ready[0] && tx_dat[0].beat) begin
              queue_hdr(0, VC_SNP, random_msg(VC_SNP, 1'b1));
            end
          end
        end
      end
    join_none
    wait_cycles(1000);
    window_on = 1'b1;
    wait_cycles(20000);
    window_on = 1'b0;
    percent   = (100 * window_useful[0]) / window_slots[0];
    $display("side 0: %0d useful of %0d slots (%0d.%0d %%), %0d other flits", window_useful[0],
             window_slots[0], percent, ((1000 * window_useful[0]) / window_slots[0]) % 10,
             window_data_bubbles[0]);
    if (100 * window_useful[0] < target_percent * window_slots[0]) begin
      fail($sformatf("slot efficiency below %0d %%", target_percent));
    end
    // the back-invalidations must keep pace with the lines, not wait behind them
    if (with_bi) begin
      $display("side 0: %0d headers for %0d lines in the window", window_headers[0],
               window_useful[0] / 2);
      if (100 * window_headers[0] < 95 * (window_useful[0] / 2)) begin
        fail("back-invalidation headers fell behind the data");
      end
    end
    to_generate[0][VC_DAT] = 0;
    drain(20000);
    final_checks();
  endtask

  task automatic test_replay_limit();
    replay_limit_cfg = 2;
    reset_dut();
    wait_cycles(50);
    start_random(100000);
    wait_cycles(1500);
    @(negedge clk);
    corrupt_all_from[0] = int'(cycle);
    watched_seq = next_new_seq[0];
    watched_from = cycle;
    while (!fatal[0] && cycle < corrupt_all_from[0] + 5000) @(posedge clk);
    // Every replay starts at the first corrupted flit, so it is resent once
    // per replay within the limit, and the replay after them is refused.
    if (!fatal[0]) begin
      fail("no fatal error after the replay limit");
    end else begin
      $display("fatal after %0d resends of seq %0d, %0d replay requests received",
               watched_resends, watched_seq, good_replay_requests[0]);
      if (watched_resends != replay_limit_cfg) begin
        fail($sformatf(
             "fatal after %0d resends of the oldest flit, expected %0d",
             watched_resends,
             replay_limit_cfg
             ));
      end
    end
    wait_cycles(20);
    if (err_count[0][ERR_REPLAY_LIMIT] != 1) fail("no ERR_REPLAY_LIMIT event");
    if (fatal[1]) fail("the receiving side went fatal");
    for (int i = 0; i < 200; i++) begin
      @(posedge clk);
      if (phy_tx_valid[0]) fail("flit sent after the fatal error");
    end
  endtask

  // Every flit of side 0 toward side 1 fails its check from the start of a
  // burst, so side 0 goes fatal at its replay limit and then sends nothing.
  // Side 1 has nothing unacknowledged and must give up on the awaited replay
  // after REPLAY_LIMIT + 1 requests, within Tdetect of side 0's error.
  task automatic test_replay_await_limit();
    longint fatal_at[SIDES];
    longint start;
    int bound;
    int requests_before;
    bound = 9 * (112 + 64 + 2 * latency + 16);
    fatal_at = '{-1, -1};
    reset_dut();
    wait_cycles(300);
    to_generate[0][VC_REQ] = 20;
    traffic_on = 1'b1;
    drain(20000);
    @(negedge clk);
    start = cycle;
    corrupt_all_from[0] = int'(cycle);
    requests_before = replay_requests_sent[1];
    to_generate[0][VC_DAT] = 16;
    while (fatal != '1 && cycle < start + 4 * bound) begin
      @(posedge clk);
      for (int s = 0; s < SIDES; s++) begin
        if (fatal[s] && fatal_at[s] < 0) fatal_at[s] = cycle;
      end
    end
    wait_cycles(5);
    $display("fatal side 0 at +%0d, side 1 at +%0d cycles, side 1 sent %0d replay requests",
             fatal_at[0] - start, fatal_at[1] - start, replay_requests_sent[1] - requests_before);
    if (fatal_at[0] < 0 || err_count[0][ERR_REPLAY_LIMIT] != 1) begin
      fail("side 0 did not fail by its replay limit");
    end
    if (fatal_at[1] < 0) begin
      fail("side 1 never gave up on the awaited replay");
    end else begin
      if (err_count[1][ERR_REPLAY_LIMIT] != 1 || err_count[1][ERR_LINK_DOWN] != 0) begin
        fail("side 1 did not log exactly one ERR_REPLAY_LIMIT");
      end
      if (fatal_at[0] >= 0 && fatal_at[1] - fatal_at[0] > bound) begin
        fail($sformatf("side 1 fatal %0d cycles after side 0, Tdetect %0d",
                       fatal_at[1] - fatal_at[0], bound));
      end
      if (replay_requests_sent[1] - requests_before != replay_limit_cfg + 1) begin
        fail($sformatf("side 1 sent %0d replay requests without a good flit, expected %0d",
                       replay_requests_sent[1] - requests_before, replay_limit_cfg + 1));
      end
      if (last_good_cycle[1] > start + latency) fail("a good flit reached side 1");
    end
    for (int i = 0; i < 300; i++) begin
      @(posedge clk);
      if (phy_tx_valid != '0) fail("flit sent after the fatal error");
    end
  endtask

  // A lost idle flit on a quiet link leaves side 1 awaiting a flit that was
  // never sent. It keeps asking, and the good idle flits that arrive keep the
  // link from going fatal.
  task automatic test_replay_await_quiet();
    int requests_before;
    reset_dut();
    wait_cycles(300);
    start_random(50);
    drain(50000);
    wait_cycles(200);
    requests_before = replay_requests_sent[1];
    corrupt_next[0] = 1;
    wait_cycles(4 * (replay_limit_cfg + 2) * 128);
    $display("side 1 sent %0d replay requests on the quiet link",
             replay_requests_sent[1] - requests_before);
    if (replay_requests_sent[1] - requests_before <= replay_limit_cfg + 1) begin
      fail("side 1 stopped asking before the limit could be reached");
    end
    if (fatal != '0) fail("a replay awaited on a live link made it fatal");
    start_random(50);
    drain(50000);
    final_checks();
  endtask

  // The first flits after link-up fail their check, so side 1 asks for
  // sequence number 0 with ack 127.
  task automatic test_replay_request_zero();
    corrupt_next[0] = 3;
    reset_dut();
    wait_cycles(300);
    if (replay_requests_zero[1] == 0) fail("side 1 sent no replay request for 0");
    start_random(messages);
    drain(max_cycles);
    final_checks();
    $display("replay requests for 0 from side 1: %0d", replay_requests_zero[1]);
  endtask

  // Every flit of side 0 toward side 1 is lost whole, while side 1's flits
  // still reach side 0. Side 1 sees no bad or out-of-order flit and awaits
  // nothing, so only its receive time-out can end the link. It must go fatal
  // (REPLAY_LIMIT + 2) x 128 cycles after the later of its last good flit and
  // the start of the silence it may not count (link-up, the end of an exit),
  // and within Tdetect of side 0's error when that comes first. The loss
  // starts in mid-traffic (mode 0), before link-up (1) or during sleep (2).
  // In mode 3 nothing is lost, but phy_link_up falls at side 0 alone, which
  // then goes fatal and sends nothing. Side 1 must then follow within
  // (REPLAY_LIMIT + 2) x 128 + L + 16 cycles of side 0's error.
  task automatic test_far_silent(int mode);
    longint fatal_at[SIDES];
    longint start;
    longint origin;
    int requests_before;
    int timeout;
    int detect;
    timeout = (replay_limit_cfg + 2) * 128;
    detect = 9 * (112 + 64 + 2 * latency + 16);
    fatal_at = '{-1, -1};
    if (mode == 1) lose_all_from[0] = 0;
    reset_dut();
    if (mode == 1) begin
      wait (link_up[1]);
      start = cycle;
    end else begin
      wait_cycles(300);
      start_random(20);
      drain(20000);
      if (mode == 2) begin
        wait_phy(PHY_LOW, PM_SLEEP, 5000, "sleep before the loss");
        wait_cycles(20);
      end
      @(negedge clk);
      start = cycle;
      if (mode == 3) link_up[0] = 1'b0;
      else lose_all_from[0] = cycle;
    end
    requests_before = replay_requests_sent[1];
    to_generate[0][VC_DAT] = 4;
    traffic_on = 1'b1;
    while (fatal[1] == 1'b0 && cycle < start + 8 * timeout + 4 * detect) begin
      @(posedge clk);
      for (int s = 0; s < SIDES; s++) begin
        if (fatal[s] && fatal_at[s] < 0) fatal_at[s] = cycle;
      end
    end
    wait_cycles(5);
    origin = last_good_cycle[1] > start ? last_good_cycle[1] : start;
    if (mode == 2) origin = exit_end_cycle > origin ? exit_end_cycle : origin;
    $display("fatal from the loss on: side 0 %s, side 1 %s cycles, side 1 silent from +%0d, %0d flits lost",
             fatal_at[0] < 0 ? "never" : $sformatf("+%0d", fatal_at[0] - start),
             fatal_at[1] < 0 ? "never" : $sformatf("+%0d", fatal_at[1] - start), origin - start,
             lost[0]);
    if (mode == 2 && exit_end_cycle < start) fail("the link did not leave sleep after the loss");
    if (fatal_at[1] < 0) begin
      fail("side 1 never went fatal");
    end else begin
      if (err_count[1][ERR_REPLAY_LIMIT] != 1 || err_count[1][ERR_LINK_DOWN] != 0) begin
        fail("side 1 did not log exactly one ERR_REPLAY_LIMIT");
      end
      if (fatal_at[1] - origin < timeout || fatal_at[1] - origin > timeout + 8) begin
        fail($sformatf("side 1 fatal %0d cycles into its silence, receive time-out %0d",
                       fatal_at[1] - origin, timeout));
      end
      if (replay_limit_cfg == 8 && fatal_at[0] >= 0 && fatal_at[1] - fatal_at[0] > detect) begin
        fail($sformatf("side 1 fatal %0d cycles after side 0, Tdetect %0d",
                       fatal_at[1] - fatal_at[0], detect));
      end
    end
    if (replay_requests_sent[1] != requests_before) begin
      fail("side 1 asked for a replay, so the loss was not silent");
    end
    if (mode == 3) begin
      if (err_count[0][ERR_LINK_DOWN] != 1) fail("side 0 logged no ERR_LINK_DOWN");
      if (fatal_at[0] < 0 || fatal_at[1] - fatal_at[0] > timeout + latency + 16) begin
        fail($sformatf("side 1 fatal %0d cycles after side 0, bound %0d", fatal_at[1] - fatal_at[0],
                       timeout + latency + 16));
      end
    end else if (lost[0] == 0) begin
      fail("no flit of side 0 was lost");
    end
    for (int i = 0; i < 300 && fatal_at[1] >= 0; i++) begin
      @(posedge clk);
      if (phy_tx_valid[1]) fail("side 1 sent a flit after the fatal error");
    end
  endtask

  task automatic test_link_down();
    reset_dut();
    wait_cycles(50);
    start_random(100000);
    wait_cycles(1000);
    @(negedge clk);
    link_up = '0;
    wait_cycles(5);
    for (int s = 0; s < SIDES; s++) begin
      if (!fatal[s]) fail($sformatf("side %0d: no fatal error on link down", s));
      if (err_count[s][ERR_LINK_DOWN] != 1) fail($sformatf("side %0d: no ERR_LINK_DOWN", s));
    end
    link_up = '1;
    for (int i = 0; i < 200; i++) begin
      @(posedge clk);
      if (phy_tx_valid != '0) fail("flit sent after the fatal error");
    end
  endtask

  task automatic test_isolated();
    isolated = '1;
    reset_dut();
    start_random(50);
    for (int i = 0; i < 2000; i++) begin
      @(posedge clk);
      if (phy_tx_valid != '0) fail("flit sent while isolated");
    end
    if (fatal != '0) fail("fatal while isolated");
  endtask


  // ---------------------------------------------------------------------------
  // POWER STATE TESTS
  // ---------------------------------------------------------------------------
  // The power manager registers its address decode of fab_req_in once before
  // the wake reaches the link, so the fabric port takes 1 of the 8 cycles.
  localparam int FABRIC_SHARE = 1;

  // Coverage of internal events, read from the RTL. Pass or fail comes from
  // the wire and PHY monitors.
  int uncommits = 0;  // a committed end returned to active before entry
  int req_while_replay_awaited = 0;  // request sent while the own receiver awaits a replay
  int req_while_replay_running = 0;  // request received while this end resends a replay

  for (genvar g = 0; g < SIDES; g++) begin : g_pm_cover
    always @(posedge clk) begin
      if (rst_n) begin
        if (g_side[g].u_link.pm_fsm == 3'd3 && g_side[g].u_link.pm_fsm_next == 3'd5 &&
            !phy_wake[g]) begin
          uncommits++;
        end
        if (g_side[g].u_link.own_set && g_side[g].u_link.pm_fsm_next == 3'd1 &&
            g_side[g].u_link.u_rx.replay_pending) begin
          req_while_replay_awaited++;
        end
        if (g_side[g].u_link.rx_pm_req && g_side[g].u_link.u_tx.u_replay.replay_active) begin
          req_while_replay_running++;
        end
      end
    end
  end

  // HANDSHAKE FLIT MONITOR
  // The link's power state gives the scope, the wire gives the flits. While an
  // end requests or withdraws, its flit is resent at least every 128 cycles
  // (plus a replay of the whole buffer), a withdrawal leaves before any new
  // sequenced flit, and a good LCTL_PM_WAKE that reaches an end in normal
  // operation is answered with LCTL_PM_NAK(PM_ACTIVE).
  localparam int RESEND_BOUND = 128 + REPLAY_DEPTH + 8;
  localparam int ANSWER_BOUND = REPLAY_DEPTH + 16;
  longint own_flit_due[SIDES] = '{-1, -1};
  logic [SIDES-1:0] withdrawal_owed = '0;
  longint answer_due[SIDES] = '{-1, -1};
  logic [2:0] pm_fsm_seen[SIDES];

  function automatic logic normal_state(logic [2:0] state);
    return state == 3'd0 || state == 3'd1 || state == 3'd2;
  endfunction

  always @(posedge clk) begin
    logic [2:0] state;
    flit_t flit;
    for (int s = 0; s < SIDES; s++) begin
      state = s == 0 ? g_side[0].u_link.pm_fsm : g_side[1].u_link.pm_fsm;
      flit  = phy_tx_flit[s];
      if (!rst_n || fatal[s] || !link_up[s]) begin
        own_flit_due[s] = -1;
        withdrawal_owed[s] = 1'b0;
        answer_due[s] = -1;
      end else begin
        // own request or withdrawal
        if (state != pm_fsm_seen[s] && (state == 3'd1 || state == 3'd2)) begin
          own_flit_due[s] = cycle + RESEND_BOUND;
        end
        if (state != 3'd1 && state != 3'd2) own_flit_due[s] = -1;
        if (state == 3'd2 && pm_fsm_seen[s] == 3'd1) withdrawal_owed[s] = 1'b1;
        if (state != 3'd2) withdrawal_owed[s] = 1'b0;
        if (phy_tx_valid[s] && flit.trailer.kind == FLIT_LINK &&
            flit.trailer.kind_field[2:0] == (state == 3'd2 ? LCTL_PM_WAKE : LCTL_PM_REQ) &&
            own_flit_due[s] >= 0) begin
          own_flit_due[s] = cycle + RESEND_BOUND;
        end
        if (own_flit_due[s] >= 0 && cycle > own_flit_due[s]) begin
          fail($sformatf("side %0d: no %s for %0d cycles in power state %0d", s,
                         state == 3'd2 ? "LCTL_PM_WAKE" : "LCTL_PM_REQ", RESEND_BOUND, state));
          own_flit_due[s] = -1;
        end
        if (phy_tx_valid[s] && flit.trailer.kind == FLIT_LINK &&
            flit.trailer.kind_field[2:0] == LCTL_PM_WAKE) begin
          withdrawal_owed[s] = 1'b0;
        end
        if (phy_tx_valid[s] && withdrawal_owed[s] &&
            (flit.trailer.kind == FLIT_DATA || flit.trailer.kind == FLIT_CONTROL) &&
            flit.trailer.seq == next_new_seq[s]) begin
          fail($sformatf("side %0d: new sequenced flit before its withdrawal was sent", s));
          withdrawal_owed[s] = 1'b0;
        end

        // answer to a withdrawal of the peer
        if (wake_received_cycle[s] == cycle - 1 && normal_state(state)) begin
          answer_due[s] = cycle + ANSWER_BOUND;
        end
        if (!normal_state(state)) answer_due[s] = -1;
        if (phy_tx_valid[s] && flit.trailer.kind == FLIT_LINK &&
            flit.trailer.kind_field[2:0] == LCTL_PM_NAK && flit.payload[1:0] == PM_ACTIVE) begin
          answer_due[s] = -1;
        end
        if (answer_due[s] >= 0 && cycle > answer_due[s]) begin
          fail($sformatf("side %0d: LCTL_PM_WAKE not answered with LCTL_PM_NAK(PM_ACTIVE)", s));
          answer_due[s] = -1;
        end
      end
      pm_fsm_seen[s] = state;
    end
  end

  // Waits until the PHY reaches a state, or fails after limit cycles.
  task automatic wait_phy(int state, pm_state_e target, int limit, string what);
    int waited;
    waited = 0;
    while (!(phy_state == state && (state != PHY_LOW || phy_target == target))) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf("%s: PHY not in the expected state after %0d cycles", what, limit));
        return;
      end
    end
  endtask

  // A burst of random traffic on both sides, waited out to the end.
  task automatic pm_burst(int per_vc, int limit);
    start_random(per_vc);
    drain(limit);
  endtask

  function automatic int pm_flit_total(int ctl);
    return pm_flits[0][ctl] + pm_flits[1][ctl];
  endfunction

  function automatic void show_pm();
    $display("PHY entries standby %0d sleep %0d", pm_entries[PM_STANDBY], pm_entries[PM_SLEEP]);
    for (int s = 0; s < SIDES; s++) begin
      $display(
          "side %0d handshake flits REQ %0d ACK %0d NAK %0d WAKE %0d, corrupted %0d %0d %0d %0d",
          s, pm_flits[s][LCTL_PM_REQ], pm_flits[s][LCTL_PM_ACK], pm_flits[s][LCTL_PM_NAK],
          pm_flits[s][LCTL_PM_WAKE], pm_corrupted[s][LCTL_PM_REQ], pm_corrupted[s][LCTL_PM_ACK],
          pm_corrupted[s][LCTL_PM_NAK], pm_corrupted[s][LCTL_PM_WAKE]);
    end
  endfunction

  // Side 0 gets an RSP while both ends are committed to sleep, so it exits
  // right after its own entry acknowledgement. With ack_skew set, side 1 sees
  // phy_wake before its acknowledgement and goes from the commit straight to
  // the exit. Neither end may time out during the exit.
  task automatic test_pm_ack_skew();
    longint low_at;
    longint side1_acked_at;
    longint side1_exit_at;
    int waited;
    reset_dut();

    waited = 0;
    while (!(phy_state == PHY_ENTER && phy_target == PM_SLEEP)) begin
      @(posedge clk);
      if (++waited > 5000) begin
        fail("no sleep entry");
        return;
      end
    end
    queue_hdr(0, VC_RSP, random_msg(VC_RSP, 1'b0));
    traffic_on = 1'b1;
    wait_phy(PHY_LOW, PM_SLEEP, SLEEP_ENTRY + 4, "sleep entry with work queued");
    low_at = cycle;

    // side 1's view of the entry at its own ports
    side1_acked_at = -1;
    side1_exit_at = -1;
    while (side1_exit_at < 0 && cycle - low_at < 1000) begin
      if (phy_pm_req[1] == PM_SLEEP && phy_pm_ack[1] && side1_acked_at < 0) side1_acked_at = cycle;
      @(posedge clk);
      if (phy_pm_req[1] == PM_ACTIVE) side1_exit_at = cycle;
    end
    $display("PHY low at %0d, side 1 acknowledged at %0d, requested active at %0d, %0d flits dropped",
             low_at, side1_acked_at, side1_exit_at, held_flits);
    if (side1_exit_at < 0) fail("side 1 did not start an exit");
    if (ack_skew > 0 && side1_acked_at >= 0) fail("side 1 saw its entry acknowledgement");
    if (ack_skew > 0 && held_flits == 0) fail("side 1 sent nothing before its acknowledgement");
    if (ack_skew == 0 && side1_acked_at < 0) fail("side 1 never saw its entry acknowledgement");

    drain(sleep_exit_time + 2000);
    if (exit_end_cycle <= low_at) fail("the exit did not end");
    $display("exit ended at %0d, %0d cycles after the entry", exit_end_cycle,
             exit_end_cycle - low_at);
    final_checks();
  endtask

  // Idle entry to standby, promotion to sleep, exits by traffic from either
  // side, and CTRL.pm_enable cleared while asleep.
  task automatic test_pm_enter_exit();
    int entries_before;
    reset_dut();
    wait_phy(PHY_LOW, PM_STANDBY, 400, "first standby");
    wait_phy(PHY_LOW, PM_SLEEP, 2000, "promotion to sleep");
    for (int round = 0; round < 4; round++) begin
      // a side that is asleep wakes for traffic of its own or of its peer
      if (round % 2 == 0) to_generate[round/2][VC_REQ] = 5;
      else start_random(50 + 50 * round);
      traffic_on = 1'b1;
      drain(50000);
      wait_phy(PHY_LOW, PM_SLEEP, 3000, $sformatf("sleep after round %0d", round));
    end
    if (pm_entries[PM_STANDBY] < 5) fail("standby entered fewer than 5 times");
    // one standby per quiet period, then the promotion to sleep
    if (pm_entries[PM_STANDBY] > pm_entries[PM_SLEEP] + 1) fail("standby entered repeatedly");
    if (pm_entries[PM_SLEEP] < 5) fail("sleep entered fewer than 5 times");
    // CTRL.pm_enable = 0 wakes the link and keeps it active
    pm_on = 0;
    wait_phy(PHY_ACTIVE, PM_ACTIVE, SLEEP_EXIT + 20, "wake on pm_enable cleared");
    entries_before = pm_entries[PM_STANDBY] + pm_entries[PM_SLEEP];
    for (int i = 0; i < 3000; i++) begin
      @(posedge clk);
      if (phy_pm_req[0] != PM_ACTIVE || phy_pm_req[1] != PM_ACTIVE) begin
        fail("low power requested with pm_enable cleared");
        break;
      end
    end
    if (pm_entries[PM_STANDBY] + pm_entries[PM_SLEEP] != entries_before) begin
      fail("PHY entered a low power state with pm_enable cleared");
    end
    final_checks();
    show_pm();
  endtask

  // The responder declines while it holds entries, the initiator withdraws
  // before the acknowledgement arrives and after the responder committed.
  task automatic test_pm_abort();
    int naks;
    int wakes;
    int entries;
    reset_dut();
    wait_phy(PHY_LOW, PM_STANDBY, 400, "first standby");

    // NAK: side 1 holds entries, so every request of side 0 is declined
    to_generate[0][VC_REQ] = 3;
    traffic_on = 1'b1;
    drain(20000);
    hold_force[1] = 1'b1;
    entries = pm_entries[PM_STANDBY] + pm_entries[PM_SLEEP];
    naks = pm_flits[1][LCTL_PM_NAK];
    wait_cycles(1500);
    if (pm_flits[1][LCTL_PM_NAK] == naks) fail("side 1 held entries and sent no NAK");
    if (pm_entries[PM_STANDBY] + pm_entries[PM_SLEEP] != entries) begin
      fail("PHY entered while side 1 held entries");
    end
    hold_force[1] = 1'b0;
    wait_phy(PHY_LOW, PM_SLEEP, 3000, "sleep after the hold");

    // WAKE before the acknowledgement: work on the initiator right after its request
    for (int round = 0; round < 6; round++) begin
      int side;
      longint req_at[SIDES];
      longint ack_at[SIDES];
      side = round % 2;
      to_generate[side][VC_REQ] = 2;
      traffic_on = 1'b1;
      drain(20000);
      hold_force[1-side] = 1'b1;  // the peer declines, so this side keeps requesting
      wait_cycles(200);
      req_at = '{pm_flit_cycle[0][LCTL_PM_REQ], pm_flit_cycle[1][LCTL_PM_REQ]};
      hold_force[1-side] = 1'b0;
      while (pm_flit_cycle[0][LCTL_PM_REQ] == req_at[0] &&
             pm_flit_cycle[1][LCTL_PM_REQ] == req_at[1]) begin
        @(posedge clk);
      end
      // rounds 3 to 5 wait for the acknowledgement to be on its way
      if (round >= 3) begin
        ack_at = '{pm_flit_cycle[0][LCTL_PM_ACK], pm_flit_cycle[1][LCTL_PM_ACK]};
        for (int i = 0; i < 200; i++) begin
          @(posedge clk);
          if (pm_flit_cycle[0][LCTL_PM_ACK] != ack_at[0] ||
              pm_flit_cycle[1][LCTL_PM_ACK] != ack_at[1]) begin
            break;
          end
        end
      end
      queue_hdr(0, VC_RSP, random_msg(VC_RSP, 1'b0));
      queue_hdr(1, VC_RSP, random_msg(VC_RSP, 1'b0));
      drain(20000);
    end
    if (pm_flit_total(LCTL_PM_WAKE) == 0) fail("no withdrawal (LCTL_PM_WAKE) was sent");
    if (uncommits == 0) fail("no committed responder returned to active");
    wait_phy(PHY_LOW, PM_SLEEP, 3000, "sleep at the end");
    final_checks();
    show_pm();
    $display("committed responders returned to active: %0d", uncommits);
  endtask

  // Rounds of traffic, holds and withdrawals with one handshake flit kind
  // corrupted at a time. The link must sleep or stay active, never go fatal,
  // and deliver everything.
  // One corrupted flit of a kind in a quiet link: the resend after 128
  // cycles must complete the handshake within the bound below.
  task automatic pm_directed_crc(int kind);
    int entries;
    int bound;
    int corrupted;
    bound = 2 * 128 + 8 * latency + standby_idle_cfg + 100;
    // both ends hold entries until the flit to corrupt is armed
    hold_force = '1;
    pm_burst(5, 20000);
    wait_phy(PHY_ACTIVE, PM_ACTIVE, 1000, "directed handshake error");
    entries   = pm_entries[PM_STANDBY] + pm_entries[PM_SLEEP];
    corrupted = pm_corrupted[0][kind] + pm_corrupted[1][kind];
    if (kind != LCTL_PM_WAKE) pm_err_next[kind] = 1;
    hold_force[0] = 1'b0;
    if (kind != LCTL_PM_NAK) hold_force[1] = 1'b0;
    case (kind)
      LCTL_PM_REQ, LCTL_PM_ACK: begin
        for (int i = 0; i < bound && pm_entries[PM_STANDBY] + pm_entries[PM_SLEEP] == entries; i++)
        @(posedge clk);
        if (pm_entries[PM_STANDBY] + pm_entries[PM_SLEEP] == entries) begin
          fail($sformatf(
               "no entry within %0d cycles after one corrupted %s", bound, link_ctl_e'(kind)));
        end
      end
      LCTL_PM_NAK: begin
        wait_cycles(bound);
        if (pm_entries[PM_STANDBY] + pm_entries[PM_SLEEP] != entries) begin
          fail("entry while side 1 declined, after a corrupted NAK");
        end
        hold_force[1] = 1'b0;
        for (int i = 0; i < bound && pm_entries[PM_STANDBY] + pm_entries[PM_SLEEP] == entries; i++)
        @(posedge clk);
        if (pm_entries[PM_STANDBY] + pm_entries[PM_SLEEP] == entries) begin
          fail($sformatf("no entry within %0d cycles after the decline ended", bound));
        end
      end
      default: begin
        // Both ends request at about the same time and side 0, the lower
        // socket, wins. It withdraws once side 1 has acknowledged, and its
        // WAKE is lost.
        longint ack_at;
        ack_at = pm_flit_cycle[1][LCTL_PM_ACK];
        for (int i = 0; i < bound && pm_flit_cycle[1][LCTL_PM_ACK] == ack_at; i++) @(posedge clk);
        if (pm_flit_cycle[1][LCTL_PM_ACK] == ack_at) fail("side 1 did not acknowledge");
        pm_err_next[kind] = 1;
        queue_hdr(0, VC_RSP, random_msg(VC_RSP, 1'b0));
        drain(bound);
      end
    endcase
    if (pm_corrupted[0][kind] + pm_corrupted[1][kind] == corrupted) begin
      fail($sformatf("the directed %s flit was not corrupted", link_ctl_e'(kind)));
    end
    pm_err_next[kind] = 0;
  endtask

  task automatic test_pm_handshake_crc();
    int kinds[4] = '{LCTL_PM_REQ, LCTL_PM_ACK, LCTL_PM_NAK, LCTL_PM_WAKE};
    int entries_start;
    reset_dut();
    wait_cycles(300);
    foreach (kinds[k]) pm_directed_crc(kinds[k]);
    pm_err_rate = 2;
    foreach (kinds[k]) begin
      pm_err_ctl = 1 << kinds[k];
      entries_start = pm_entries[PM_STANDBY] + pm_entries[PM_SLEEP];
      for (int round = 0; round < 80; round++) begin
        int side;
        if (round >= 12 && pm_corrupted[0][kinds[k]] + pm_corrupted[1][kinds[k]] >= 3) break;
        side = $urandom_range(0, 1);
        case (round % 4)
          0: pm_burst(20, 50000);
          1: begin
            // a decline
            hold_force[side] = 1'b1;
            wait_cycles(400);
            hold_force[side] = 1'b0;
          end
          2: begin
            // a withdrawal
            longint sent_at;
            sent_at = pm_flit_cycle[side][LCTL_PM_REQ];
            hold_force[1-side] = 1'b1;
            for (int i = 0; i < 400 && pm_flit_cycle[side][LCTL_PM_REQ] == sent_at; i++) begin
              @(posedge clk);
              if (i == 100) hold_force[1-side] = 1'b0;
            end
            hold_force[1-side] = 1'b0;
            wait_cycles($urandom_range(0, 2 * latency));
            queue_hdr(side, VC_RSP, random_msg(VC_RSP, 1'b0));
            drain(20000);
          end
          default: wait_cycles($urandom_range(100, 1500));
        endcase
      end
      wait_cycles(3000);
      $display("kind %s: %0d corrupted, %0d entries", link_ctl_e'(kinds[k]),
               pm_corrupted[0][kinds[k]] + pm_corrupted[1][kinds[k]],
               pm_entries[PM_STANDBY] + pm_entries[PM_SLEEP] - entries_start);
      if (pm_corrupted[0][kinds[k]] + pm_corrupted[1][kinds[k]] == 0) begin
        fail($sformatf("no %s flit was corrupted", link_ctl_e'(kinds[k])));
      end
      if (pm_entries[PM_STANDBY] + pm_entries[PM_SLEEP] == entries_start) begin
        fail($sformatf("the link never entered with %s flits corrupted", link_ctl_e'(kinds[k])));
      end
    end
    pm_err_rate = 0;
    pm_burst(50, 50000);
    final_checks();
    show_pm();
  endtask

  // Bursts of random traffic with gaps of random length, holds on either
  // side, and bit errors on every flit kind, the handshake flits included.
  task automatic test_pm_random();
    reset_dut();
    wait_cycles(300);
    inject_on   = 1'b1;
    pm_err_ctl  = '1;
    pm_err_rate = err_rate;
    for (int round = 0; round < 30; round++) begin
      start_random($urandom_range(1, 40));
      if ($urandom_range(0, 3) == 0) hold_force[$urandom_range(0, 1)] = 1'b1;
      drain(50000);
      inject_on = 1'b1;
      wait_cycles($urandom_range(0, 600));
      hold_force = '0;
      wait_cycles($urandom_range(0, 600));
    end
    inject_on   = 1'b0;
    pm_err_rate = 0;
    wait_cycles(2000);
    if (pm_entries[PM_STANDBY] + pm_entries[PM_SLEEP] == 0) fail("the link never entered");
    final_checks();
    show_pm();
  endtask

  // One-way bursts whose last flits meet bit errors, so replays are running
  // or awaited when the idle count reaches the threshold.
  task automatic test_replay_sleep_entry();
    reset_dut();
    wait_cycles(300);
    for (int round = 0; round < 40; round++) begin
      to_generate[0][VC_DAT] = 2 * $urandom_range(2, 12);
      to_generate[0][VC_REQ] = $urandom_range(0, 4);
      traffic_on = 1'b1;
      inject_on = 1'b1;
      drain(50000);
      wait_cycles($urandom_range(0, 400));
    end
    inject_on = 1'b0;
    wait_cycles(3000);
    $display("requests sent while the sender's own receiver awaited a replay: %0d",
             req_while_replay_awaited);
    $display("requests received while a replay was being resent: %0d", req_while_replay_running);
    if (req_while_replay_awaited == 0) fail("no entry request met a replay in progress");
    if (pm_entries[PM_STANDBY] + pm_entries[PM_SLEEP] == 0) fail("the link never entered");
    final_checks();
    show_pm();
  endtask

  // Flits of side 0 fail their check while the PHY enters, and some of them
  // arrive at side 1 after the entry. None may cause a replay request from
  // the entry to the start of the next one, because no other flit is
  // corrupted.
  task automatic test_pm_drop_after_entry();
    reset_dut();
    wait_cycles(300);
    corrupt_in_entry[0] = 1'b1;
    for (int round = 0; round < 8; round++) begin
      start_random($urandom_range(2, 10));
      drain(50000);
      wait_phy(PHY_LOW, PM_STANDBY, 2000, "standby entry");
      wait_cycles($urandom_range(0, 40));
      queue_hdr(1, VC_RSP, random_msg(VC_RSP, 1'b0));
      drain(20000);
    end
    corrupt_in_entry[0] = 1'b0;
    wait_cycles(400);
    $display("entries %0d, idle flits corrupted %0d, replay requests of side 1 after an entry %0d",
             pm_entries[PM_STANDBY] + pm_entries[PM_SLEEP], injected[0][CLASS_IDLE],
             replay_requests_after_entry[1]);
    if (replay_requests_after_entry[1] != 0) fail("replay requested for a flit dropped at an entry");
    if (injected[0][CLASS_IDLE] == 0) fail("no idle flit was corrupted during an entry");
    final_checks();
    show_pm();
  endtask

  // Both ends have committed and phy_link_up falls before phy_pm_ack rises.
  // The wire monitor checks that no flit leaves in the cycle of the fall.
  task automatic test_pm_link_fall_entry();
    for (int offset = 0; offset < STANDBY_ENTRY - 2; offset++) begin
      clear_records();
      reset_dut();
      wait_cycles(300);
      start_random(5);
      drain(20000);
      wait_phy(PHY_ENTER, PM_STANDBY, 2000, "standby entry");
      wait_cycles(offset);
      @(negedge clk);
      if (phy_state != PHY_ENTER) fail("PHY left the entry before the fall");
      link_up = '0;
      wait_cycles(5);
      for (int s = 0; s < SIDES; s++) begin
        if (!fatal[s] || err_count[s][ERR_LINK_DOWN] != 1) begin
          fail($sformatf("side %0d: no ERR_LINK_DOWN at offset %0d", s, offset));
        end
      end
    end
  endtask

  // Side 1 requests standby and withdraws before side 0's acknowledgement
  // reaches it. Side 0 confirms with LCTL_PM_NAK(PM_ACTIVE) within a round
  // trip, so side 1 sends its LCTL_PM_WAKE once.
  task automatic test_pm_withdraw_confirm();
    longint req_at;
    longint wake_at;
    int wakes;
    int naks;
    standby_idle_side0 = 4 * standby_idle_cfg;
    reset_dut();
    wait_cycles(300);
    for (int round = 0; round < 4; round++) begin
      req_at = pm_flit_cycle[1][LCTL_PM_REQ];
      to_generate[1][VC_RSP] = 3;
      traffic_on = 1'b1;
      while (!traffic_done()) @(posedge clk);
      while (pm_flit_cycle[1][LCTL_PM_REQ] == req_at) @(posedge clk);
      wait_cycles(round);
      wakes = pm_flits[1][LCTL_PM_WAKE];
      naks  = pm_flits[0][LCTL_PM_NAK];
      hold_force[1] = 1'b1;
      while (pm_flits[1][LCTL_PM_WAKE] == wakes) @(posedge clk);
      wake_at = cycle;
      wait_cycles(2 * latency + 20);
      if (pm_flits[0][LCTL_PM_ACK] == 0) fail("side 0 did not acknowledge the request");
      if (pm_flits[0][LCTL_PM_NAK] == naks) begin
        fail($sformatf("round %0d: no LCTL_PM_NAK within a round trip of the withdrawal", round));
      end else if (pm_flit_payload[0][LCTL_PM_NAK] != PM_ACTIVE) begin
        fail($sformatf("round %0d: withdrawal confirmed with LCTL_PM_NAK(%s)", round,
                       pm_flit_payload[0][LCTL_PM_NAK].name()));
      end
      wait_cycles(300);
      if (pm_flits[1][LCTL_PM_WAKE] != wakes + 1) begin
        fail($sformatf("round %0d: side 1 sent LCTL_PM_WAKE %0d times", round,
                       pm_flits[1][LCTL_PM_WAKE] - wakes));
      end
      hold_force[1] = 1'b0;
      wait_phy(PHY_LOW, PM_STANDBY, 3000, "standby after the withdrawal");
    end
    pm_burst(20, 50000);
    final_checks();
    show_pm();
  endtask

  // Both ends request at once, side 1 withdraws at once, and side 0, whose
  // request wins, decides to withdraw in the cycles around the arrival of side
  // 1's LCTL_PM_WAKE. Both its answer and its own withdrawal must leave, which
  // the handshake monitor checks.
  task automatic test_pm_withdraw_answer();
    longint req_at;
    longint wake_at;
    int wakes;
    int answered;
    reset_dut();
    wait_cycles(300);
    answered = 0;
    for (int offset = -4; offset <= 4; offset++) begin
      hold_force = '1;
      start_random(3);
      drain(20000);
      wait_cycles(standby_idle_cfg);
      @(negedge clk);
      req_at = pm_flit_cycle[1][LCTL_PM_REQ];
      wakes = pm_flits[1][LCTL_PM_WAKE];
      hold_force = '0;
      while (pm_flit_cycle[1][LCTL_PM_REQ] == req_at) @(posedge clk);
      hold_force[1] = 1'b1;
      while (pm_flits[1][LCTL_PM_WAKE] == wakes) @(posedge clk);
      wake_at = cycle;
      // the WAKE reaches side 0's power state latency + 2 cycles after the wire
      while (cycle < wake_at + latency + 1 + offset) @(posedge clk);
      hold_force[0] = 1'b1;
      wait_cycles(2 * latency + ANSWER_BOUND);
      if (pm_flit_cycle[0][LCTL_PM_NAK] > wake_at && pm_flit_payload[0][LCTL_PM_NAK] == PM_ACTIVE)
        answered++;
      hold_force = '0;
      wait_cycles(400);
    end
    $display("withdrawals of side 1 answered with LCTL_PM_NAK(PM_ACTIVE): %0d of 9", answered);
    pm_burst(20, 50000);
    final_checks();
    show_pm();
  endtask

  // Wake overhead: cycles from a message offered to the link to its first
  // flit at the PHY, minus the PHY's exit time. Only the offer wakes the link.
  task automatic test_pm_wake_latency();
    int overhead;
    int worst;
    int budget;
    line_addr_t addr;
    link_msg_t msg;
    pm_state_e target;
    budget = 8 - FABRIC_SHARE;
    worst = -1000;
    wake_from_queue = 1'b0;
    reset_dut();
    wait_cycles(300);
    for (int round = 0; round < 16; round++) begin
      int side;
      side = round % 2;
      target = round < 8 ? PM_SLEEP : PM_STANDBY;
      sleep_idle_cfg = target == PM_SLEEP ? 256 : 0;
      wait_phy(PHY_LOW, target, 5000, $sformatf("round %0d entry", round));
      wait_cycles($urandom_range(0, 60));
      msg  = random_msg(VC_REQ, 1'b0);
      addr = msg.addr;
      queue_hdr(side, VC_REQ, msg);
      while (!first_wire[side].exists(addr)) @(posedge clk);
      overhead = int'(first_wire[side][addr] - offer_cycle[side][addr]) - exit_time(target);
      $display("round %0d side %0d %s: offered %0d, first flit %0d, overhead %0d cycles", round,
               side, target.name(), offer_cycle[side][addr], first_wire[side][addr], overhead);
      if (overhead > worst) worst = overhead;
      drain(20000);
    end
    $display(
        "pm_wake_latency: largest link overhead %0d cycles, budget %0d (8 minus %0d at the fabric port)",
        worst, budget, FABRIC_SHARE);
    if (worst > budget) fail($sformatf("wake overhead %0d above %0d", worst, budget));
    final_checks();
  endtask

  // 10 % bursty load: every 10,240 cycles side 0 sends 512 read requests and
  // side 1 answers with 512 lines, then side 0 sends 512 CompAcks. Sleep
  // residency is taken over ten periods after the first.
  task automatic test_pm_residency_bursty();
    localparam int PERIOD = 10240;
    localparam int LINES = 512;
    longint start;
    int percent_x10;
    // requests as fast as the credits allow, agents that always accept
    rate_hdr = 100;
    rate_dat = 100;
    backpressure = 0;
    reset_dut();
    wait_cycles(300);
    for (int period = 0; period < 11; period++) begin
      start = cycle;
      if (period == 1) begin
        for (int p = 0; p < 3; p++) pm_cycles[p] = 0;
        residency_on = 1'b1;
      end
      for (int i = 0; i < LINES; i++) begin
        queue_hdr(0, VC_REQ, random_msg(VC_REQ, 1'b0));
        queue_line(1);
        queue_hdr(0, VC_RSP, random_msg(VC_RSP, 1'b0));
      end
      while (cycle < start + PERIOD) @(posedge clk);
    end
    residency_on = 1'b0;
    percent_x10  = int'((1000 * pm_cycles[PM_SLEEP]) / (10 * PERIOD));
    $display(
        "pm_residency_bursty: sleep %0d, standby %0d, active %0d of %0d cycles, sleep residency %0d.%0d %%",
        pm_cycles[PM_SLEEP], pm_cycles[PM_STANDBY], pm_cycles[PM_ACTIVE], 10 * PERIOD,
        percent_x10 / 10, percent_x10 % 10);
    if (percent_x10 < 500) fail("sleep residency below 50 %");
    drain(50000);
    final_checks();
    show_pm();
  endtask

  // ---------------------------------------------------------------------------
  // POWER MANAGER OF SIDE 0
  // ---------------------------------------------------------------------------
  // It decodes fabric requests into a wake of side 0's link and counts the
  // power states, which the tests below compare with the PHY model.
  localparam int MGR_UNITS = 6;
  localparam logic [RANGE_ADDR_W-1:0] REMOTE_BASE = 'h100;
  localparam logic [RANGE_ADDR_W-1:0] REMOTE_LIMIT = 'h1FF;
  localparam logic [RANGE_ADDR_W-1:0] LOCAL_BASE = 'h200;
  localparam logic [RANGE_ADDR_W-1:0] LOCAL_LIMIT = 'h2FF;

  logic mgr_fab_valid = 1'b0;
  line_addr_t mgr_fab_addr = '0;
  logic [GROUPS-1:0] mgr_ot_req = '0;
  logic [GROUPS-1:0] mgr_it_req = '0;
  logic [GROUPS-1:0] mgr_force_on = '0;
  logic [GROUPS-1:0] mgr_ot_clk;
  logic [GROUPS-1:0] mgr_it_clk;
  logic [FILTER_WAYS-1:0] mgr_way_retain;
  socket_t mgr_switch_socket[MGR_UNITS];
  pm_state_e mgr_link_pm[1];
  logic [0:0] mgr_link_hold;
  logic [0:0] mgr_link_wake;
  logic [31:0] mgr_sleep_cycles[1];
  logic [31:0] mgr_standby_cycles[1];
  logic [31:0] mgr_group_on_cycles;
  logic [31:0] mgr_cycles;

  sfx_cfg_if mgr_cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign mgr_cfg.socket_id = '0;
  assign mgr_cfg.group_force_on = mgr_force_on;
  assign mgr_cfg.pm_enable = pm_on != 0;
  assign mgr_cfg.isolated = 1'b0;
  // range 0 homes at socket 1, range 1 at socket 0, the rest invalid
  for (genvar r = 0; r < ADDR_RANGES; r++) begin : g_map
    assign mgr_cfg.addr_map[r].valid = r < 2;
    assign mgr_cfg.addr_map[r].base  = r == 0 ? REMOTE_BASE : LOCAL_BASE;
    assign mgr_cfg.addr_map[r].limit = r == 0 ? REMOTE_LIMIT : LOCAL_LIMIT;
    assign mgr_cfg.addr_map[r].home  = r == 0 ? socket_t'(1) : socket_t'(0);
  end
  for (genvar u = 0; u < MGR_UNITS; u++) begin : g_switch_socket
    assign mgr_switch_socket[u] = socket_t'(1);
  end
  assign mgr_link_pm[0] = pm_state[0];

  sfx_power_mgr #(
      .SOCKETS(SOCKETS)
  ) u_power_mgr (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (mgr_cfg.user),
      .ot_group_req   (mgr_ot_req),
      .ot_group_clk   (mgr_ot_clk),
      .it_group_req   (mgr_it_req),
      .it_group_clk   (mgr_it_clk),
      .way_empty      ('1),
      .way_retain_in  ('0),
      .way_retain     (mgr_way_retain),
      .fab_req_valid  (mgr_fab_valid),
      .fab_req_addr   (mgr_fab_addr),
      .switch_valid   ('0),
      .switch_socket  (mgr_switch_socket),
      .link_pm        (mgr_link_pm),
      .link_hold      (mgr_link_hold),
      .link_wake      (mgr_link_wake),
      .sleep_cycles   (mgr_sleep_cycles),
      .standby_cycles (mgr_standby_cycles),
      .group_on_cycles(mgr_group_on_cycles),
      .cycles         (mgr_cycles)
  );

  function automatic line_addr_t addr_in_block(logic [RANGE_ADDR_W-1:0] block);
    line_addr_t addr;
    addr = line_addr_t'({$urandom, $urandom});
    addr[LINE_W-1-:RANGE_ADDR_W] = block;
    return addr;
  endfunction

  // Drives one fabric request for one cycle, as the fabric port sees it.
  task automatic fabric_request(line_addr_t addr);
    @(negedge clk);
    mgr_fab_valid = 1'b1;
    mgr_fab_addr  = addr;
    @(negedge clk);
    mgr_fab_valid = 1'b0;
  endtask

  // Wake overhead from the fabric port: a request for a remote line is
  // decoded by the power manager, and the message reaches the link after a
  // tracker delay shorter than the exit time. Requests for local and
  // unmapped lines must not wake the link.
  task automatic test_pm_wake_fabric();
    int overhead;
    int worst;
    longint request_at;
    link_msg_t msg;
    pm_state_e target;
    worst = -1000;
    wake_from_queue = 1'b0;
    reset_dut();
    wait_cycles(300);
    for (int round = 0; round < 12; round++) begin
      target = round < 6 ? PM_SLEEP : PM_STANDBY;
      sleep_idle_cfg = target == PM_SLEEP ? 256 : 0;
      wait_phy(PHY_LOW, target, 5000, $sformatf("round %0d entry", round));
      // local and unmapped requests leave the link asleep
      fabric_request(addr_in_block(LOCAL_BASE + RANGE_ADDR_W'($urandom_range(0, 255))));
      fabric_request(addr_in_block(RANGE_ADDR_W'('h300 + $urandom_range(0, 255))));
      wait_cycles(20);
      if (phy_state != PHY_LOW || phy_pm_req[0] == PM_ACTIVE) begin
        fail($sformatf("round %0d: a local or unmapped request woke the link", round));
      end
      msg = random_msg(VC_REQ, 1'b0);
      msg.addr = addr_in_block(REMOTE_BASE + RANGE_ADDR_W'($urandom_range(0, 255)));
      fabric_request(msg.addr);
      request_at = cycle - 1;  // the cycle fab_req_in_valid was high
      wait_cycles($urandom_range(2, exit_time(target) - 12));
      queue_hdr(0, VC_REQ, msg);
      while (!first_wire[0].exists(msg.addr)) @(posedge clk);
      overhead = int'(first_wire[0][msg.addr] - request_at) - exit_time(target);
      $display("round %0d %s: request %0d, first flit %0d, overhead %0d cycles", round,
               target.name(), request_at, first_wire[0][msg.addr], overhead);
      if (overhead > worst) worst = overhead;
      drain(20000);
    end
    $display("pm_wake_fabric: largest overhead from the fabric port %0d cycles, limit 8", worst);
    if (worst > 8) fail($sformatf("wake overhead %0d above 8", worst));
    final_checks();
  endtask

  // The power manager's counters against the PHY model and an independent
  // count of enabled tracker groups.
  longint ref_group_on = 0;
  longint ref_cycles = 0;
  logic [GROUPS-1:0] ref_ot_enable_d = '0;
  logic [GROUPS-1:0] ref_it_enable_d = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_group_on <= 0;
      ref_cycles <= 0;
      ref_ot_enable_d <= '0;
      ref_it_enable_d <= '0;
    end else begin
      ref_cycles <= ref_cycles + 1;
      ref_ot_enable_d <= mgr_ot_req | mgr_force_on;
      ref_it_enable_d <= mgr_it_req | mgr_force_on;
      ref_group_on <= ref_group_on + $countones(ref_ot_enable_d) + $countones(ref_it_enable_d);
    end
  end

  // The tests release rst_n at a rising edge, so the counters are compared
  // from a start point a few cycles after reset.
  task automatic test_pm_counters();
    longint phy_sleep;
    longint phy_standby;
    longint group_on_start;
    longint ref_group_on_start;
    longint cycles_start;
    longint ref_cycles_start;
    int slack;
    reset_dut();
    wait_cycles(4);
    @(negedge clk);
    group_on_start = longint'(mgr_group_on_cycles);
    ref_group_on_start = ref_group_on;
    cycles_start = longint'(mgr_cycles);
    ref_cycles_start = ref_cycles;
    residency_on = 1'b1;
    fork
      begin
        while (residency_on) begin
          @(negedge clk);
          mgr_ot_req = GROUPS'($urandom) & GROUPS'($urandom);
          mgr_it_req = GROUPS'($urandom) & GROUPS'($urandom) & GROUPS'($urandom);
          if ($urandom_range(0, 99) == 0) mgr_force_on = GROUPS'($urandom);
        end
      end
    join_none
    for (int round = 0; round < 6; round++) begin
      wait_phy(PHY_LOW, PM_SLEEP, 5000, $sformatf("round %0d sleep", round));
      wait_cycles($urandom_range(100, 2000));
      pm_burst(30, 50000);
    end
    wait_cycles(500);
    residency_on = 1'b0;
    @(posedge clk);
    #0;
    phy_sleep = pm_cycles[PM_SLEEP];
    phy_standby = pm_cycles[PM_STANDBY];
    // the link learns of an entry one cycle after the PHY acknowledges it
    slack = 2 * (pm_entries[PM_SLEEP] + pm_entries[PM_STANDBY]) + 2;
    $display("sleep cycles: counter %0d, PHY %0d; standby cycles: counter %0d, PHY %0d",
             mgr_sleep_cycles[0], phy_sleep, mgr_standby_cycles[0], phy_standby);
    $display(
        "from the start point, group-on cycles: counter %0d, reference %0d; cycles: counter %0d, reference %0d",
        longint'(mgr_group_on_cycles) - group_on_start, ref_group_on - ref_group_on_start,
        longint'(mgr_cycles) - cycles_start, ref_cycles - ref_cycles_start);
    if (longint'(mgr_sleep_cycles[0]) > phy_sleep + slack ||
        longint'(mgr_sleep_cycles[0]) + slack < phy_sleep) begin
      fail("sleep cycle counter differs from the PHY model");
    end
    if (longint'(mgr_standby_cycles[0]) > phy_standby + slack ||
        longint'(mgr_standby_cycles[0]) + slack < phy_standby) begin
      fail("standby cycle counter differs from the PHY model");
    end
    if (longint'(mgr_group_on_cycles) - group_on_start != ref_group_on - ref_group_on_start) begin
      fail("group-on counter differs");
    end
    if (longint'(mgr_cycles) - cycles_start != ref_cycles - ref_cycles_start) begin
      fail("cycle counter differs");
    end
    if (phy_sleep == 0 || phy_standby == 0) fail("no sleep or standby cycles to count");
    final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // LINK SWITCH, DUO
  // ---------------------------------------------------------------------------
  sfx_stream_if #(
      .T(link_msg_t)
  ) sw_ot_req (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) sw_xs_snp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) sw_ot_rsp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) sw_it_rsp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_dat_t)
  ) sw_ot_dat (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_dat_t)
  ) sw_it_dat (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) sw_it_req_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) sw_it_snp_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) sw_ot_rsp_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) sw_it_rsp_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) sw_xs_rsp_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_dat_t)
  ) sw_ot_dat_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_dat_t)
  ) sw_it_dat_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_dat_t)
  ) sw_xs_dat_in (
      .clk  (clk),
      .rst_n(rst_n)
  );

  socket_t sw_socket_id;
  logic [MAX_SOCKETS-1:0] sw_req_credit_return;
  logic [MAX_SOCKETS-1:0] sw_snp_credit_return;
  logic [0:0] sw_tx_req_valid, sw_tx_snp_valid, sw_tx_rsp_valid, sw_tx_dat_valid;
  logic [0:0] sw_tx_req_ready, sw_tx_snp_ready, sw_tx_rsp_ready, sw_tx_dat_ready;
  link_msg_t sw_tx_req[1], sw_tx_snp[1], sw_tx_rsp[1];
  link_dat_t sw_tx_dat[1];
  logic [0:0] sw_rx_req_valid, sw_rx_snp_valid, sw_rx_rsp_valid, sw_rx_dat_valid;
  logic [0:0] sw_rx_req_ready, sw_rx_snp_ready;
  link_msg_t sw_rx_req[1], sw_rx_snp[1], sw_rx_rsp[1];
  link_dat_t sw_rx_dat[1];
  logic [0:0] sw_link_req_credit_return, sw_link_snp_credit_return;

  sfx_link_switch #(
      .SOCKETS(SOCKETS)
  ) u_switch (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .socket_id             (sw_socket_id),
      .ot_req                (sw_ot_req.dst),
      .xs_snp                (sw_xs_snp.dst),
      .ot_rsp                (sw_ot_rsp.dst),
      .it_rsp                (sw_it_rsp.dst),
      .ot_dat                (sw_ot_dat.dst),
      .it_dat                (sw_it_dat.dst),
      .it_req_in             (sw_it_req_in.src),
      .it_snp_in             (sw_it_snp_in.src),
      .ot_rsp_in             (sw_ot_rsp_in.src),
      .it_rsp_in             (sw_it_rsp_in.src),
      .xs_rsp_in             (sw_xs_rsp_in.src),
      .ot_dat_in             (sw_ot_dat_in.src),
      .it_dat_in             (sw_it_dat_in.src),
      .xs_dat_in             (sw_xs_dat_in.src),
      .req_credit_return     (sw_req_credit_return),
      .snp_credit_return     (sw_snp_credit_return),
      .tx_req_valid          (sw_tx_req_valid),
      .tx_req                (sw_tx_req),
      .tx_req_ready          (sw_tx_req_ready),
      .tx_snp_valid          (sw_tx_snp_valid),
      .tx_snp                (sw_tx_snp),
      .tx_snp_ready          (sw_tx_snp_ready),
      .tx_rsp_valid          (sw_tx_rsp_valid),
      .tx_rsp                (sw_tx_rsp),
      .tx_rsp_ready          (sw_tx_rsp_ready),
      .tx_dat_valid          (sw_tx_dat_valid),
      .tx_dat                (sw_tx_dat),
      .tx_dat_ready          (sw_tx_dat_ready),
      .rx_req_valid          (sw_rx_req_valid),
      .rx_req                (sw_rx_req),
      .rx_req_ready          (sw_rx_req_ready),
      .rx_snp_valid          (sw_rx_snp_valid),
      .rx_snp                (sw_rx_snp),
      .rx_snp_ready          (sw_rx_snp_ready),
      .rx_rsp_valid          (sw_rx_rsp_valid),
      .rx_rsp                (sw_rx_rsp),
      .rx_dat_valid          (sw_rx_dat_valid),
      .rx_dat                (sw_rx_dat),
      .link_req_credit_return(sw_link_req_credit_return),
      .link_snp_credit_return(sw_link_snp_credit_return)
  );

  // units always accept RSP and DAT
  assign sw_ot_rsp_in.ready = 1'b1;
  assign sw_it_rsp_in.ready = 1'b1;
  assign sw_xs_rsp_in.ready = 1'b1;
  assign sw_ot_dat_in.ready = 1'b1;
  assign sw_it_dat_in.ready = 1'b1;
  assign sw_xs_dat_in.ready = 1'b1;

  // Routing expected from the link rules: unit 0 outbound, 1 inbound, 2 export.
  function automatic int rsp_route(logic [OP_W-1:0] op);
    case (op)
      LRSP_COMP_ACK, LRSP_WB_CANCEL: return 1;
      LRSP_SNP_I, LRSP_SNP_S, LRSP_SNP_POISON: return 2;
      default: return 0;
    endcase
  endfunction

  function automatic int dat_route(tag_space_e space);
    case (space)
      TAG_OUT: return 0;
      TAG_IN:  return 1;
      default: return 2;
    endcase
  endfunction

  logic switch_on = 1'b0;
  link_msg_t sw_expect_msg[6][$];  // 0 REQ, 1 SNP on the link, 2 ot RSP, 3 it RSP; 4 it REQ, 5 it SNP in
  link_dat_t sw_expect_dat[2][$];  // by source unit on the link
  int sw_checked;
  logic sw_line_open[2] = '{1'b0, 1'b0};

  function automatic socket_t sw_peer_socket();
    return socket_t'(SOCKETS - 1) - sw_socket_id;
  endfunction

  // A message offered to the link stays offered and unchanged until taken,
  // and the second flit of a line follows the first from the same source.
  logic sw_rsp_stalled = 1'b0;
  logic sw_dat_stalled = 1'b0;
  link_msg_t sw_rsp_stalled_msg;
  link_dat_t sw_dat_stalled_dat;
  logic sw_mid_line = 1'b0;
  link_dat_t sw_line_first;
  int sw_lines = 0;
  int sw_stalls = 0;

  always @(posedge clk) begin
    if (!rst_n || !switch_on) begin
      sw_rsp_stalled <= 1'b0;
      sw_dat_stalled <= 1'b0;
      sw_mid_line    <= 1'b0;
    end else begin
      if (sw_rsp_stalled && (!sw_tx_rsp_valid[0] || sw_tx_rsp[0] != sw_rsp_stalled_msg)) begin
        fail("switch: link RSP changed before it was taken");
      end
      if (sw_dat_stalled && (!sw_tx_dat_valid[0] || sw_tx_dat[0] != sw_dat_stalled_dat)) begin
        fail("switch: link data changed before it was taken");
      end
      sw_rsp_stalled <= sw_tx_rsp_valid[0] && !sw_tx_rsp_ready[0];
      sw_dat_stalled <= sw_tx_dat_valid[0] && !sw_tx_dat_ready[0];
      sw_rsp_stalled_msg <= sw_tx_rsp[0];
      sw_dat_stalled_dat <= sw_tx_dat[0];
      if (sw_tx_dat_valid[0] && !sw_tx_dat_ready[0]) sw_stalls++;
      if (sw_tx_dat_valid[0] && sw_tx_dat_ready[0]) begin
        if (sw_mid_line && !(sw_tx_dat[0].beat && sw_tx_dat[0].data[0] == sw_line_first.data[0] &&
                             sw_tx_dat[0].tag == sw_line_first.tag)) begin
          fail("switch: a line was split on the link");
        end
        if (sw_mid_line) sw_lines++;
        sw_mid_line   <= !sw_tx_dat[0].beat;
        sw_line_first <= sw_tx_dat[0];
      end
    end
  end

  function automatic void sw_check_msg(int queue, link_msg_t got, string where);
    link_msg_t want;
    if (sw_expect_msg[queue].size() == 0) begin
      fail($sformatf("switch: unexpected message at %s", where));
      return;
    end
    want = sw_expect_msg[queue].pop_front();
    if (got != want) fail($sformatf("switch: %s got %h, expected %h", where, got, want));
    sw_checked++;
  endfunction

  // Drives every switch port at random and checks each output. Link RSP and
  // DAT sources are told apart by their src_tag and data bits.
  always @(posedge clk) begin
    link_msg_t msg;
    link_dat_t dat;
    int want;
    if (!rst_n || !switch_on) begin
      sw_ot_req.valid <= 1'b0;
      sw_xs_snp.valid <= 1'b0;
      sw_ot_rsp.valid <= 1'b0;
      sw_it_rsp.valid <= 1'b0;
      sw_ot_dat.valid <= 1'b0;
      sw_it_dat.valid <= 1'b0;
      sw_rx_req_valid <= '0;
      sw_rx_snp_valid <= '0;
      sw_rx_rsp_valid <= '0;
      sw_rx_dat_valid <= '0;
      sw_it_req_in.ready <= 1'b0;
      sw_it_snp_in.ready <= 1'b0;
      sw_tx_req_ready <= '0;
      sw_tx_snp_ready <= '0;
      sw_tx_rsp_ready <= '0;
      sw_tx_dat_ready <= '0;
      sw_req_credit_return <= '0;
      sw_snp_credit_return <= '0;
      sw_line_open = '{1'b0, 1'b0};
    end else begin
      // unit to link
      if (sw_tx_req_valid[0] && sw_tx_req_ready[0]) sw_check_msg(0, sw_tx_req[0], "link REQ");
      if (sw_tx_snp_valid[0] && sw_tx_snp_ready[0]) sw_check_msg(1, sw_tx_snp[0], "link SNP");
      if (sw_tx_rsp_valid[0] && sw_tx_rsp_ready[0]) begin
        sw_check_msg(sw_tx_rsp[0].src_tag.space == TAG_IN ? 3 : 2, sw_tx_rsp[0], "link RSP");
      end
      if (sw_tx_dat_valid[0] && sw_tx_dat_ready[0]) begin
        want = int'(sw_tx_dat[0].data[0]);
        if (sw_expect_dat[want].size() == 0) fail("switch: unexpected data on the link");
        else if (sw_tx_dat[0] != sw_expect_dat[want].pop_front()) fail("switch: link data differs");
        sw_checked++;
      end
      // REQ and SNP messages name any of four sockets. One that no link
      // reaches must be held, not taken, so its source stops there. RSP and
      // DAT name the peer only, so that both of their sources keep competing
      // for the link.
      if (!sw_ot_req.valid || sw_ot_req.ready) begin
        sw_ot_req.valid <= $urandom_range(0, 1);
        sw_ot_req.data  <= random_msg(VC_REQ, 1'b0);
      end
      if (!sw_xs_snp.valid || sw_xs_snp.ready) begin
        sw_xs_snp.valid <= $urandom_range(0, 1);
        sw_xs_snp.data  <= random_msg(VC_SNP, 1'b1);
      end
      if (!sw_ot_rsp.valid || sw_ot_rsp.ready) begin
        msg = random_msg(VC_RSP, 1'b0);
        msg.socket = sw_peer_socket();
        msg.src_tag.space = TAG_OUT;
        sw_ot_rsp.valid <= $urandom_range(0, 1);
        sw_ot_rsp.data  <= msg;
      end
      if (!sw_it_rsp.valid || sw_it_rsp.ready) begin
        msg = random_msg(VC_RSP, 1'b0);
        msg.socket = sw_peer_socket();
        msg.src_tag.space = TAG_IN;
        sw_it_rsp.valid <= $urandom_range(0, 1);
        sw_it_rsp.data  <= msg;
      end
      // a unit sends the two flits of a line in order, with gaps
      for (int u = 0; u < 2; u++) begin
        logic offered, accepted;
        dat = u == 0 ? sw_ot_dat.data : sw_it_dat.data;
        offered = u == 0 ? sw_ot_dat.valid : sw_it_dat.valid;
        accepted = offered && (u == 0 ? sw_ot_dat.ready : sw_it_dat.ready);
        if (accepted) sw_line_open[u] = !dat.beat;
        if (!offered || accepted) begin
          if (sw_line_open[u]) begin
            dat.beat = 1'b1;
          end else begin
            dat.beat = 1'b0;
            dat.tag  = tag_t'($urandom);
          end
          dat.data = {$urandom, 1'(u)};
          dat.socket = sw_peer_socket();
          if (u == 0) begin
            sw_ot_dat.valid <= $urandom_range(0, 1);
            sw_ot_dat.data  <= dat;
          end else begin
            sw_it_dat.valid <= $urandom_range(0, 1);
            sw_it_dat.data  <= dat;
          end
        end
      end
      sw_tx_req_ready <= 1'($urandom_range(0, 1));
      sw_tx_snp_ready <= 1'($urandom_range(0, 1));
      sw_tx_rsp_ready <= 1'($urandom_range(0, 1));
      sw_tx_dat_ready <= 1'($urandom_range(0, 1));

      // link to unit
      if (sw_it_req_in.valid && sw_it_req_in.ready)
        sw_check_msg(4, sw_it_req_in.data, "inbound REQ");
      if (sw_it_snp_in.valid && sw_it_snp_in.ready)
        sw_check_msg(5, sw_it_snp_in.data, "inbound SNP");
      if (!sw_rx_req_valid[0] || sw_rx_req_ready[0]) begin
        msg = random_msg(VC_REQ, 1'b0);
        sw_rx_req_valid[0] <= $urandom_range(0, 1);
        sw_rx_req[0] <= msg;
      end
      if (!sw_rx_snp_valid[0] || sw_rx_snp_ready[0]) begin
        msg = random_msg(VC_SNP, 1'b0);
        sw_rx_snp_valid[0] <= $urandom_range(0, 1);
        sw_rx_snp[0] <= msg;
      end
      sw_it_req_in.ready <= 1'($urandom_range(0, 1));
      sw_it_snp_in.ready <= 1'($urandom_range(0, 1));
      sw_rx_rsp_valid[0] <= 1'($urandom_range(0, 1));
      sw_rx_rsp[0] <= random_msg(VC_RSP, 1'b0);
      dat = '0;
      dat.tag = tag_t'($urandom);
      dat.data = {$urandom, $urandom};
      sw_rx_dat_valid[0] <= 1'($urandom_range(0, 1));
      sw_rx_dat[0] <= dat;
      sw_req_credit_return <= MAX_SOCKETS'($urandom);
      sw_snp_credit_return <= MAX_SOCKETS'($urandom);
    end
  end

  // expectations, recorded as messages enter the switch
  always @(posedge clk) begin
    link_msg_t msg;
    if (rst_n && switch_on) begin
      if (sw_ot_req.valid && sw_ot_req.ready) sw_expect_msg[0].push_back(sw_ot_req.data);
      if (sw_xs_snp.valid && sw_xs_snp.ready) sw_expect_msg[1].push_back(sw_xs_snp.data);
      if (sw_ot_rsp.valid && sw_ot_rsp.ready) sw_expect_msg[2].push_back(sw_ot_rsp.data);
      if (sw_it_rsp.valid && sw_it_rsp.ready) sw_expect_msg[3].push_back(sw_it_rsp.data);
      if (sw_ot_dat.valid && sw_ot_dat.ready) sw_expect_dat[0].push_back(sw_ot_dat.data);
      if (sw_it_dat.valid && sw_it_dat.ready) sw_expect_dat[1].push_back(sw_it_dat.data);
      // the source socket of link 0 is the other socket
      if (sw_rx_req_valid[0] && sw_rx_req_ready[0]) begin
        msg = sw_rx_req[0];
        msg.socket = ~sw_socket_id[0] ? 2'd1 : 2'd0;
        sw_expect_msg[4].push_back(msg);
      end
      if (sw_rx_snp_valid[0] && sw_rx_snp_ready[0]) begin
        msg = sw_rx_snp[0];
        msg.socket = ~sw_socket_id[0] ? 2'd1 : 2'd0;
        sw_expect_msg[5].push_back(msg);
      end
      // RSP and DAT pass in the same cycle
      if (sw_rx_rsp_valid[0]) begin
        msg = sw_rx_rsp[0];
        msg.socket = ~sw_socket_id[0] ? 2'd1 : 2'd0;
        if ({sw_xs_rsp_in.valid, sw_it_rsp_in.valid, sw_ot_rsp_in.valid} != 3'(1 << rsp_route(
                msg.op
            ))) begin
          fail($sformatf("switch: RSP op %0d went to the wrong unit", msg.op));
        end
        case (rsp_route(
            msg.op
        ))
          0: if (sw_ot_rsp_in.data != msg) fail("switch: outbound RSP differs");
          1: if (sw_it_rsp_in.data != msg) fail("switch: inbound RSP differs");
          default: if (sw_xs_rsp_in.data != msg) fail("switch: export RSP differs");
        endcase
        sw_checked++;
      end else if (sw_ot_rsp_in.valid || sw_it_rsp_in.valid || sw_xs_rsp_in.valid) begin
        fail("switch: RSP out of nothing");
      end
      if (sw_rx_dat_valid[0]) begin
        if ({sw_xs_dat_in.valid, sw_it_dat_in.valid, sw_ot_dat_in.valid} != 3'(1 << dat_route(
                sw_rx_dat[0].tag.space
            ))) begin
          fail("switch: data went to the wrong unit");
        end
        sw_checked++;
      end
      if (sw_req_credit_return[~sw_socket_id[0]] != sw_link_req_credit_return[0] ||
          sw_snp_credit_return[~sw_socket_id[0]] != sw_link_snp_credit_return[0]) begin
        fail("switch: credit return of the wrong socket");
      end
    end
  end

  task automatic test_switch();
    switch_on = 1'b1;
    for (int id = 0; id < SOCKETS; id++) begin
      sw_socket_id = socket_t'(id);
      reset_dut();
      wait_cycles(5000);
    end
    $display("switch: %0d messages checked, %0d lines and %0d stalled flits on the link",
             sw_checked, sw_lines, sw_stalls);
    if (sw_checked < 10000) fail("switch: too few messages checked");
    if (sw_lines < 1000) fail("switch: too few lines sent to the link");
  endtask

  // CRC unit under direct test
  sfx_link_crc16 u_crc_direct (
      .message(crc_message),
      .crc    (crc_result)
  );

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("latency=%d", latency));
    void'($value$plusargs("replay_limit=%d", replay_limit_cfg));
    void'($value$plusargs("messages=%d", messages));
    void'($value$plusargs("rate_hdr=%d", rate_hdr));
    void'($value$plusargs("rate_dat=%d", rate_dat));
    void'($value$plusargs("backpressure=%d", backpressure));
    void'($value$plusargs("credit_delay=%d", credit_delay));
    void'($value$plusargs("err_mask=%d", err_mask));
    void'($value$plusargs("err_rate=%d", err_rate));
    void'($value$plusargs("drop_rate=%d", drop_rate));
    void'($value$plusargs("drop_last_mask=%d", drop_last_mask));
    void'($value$plusargs("drop_last_rate=%d", drop_last_rate));
    void'($value$plusargs("bi_percent=%d", bi_percent));
    void'($value$plusargs("filter_delay=%d", filter_delay));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("pm=%d", pm_on));
    void'($value$plusargs("standby_idle=%d", standby_idle_cfg));
    void'($value$plusargs("ack_skew=%d", ack_skew));
    void'($value$plusargs("sleep_exit=%d", sleep_exit_time));
    void'($value$plusargs("sleep_idle=%d", sleep_idle_cfg));
    debug = $test$plusargs("debug");
    if (latency < 1 || latency > LATENCY_MAX) $fatal(1, "latency %0d out of range", latency);
    void'($urandom(seed));
    full_credit[VC_REQ] = link_req_credits(SOCKETS);
    full_credit[VC_SNP] = link_snp_credits(SOCKETS);
    full_credit[VC_RSP] = LINK_RSP_CREDITS;
    full_credit[VC_DAT] = LINK_DAT_CREDITS;
    isolated = '0;
    rst_n = 1'b0;
    link_up = '0;
    filter_ready = '0;
    crc_message = '0;
    sw_socket_id = '0;
    $display("test %s seed %0d latency %0d", test_name, seed, latency);
    case (test_name)
      "crc_vectors": test_crc_vectors();
      "pack_three": test_pack_three();
      "bi_hold_timeout": test_bi_hold();
      "replay_data": test_replay(CLASS_DATA);
      "replay_control": test_replay(CLASS_CONTROL);
      "replay_credit": test_replay(CLASS_CREDIT);
      "replay_idle": test_replay(CLASS_IDLE);
      "replay_link": test_replay(CLASS_LINK);
      "credit_bit_errors", "credit_bit_errors_l5": test_replay(-1);
      "credit_conservation", "credit_conservation_l24": test_replay(-1);
      "replay_limit": test_replay_limit();
      "drop_last", "drop_last_l24", "drop_last_pm": test_drop_last();
      "link_down": test_link_down();
      "isolated": test_isolated();
      "saturation": test_saturation(1'b0, 100);
      "eff_bi", "eff_bi_l24", "eff_bi_l24_hold": test_saturation(1'b1, 85);
      "random", "random_l1", "random_l24", "random_limit0": test_random();
      "data_b2b": test_data_b2b();
      "switch_routes": test_switch();
      "reset_traffic", "reset_traffic_limit0": test_reset_traffic();
      "class_out_of_credit": test_class_out_of_credit();
      "pm_enter_exit", "pm_enter_exit_limit0": test_pm_enter_exit();
      "pm_abort": test_pm_abort();
      "pm_handshake_crc": test_pm_handshake_crc();
      "replay_sleep_entry": test_replay_sleep_entry();
      "pm_wake_latency": test_pm_wake_latency();
      "pm_residency_bursty": test_pm_residency_bursty();
      "pm_wake_fabric": test_pm_wake_fabric();
      "pm_counters": test_pm_counters();
      "pm_random", "pm_random_3p3", "pm_random_3p3_l24": test_pm_random();
      "replay_await_limit", "replay_await_limit_l3": test_replay_await_limit();
      "replay_await_quiet": test_replay_await_quiet();
      "replay_request_zero": test_replay_request_zero();
      "far_silent", "far_silent_l1", "far_silent_l24", "far_silent_l3": test_far_silent(0);
      "far_silent_link_up": test_far_silent(1);
      "far_silent_sleep": test_far_silent(2);
      "far_link_fall", "far_link_fall_l24": test_far_silent(3);
      "pm_drop_after_entry": test_pm_drop_after_entry();
      "pm_link_fall_entry": test_pm_link_fall_entry();
      "pm_withdraw_confirm", "pm_withdraw_confirm_l5": test_pm_withdraw_confirm();
      "pm_withdraw_answer", "pm_withdraw_answer_l9": test_pm_withdraw_answer();
      "pm_ack_skew_zero", "pm_ack_skew_l0", "pm_ack_skew_x1500": test_pm_ack_skew();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    finish();
  end

endmodule
