// Unit testbench of the link switch in the four-socket build.
module tb_link_switch;
  import sfx_pkg::*;

  localparam int SOCKETS = 4;
  localparam int LINKS = SOCKETS - 1;
  localparam int SOURCES = 6;  // ot_req, xs_snp, ot_rsp, it_rsp, ot_dat, it_dat
  localparam int RX_CLASSES = 4;  // REQ, SNP, RSP, DAT from each link
  localparam int UNITS = 3;  // OT, IT, XS
  localparam int WATCHDOG = 400000;
  localparam int DRAIN_CYCLES = 4000;

  localparam int C_REQ = 0;
  localparam int C_SNP = 1;
  localparam int C_RSP = 2;
  localparam int C_DAT = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // ---------------------------------------------------------------------------
  // SETTINGS
  // ---------------------------------------------------------------------------
  int seed = 1;
  int self_socket = 0;
  int cycles = 20000;
  int tx_rate = 50;  // percent: a source adds a message in a cycle
  int rx_rate = 40;  // percent: a link adds a message of a class in a cycle
  int tx_ready = 70;  // percent: a link takes a message of a class
  int unit_ready = 70;  // percent: the inbound tracker takes REQ or SNP
  int withdraw = 0;  // percent: an unserved RSP or DAT leaves the offer a while
  int focus = 0;  // 1 OT, 2 IT, 3 XS: every RSP and DAT goes to that unit

  // ---------------------------------------------------------------------------
  // DEVICE UNDER TEST
  // ---------------------------------------------------------------------------
  socket_t socket_id;

  sfx_stream_if #(
      .T(link_msg_t)
  ) ot_req (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) xs_snp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) ot_rsp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) it_rsp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_dat_t)
  ) ot_dat (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_dat_t)
  ) it_dat (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) it_req_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) it_snp_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) ot_rsp_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) it_rsp_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_msg_t)
  ) xs_rsp_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_dat_t)
  ) ot_dat_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_dat_t)
  ) it_dat_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(link_dat_t)
  ) xs_dat_in (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic [MAX_SOCKETS-1:0] req_credit_return;
  logic [MAX_SOCKETS-1:0] snp_credit_return;
  logic [LINKS-1:0] tx_req_valid;
  link_msg_t tx_req[LINKS];
  logic [LINKS-1:0] tx_req_ready;
  logic [LINKS-1:0] tx_snp_valid;
  link_msg_t tx_snp[LINKS];
  logic [LINKS-1:0] tx_snp_ready;
  logic [LINKS-1:0] tx_rsp_valid;
  link_msg_t tx_rsp[LINKS];
  logic [LINKS-1:0] tx_rsp_ready;
  logic [LINKS-1:0] tx_dat_valid;
  link_dat_t tx_dat[LINKS];
  logic [LINKS-1:0] tx_dat_ready;
  logic [LINKS-1:0] rx_req_valid;
  link_msg_t rx_req[LINKS];
  logic [LINKS-1:0] rx_req_ready;
  logic [LINKS-1:0] rx_snp_valid;
  link_msg_t rx_snp[LINKS];
  logic [LINKS-1:0] rx_snp_ready;
  logic [LINKS-1:0] rx_rsp_valid;
  link_msg_t rx_rsp[LINKS];
  logic [LINKS-1:0] rx_rsp_ready;
  logic [LINKS-1:0] rx_dat_valid;
  link_dat_t rx_dat[LINKS];
  logic [LINKS-1:0] rx_dat_ready;
  logic [LINKS-1:0] link_req_credit_return;
  logic [LINKS-1:0] link_snp_credit_return;

  sfx_link_switch #(
      .SOCKETS(SOCKETS)
  ) u_switch (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .socket_id             (socket_id),
      .ot_req                (ot_req.dst),
      .xs_snp                (xs_snp.dst),
      .ot_rsp                (ot_rsp.dst),
      .it_rsp                (it_rsp.dst),
      .ot_dat                (ot_dat.dst),
      .it_dat                (it_dat.dst),
      .it_req_in             (it_req_in.src),
      .it_snp_in             (it_snp_in.src),
      .ot_rsp_in             (ot_rsp_in.src),
      .it_rsp_in             (it_rsp_in.src),
      .xs_rsp_in             (xs_rsp_in.src),
      .ot_dat_in             (ot_dat_in.src),
      .it_dat_in             (it_dat_in.src),
      .xs_dat_in             (xs_dat_in.src),
      .req_credit_return     (req_credit_return),
      .snp_credit_return     (snp_credit_return),
      .tx_req_valid          (tx_req_valid),
      .tx_req                (tx_req),
      .tx_req_ready          (tx_req_ready),
      .tx_snp_valid          (tx_snp_valid),
      .tx_snp                (tx_snp),
      .tx_snp_ready          (tx_snp_ready),
      .tx_rsp_valid          (tx_rsp_valid),
      .tx_rsp                (tx_rsp),
      .tx_rsp_ready          (tx_rsp_ready),
      .tx_dat_valid          (tx_dat_valid),
      .tx_dat                (tx_dat),
      .tx_dat_ready          (tx_dat_ready),
      .rx_req_valid          (rx_req_valid),
      .rx_req                (rx_req),
      .rx_req_ready          (rx_req_ready),
      .rx_snp_valid          (rx_snp_valid),
      .rx_snp                (rx_snp),
      .rx_snp_ready          (rx_snp_ready),
      .rx_rsp_valid          (rx_rsp_valid),
      .rx_rsp                (rx_rsp),
      .rx_rsp_ready          (rx_rsp_ready),
      .rx_dat_valid          (rx_dat_valid),
      .rx_dat                (rx_dat),
      .rx_dat_ready          (rx_dat_ready),
      .link_req_credit_return(link_req_credit_return),
      .link_snp_credit_return(link_snp_credit_return)
  );

  // ---------------------------------------------------------------------------
  // REFERENCE NUMBERING
  // ---------------------------------------------------------------------------
  // Written from the link numbering rule: link l of socket s connects to
  // socket (s + 1 + l) mod SOCKETS.
  function automatic int peer_of(int link);
    return (self_socket + 1 + link) % SOCKETS;
  endfunction

  function automatic int link_to(int socket);
    for (int l = 0; l < LINKS; l++) begin
      if (peer_of(l) == socket) return l;
    end
    $fatal(1, "no link to socket %0d", socket);
    return 0;
  endfunction

  // unit that takes a RSP or DAT message, from the opcode tables of the spec
  function automatic int rsp_unit_of(link_msg_t m);
    case (link_rsp_op_e'(m.op))
      LRSP_COMP_ACK, LRSP_WB_CANCEL: return 1;
      LRSP_SNP_I, LRSP_SNP_S, LRSP_SNP_POISON: return 2;
      default: return 0;
    endcase
  endfunction

  function automatic int dat_unit_of(link_dat_t d);
    case (d.tag.space)
      TAG_OUT: return 0;
      TAG_IN:  return 1;
      default: return 2;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // MESSAGE MAKERS
  // ---------------------------------------------------------------------------
  int serial = 0;
  int errors = 0;

  function automatic link_msg_t make_msg(vc_e vc, int unit_choice);
    link_msg_t m;
    m = link_msg_t'(LINK_MSG_W'({$urandom(), $urandom(), $urandom()}));
    m.vc = vc;
    m.addr = line_addr_t'(serial);
    serial++;
    if (vc == VC_RSP) begin
      case (unit_choice)
        0: m.op = LRSP_WB_COMP;
        1: m.op = LRSP_COMP_ACK;
        2: m.op = LRSP_SNP_S;
        default: m.op = 4'($urandom_range(0, 7));
      endcase
    end
    return m;
  endfunction

  function automatic link_dat_t make_dat(int unit_choice, logic beat);
    link_dat_t d;
    d = link_dat_t'(LINK_DAT_W'({
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom()
    }));
    d.beat = beat;
    d.data[31:0] = 32'(serial);
    serial++;
    case (unit_choice)
      0: d.tag.space = TAG_OUT;
      1: d.tag.space = TAG_IN;
      2: d.tag.space = (d.tag.index[0]) ? TAG_SNP : TAG_EVICT;
      default: d.tag.space = tag_space_e'($urandom_range(0, 3));
    endcase
    return d;
  endfunction

  function automatic int random_peer();
    return peer_of($urandom_range(0, LINKS - 1));
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // MODEL STATE
  // ---------------------------------------------------------------------------
  link_msg_t src_msg_q[4][$];  // ot_req, xs_snp, ot_rsp, it_rsp
  link_dat_t src_dat_q[2][$];  // ot_dat, it_dat
  link_msg_t rx_msg_q[LINKS][3][$];  // REQ, SNP, RSP from each link
  link_dat_t rx_dat_q[LINKS][$];
  int rx_hidden[LINKS][2];  // cycles a RSP or DAT offer stays withdrawn
  int passed_over[LINKS][RX_CLASSES];  // other links served while this one waited
  int max_passed = 0;
  int generated = 0;
  int delivered = 0;
  int sent = 0;
  int routed = 0;
  bit generating = 1'b0;
  int passes = 0;  // a link served while another waited for the same unit

  // ---------------------------------------------------------------------------
  // DRIVE
  // ---------------------------------------------------------------------------
  task automatic drive();
    ot_req.valid <= src_msg_q[0].size() != 0;
    ot_req.data  <= src_msg_q[0].size() != 0 ? src_msg_q[0][0] : '0;
    xs_snp.valid <= src_msg_q[1].size() != 0;
    xs_snp.data  <= src_msg_q[1].size() != 0 ? src_msg_q[1][0] : '0;
    ot_rsp.valid <= src_msg_q[2].size() != 0;
    ot_rsp.data  <= src_msg_q[2].size() != 0 ? src_msg_q[2][0] : '0;
    it_rsp.valid <= src_msg_q[3].size() != 0;
    it_rsp.data  <= src_msg_q[3].size() != 0 ? src_msg_q[3][0] : '0;
    ot_dat.valid <= src_dat_q[0].size() != 0;
    ot_dat.data  <= src_dat_q[0].size() != 0 ? src_dat_q[0][0] : '0;
    it_dat.valid <= src_dat_q[1].size() != 0;
    it_dat.data  <= src_dat_q[1].size() != 0 ? src_dat_q[1][0] : '0;
    for (int l = 0; l < LINKS; l++) begin
      rx_req_valid[l] <= rx_msg_q[l][0].size() != 0;
      rx_req[l]       <= rx_msg_q[l][0].size() != 0 ? rx_msg_q[l][0][0] : '0;
      rx_snp_valid[l] <= rx_msg_q[l][1].size() != 0;
      rx_snp[l]       <= rx_msg_q[l][1].size() != 0 ? rx_msg_q[l][1][0] : '0;
      rx_rsp_valid[l] <= rx_msg_q[l][2].size() != 0 && rx_hidden[l][0] == 0;
      rx_rsp[l]       <= rx_msg_q[l][2].size() != 0 ? rx_msg_q[l][2][0] : '0;
      rx_dat_valid[l] <= rx_dat_q[l].size() != 0 && rx_hidden[l][1] == 0;
      rx_dat[l]       <= rx_dat_q[l].size() != 0 ? rx_dat_q[l][0] : '0;
      tx_req_ready[l] <= !generating || chance(tx_ready);
      tx_snp_ready[l] <= !generating || chance(tx_ready);
      tx_rsp_ready[l] <= !generating || chance(tx_ready);
      tx_dat_ready[l] <= !generating || chance(tx_ready);
    end
    it_req_in.ready   <= !generating || chance(unit_ready);
    it_snp_in.ready   <= !generating || chance(unit_ready);
    req_credit_return <= MAX_SOCKETS'($urandom());
    snp_credit_return <= MAX_SOCKETS'($urandom());
  endtask

  // The units always take RSP and DAT.
  assign ot_rsp_in.ready = 1'b1;
  assign it_rsp_in.ready = 1'b1;
  assign xs_rsp_in.ready = 1'b1;
  assign ot_dat_in.ready = 1'b1;
  assign it_dat_in.ready = 1'b1;
  assign xs_dat_in.ready = 1'b1;

  // ---------------------------------------------------------------------------
  // CHECKS, UNITS TO LINKS
  // ---------------------------------------------------------------------------
  // A source pops a message exactly when one link takes it, so each pop is
  // matched against the links in the same cycle.
  task automatic check_tx_msg(string name, logic valid, logic ready, link_msg_t m, int kind, int s);
    int hits;
    int want;
    if (!(valid && ready)) return;
    if (src_msg_q[s].size() == 0 || src_msg_q[s][0] != m) begin
      $error("%s: source sent a message it does not hold", name);
      errors++;
      return;
    end
    want = link_to(int'(m.socket));
    hits = 0;
    for (int l = 0; l < LINKS; l++) begin
      case (kind)
        C_REQ:
        if (tx_req_valid[l] && tx_req_ready[l] && tx_req[l] == m) begin
          hits++;
          if (l != want) begin
            $error("%s: message for socket %0d left on link %0d", name, m.socket, l);
            errors++;
          end
        end
        C_SNP:
        if (tx_snp_valid[l] && tx_snp_ready[l] && tx_snp[l] == m) begin
          hits++;
          if (l != want) begin
            $error("%s: message for socket %0d left on link %0d", name, m.socket, l);
            errors++;
          end
        end
        default:
        if (tx_rsp_valid[l] && tx_rsp_ready[l] && tx_rsp[l] == m) begin
          hits++;
          if (l != want) begin
            $error("%s: message for socket %0d left on link %0d", name, m.socket, l);
            errors++;
          end
        end
      endcase
    end
    if (hits != 1) begin
      $error("%s: popped message taken by %0d links", name, hits);
      errors++;
    end
    void'(src_msg_q[s].pop_front());
    routed++;
  endtask

  task automatic check_tx_dat(string name, logic valid, logic ready, link_dat_t d, int s);
    int hits;
    if (!(valid && ready)) return;
    if (src_dat_q[s].size() == 0 || src_dat_q[s][0] != d) begin
      $error("%s: source sent a flit it does not hold", name);
      errors++;
      return;
    end
    hits = 0;
    for (int l = 0; l < LINKS; l++) begin
      if (tx_dat_valid[l] && tx_dat_ready[l] && tx_dat[l] == d) begin
        hits++;
        if (l != link_to(int'(d.socket))) begin
          $error("%s: flit for socket %0d left on link %0d", name, d.socket, l);
          errors++;
        end
      end
    end
    if (hits != 1) begin
      $error("%s: popped flit taken by %0d links", name, hits);
      errors++;
    end
    void'(src_dat_q[s].pop_front());
    routed++;
  endtask

  task automatic count_link_takes(ref int takes);
    takes = 0;
    for (int l = 0; l < LINKS; l++) begin
      takes += int'(tx_req_valid[l] && tx_req_ready[l]);
      takes += int'(tx_snp_valid[l] && tx_snp_ready[l]);
      takes += int'(tx_rsp_valid[l] && tx_rsp_ready[l]);
      takes += int'(tx_dat_valid[l] && tx_dat_ready[l]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // CHECKS, LINKS TO UNITS
  // ---------------------------------------------------------------------------
  // A unit takes a message exactly when the switch pops it from one link. It
  // must be that link's oldest of the class, carry the link's peer as its
  // socket and go to the unit that its kind names.
  task automatic check_rx_msg(string name, int unit, int kind, logic valid, logic ready,
                              link_msg_t got);
    int from;
    link_msg_t want;
    if (!(valid && ready)) return;
    from = -1;
    for (int l = 0; l < LINKS; l++) begin
      if (rx_msg_q[l][kind].size() != 0 && got.addr == rx_msg_q[l][kind][0].addr &&
          int'(got.socket) == peer_of(
              l
          )) begin
        from = l;
      end
    end
    if (from < 0) begin
      $error("%s: message %0h is no link's oldest", name, got.addr);
      errors++;
      return;
    end
    want = rx_msg_q[from][kind][0];
    want.socket = socket_t'(peer_of(from));
    if (got != want) begin
      $error("%s: message from link %0d changed on the way", name, from);
      errors++;
    end
    if (kind == C_RSP && rsp_unit_of(got) != unit) begin
      $error("%s: RSP op %0d delivered to the wrong unit", name, got.op);
      errors++;
    end
    case (kind)
      C_REQ:
      if (!rx_req_ready[from]) begin
        $error("%s: link %0d not popped", name, from);
        errors++;
      end
      C_SNP:
      if (!rx_snp_ready[from]) begin
        $error("%s: link %0d not popped", name, from);
        errors++;
      end
      default:
      if (!rx_rsp_ready[from]) begin
        $error("%s: link %0d not popped", name, from);
        errors++;
      end
    endcase
    void'(rx_msg_q[from][kind].pop_front());
    delivered++;
  endtask

  task automatic check_rx_dat(string name, int unit, logic valid, logic ready, link_dat_t got);
    int from;
    link_dat_t want;
    if (!(valid && ready)) return;
    from = -1;
    for (int l = 0; l < LINKS; l++) begin
      if (rx_dat_q[l].size() != 0 && got.data == rx_dat_q[l][0].data && int'(got.socket) == peer_of(
              l
          )) begin
        from = l;
      end
    end
    if (from < 0) begin
      $error("%s: flit is no link's oldest", name);
      errors++;
      return;
    end
    want = rx_dat_q[from][0];
    want.socket = socket_t'(peer_of(from));
    if (got != want || dat_unit_of(got) != unit || !rx_dat_ready[from]) begin
      $error("%s: flit from link %0d changed, misrouted or not popped", name, from);
      errors++;
    end
    void'(rx_dat_q[from].pop_front());
    delivered++;
  endtask

  // Every pop must belong to a delivery, so pops and deliveries are counted.
  task automatic count_link_pops(ref int pops);
    pops = 0;
    for (int l = 0; l < LINKS; l++) begin
      pops += int'(rx_req_valid[l] && rx_req_ready[l]);
      pops += int'(rx_snp_valid[l] && rx_snp_ready[l]);
      pops += int'(rx_rsp_valid[l] && rx_rsp_ready[l]);
      pops += int'(rx_dat_valid[l] && rx_dat_ready[l]);
    end
  endtask

  // A link that keeps offering while other links are served is passed over
  // at most once by each of them.
  task automatic check_fairness();
    logic [LINKS-1:0] offer[RX_CLASSES];
    logic [LINKS-1:0] served[RX_CLASSES];
    int unit_of_link[RX_CLASSES][LINKS];
    offer[C_REQ]  = rx_req_valid;
    offer[C_SNP]  = rx_snp_valid;
    offer[C_RSP]  = rx_rsp_valid;
    offer[C_DAT]  = rx_dat_valid;
    served[C_REQ] = rx_req_valid & rx_req_ready;
    served[C_SNP] = rx_snp_valid & rx_snp_ready;
    served[C_RSP] = rx_rsp_valid & rx_rsp_ready;
    served[C_DAT] = rx_dat_valid & rx_dat_ready;
    for (int l = 0; l < LINKS; l++) begin
      unit_of_link[C_REQ][l] = 1;
      unit_of_link[C_SNP][l] = 1;
      unit_of_link[C_RSP][l] = rsp_unit_of(rx_rsp[l]);
      unit_of_link[C_DAT][l] = dat_unit_of(rx_dat[l]);
    end
    for (int c = 0; c < RX_CLASSES; c++) begin
      for (int l = 0; l < LINKS; l++) begin
        if (!offer[c][l] || served[c][l]) begin
          passed_over[l][c] = 0;
        end else begin
          for (int k = 0; k < LINKS; k++) begin
            if (k != l && served[c][k] && unit_of_link[c][k] == unit_of_link[c][l]) begin
              passed_over[l][c]++;
              passes++;
            end
          end
          if (passed_over[l][c] > max_passed) max_passed = passed_over[l][c];
          if (passed_over[l][c] > LINKS - 1) begin
            $error("link %0d class %0d passed over %0d times", l, c, passed_over[l][c]);
            errors++;
          end
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // GENERATION
  // ---------------------------------------------------------------------------
  task automatic generate_traffic();
    int choice;
    for (int s = 0; s < 4; s++) begin
      if (src_msg_q[s].size() < 4 && chance(tx_rate)) begin
        link_msg_t m;
        m = make_msg(s == 0 ? VC_REQ : s == 1 ? VC_SNP : VC_RSP, -1);
        m.socket = socket_t'(random_peer());
        src_msg_q[s].push_back(m);
        generated++;
      end
    end
    for (int s = 0; s < 2; s++) begin
      if (src_dat_q[s].size() < 4 && chance(tx_rate)) begin
        link_dat_t d0;
        link_dat_t d1;
        d0 = make_dat(-1, 1'b0);
        d1 = make_dat(-1, 1'b1);
        d0.socket = socket_t'(random_peer());
        d1.socket = d0.socket;
        src_dat_q[s].push_back(d0);
        src_dat_q[s].push_back(d1);
        generated += 2;
      end
    end
    choice = focus > 0 ? focus - 1 : -1;
    for (int l = 0; l < LINKS; l++) begin
      for (int c = 0; c < 3; c++) begin
        if (rx_msg_q[l][c].size() < 8 && chance(rx_rate)) begin
          rx_msg_q[l][c].push_back(make_msg(c == 0 ? VC_REQ : c == 1 ? VC_SNP : VC_RSP, choice));
          generated++;
        end
      end
      if (rx_dat_q[l].size() < 8 && chance(rx_rate)) begin
        rx_dat_q[l].push_back(make_dat(choice, 1'(rx_dat_q[l].size() % 2)));
        generated++;
      end
    end
  endtask

  // An unserved RSP or DAT offer may leave for one to three cycles, as the
  // link's hold queue does when it stores the message.
  task automatic update_withdrawals();
    for (int l = 0; l < LINKS; l++) begin
      if (rx_hidden[l][0] != 0) rx_hidden[l][0]--;
      else if (rx_rsp_valid[l] && !rx_rsp_ready[l] && chance(withdraw))
        rx_hidden[l][0] = $urandom_range(1, 3);
      if (rx_hidden[l][1] != 0) rx_hidden[l][1]--;
      else if (rx_dat_valid[l] && !rx_dat_ready[l] && chance(withdraw))
        rx_hidden[l][1] = $urandom_range(1, 3);
    end
  endtask

  // ---------------------------------------------------------------------------
  // MAIN LOOP
  // ---------------------------------------------------------------------------
  int cycle = 0;

  always @(posedge clk) begin
    int takes;
    int pops;
    int pops_before;
    int routed_before;
    cycle++;
    if (rst_n) begin
      // credit returns go to the link of the returning socket
      for (int l = 0; l < LINKS; l++) begin
        if (link_req_credit_return[l] != req_credit_return[peer_of(
                l
            )] || link_snp_credit_return[l] != snp_credit_return[peer_of(
                l
            )]) begin
          $error("credit return of socket %0d not on link %0d", peer_of(l), l);
          errors++;
        end
      end

      routed_before = routed;
      check_tx_msg("ot_req", ot_req.valid, ot_req.ready, ot_req.data, C_REQ, 0);
      check_tx_msg("xs_snp", xs_snp.valid, xs_snp.ready, xs_snp.data, C_SNP, 1);
      check_tx_msg("ot_rsp", ot_rsp.valid, ot_rsp.ready, ot_rsp.data, C_RSP, 2);
      check_tx_msg("it_rsp", it_rsp.valid, it_rsp.ready, it_rsp.data, C_RSP, 3);
      check_tx_dat("ot_dat", ot_dat.valid, ot_dat.ready, ot_dat.data, 0);
      check_tx_dat("it_dat", it_dat.valid, it_dat.ready, it_dat.data, 1);
      count_link_takes(takes);
      if (takes != routed - routed_before) begin
        $error("links took %0d messages, sources sent %0d", takes, routed - routed_before);
        errors++;
      end

      check_fairness();
      count_link_pops(pops);
      pops_before = delivered;
      check_rx_msg("it_req_in", 1, C_REQ, it_req_in.valid, it_req_in.ready, it_req_in.data);
      check_rx_msg("it_snp_in", 1, C_SNP, it_snp_in.valid, it_snp_in.ready, it_snp_in.data);
      check_rx_msg("ot_rsp_in", 0, C_RSP, ot_rsp_in.valid, ot_rsp_in.ready, ot_rsp_in.data);
      check_rx_msg("it_rsp_in", 1, C_RSP, it_rsp_in.valid, it_rsp_in.ready, it_rsp_in.data);
      check_rx_msg("xs_rsp_in", 2, C_RSP, xs_rsp_in.valid, xs_rsp_in.ready, xs_rsp_in.data);
      check_rx_dat("ot_dat_in", 0, ot_dat_in.valid, ot_dat_in.ready, ot_dat_in.data);
      check_rx_dat("it_dat_in", 1, it_dat_in.valid, it_dat_in.ready, it_dat_in.data);
      check_rx_dat("xs_dat_in", 2, xs_dat_in.valid, xs_dat_in.ready, xs_dat_in.data);
      if (pops != delivered - pops_before) begin
        $error("links gave %0d messages, units took %0d", pops, delivered - pops_before);
        errors++;
      end

      update_withdrawals();
      if (generating) generate_traffic();
    end
    drive();
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  function automatic int left_over();
    int n;
    n = 0;
    for (int s = 0; s < 4; s++) n += src_msg_q[s].size();
    for (int s = 0; s < 2; s++) n += src_dat_q[s].size();
    for (int l = 0; l < LINKS; l++) begin
      for (int c = 0; c < 3; c++) n += rx_msg_q[l][c].size();
      n += rx_dat_q[l].size();
    end
    return n;
  endfunction

  initial begin
    string test;
    int drain;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("self=%d", self_socket));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("tx_rate=%d", tx_rate));
    void'($value$plusargs("rx_rate=%d", rx_rate));
    void'($value$plusargs("tx_ready=%d", tx_ready));
    void'($value$plusargs("unit_ready=%d", unit_ready));
    void'($value$plusargs("withdraw=%d", withdraw));
    void'($value$plusargs("focus=%d", focus));
    if (!$value$plusargs("test=%s", test)) test = "unnamed";
    void'($urandom(seed));
    socket_id = socket_t'(self_socket);
    for (int l = 0; l < LINKS; l++) rx_hidden[l] = '{0, 0};

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    generating = 1'b1;
    repeat (cycles) @(posedge clk);
    generating = 1'b0;
    drain = 0;
    while (left_over() != 0 && drain < DRAIN_CYCLES) begin
      @(posedge clk);
      drain++;
    end
    repeat (4) @(posedge clk);

    $display("%s: %0d generated, %0d routed to links, %0d delivered to units", test, generated,
             routed, delivered);
    $display("%s: %0d links passed over, a link passed over at most %0d times in a row", test,
             passes, max_passed);
    if (left_over() != 0) begin
      $error("%0d messages never left the switch", left_over());
      errors++;
    end
    if (routed + delivered != generated) begin
      $error("generated %0d, accounted %0d", generated, routed + delivered);
      errors++;
    end
    if (focus > 0 && passes == 0) begin
      $error("no merge happened in a merge test");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
  end

  // ---------------------------------------------------------------------------
  // CHECKER
  // ---------------------------------------------------------------------------
  bind sfx_link_switch sfx_link_switch_chk #(
      .SOCKETS(SOCKETS)
  ) u_switch_chk (
      .clk            (clk),
      .rst_n          (rst_n),
      .ot_rsp_in_valid(ot_rsp_in.valid),
      .ot_rsp_in_ready(ot_rsp_in.ready),
      .it_rsp_in_valid(it_rsp_in.valid),
      .it_rsp_in_ready(it_rsp_in.ready),
      .xs_rsp_in_valid(xs_rsp_in.valid),
      .xs_rsp_in_ready(xs_rsp_in.ready),
      .ot_dat_in_valid(ot_dat_in.valid),
      .ot_dat_in_ready(ot_dat_in.ready),
      .it_dat_in_valid(it_dat_in.valid),
      .it_dat_in_ready(it_dat_in.ready),
      .xs_dat_in_valid(xs_dat_in.valid),
      .xs_dat_in_ready(xs_dat_in.ready),
      .it_req_in_valid(it_req_in.valid),
      .it_req_in_ready(it_req_in.ready),
      .it_req_in_data (it_req_in.data),
      .it_snp_in_valid(it_snp_in.valid),
      .it_snp_in_ready(it_snp_in.ready),
      .it_snp_in_data (it_snp_in.data),
      .tx_dat_valid   (tx_dat_valid),
      .tx_dat_ready   (tx_dat_ready),
      .tx_dat         (tx_dat),
      .rx_rsp_valid   (rx_rsp_valid),
      .rsp_unit       (rsp_unit),
      .rx_dat_valid   (rx_dat_valid),
      .dat_unit       (dat_unit)
  );

endmodule
