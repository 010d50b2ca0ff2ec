// Fabric port between a credit-keeping fabric and free units, for the formal credit proof.
module sfx_fabric_port_fv
  import sfx_pkg::*;
#(
    parameter int EGRESS_POOL = 3  // fabric slots per egress class
) (
    input logic clk,
    input logic rst_n,

    // fabric toward the port
    input logic              req_send,
    input node_t             req_src,
    input logic              req_unmapped,
    input logic              snp_send,
    input logic              snp_self,
    input logic              rsp_send,
    input tag_space_e        rsp_space,
    input logic              dat_send,
    input tag_space_e        dat_space,
    input fab_dat_op_e       dat_op,
    input logic        [4:0] fabric_grant,  // read, writeback, snoop, response, data
    input logic        [4:0] fabric_free,

    // units
    input logic [REQUESTERS-1:0] arb_pop,
    input logic [           5:0] unit_ready,  // xs_snp, ot_rsp, it_rsp, xs_rsp, ot_dat, it_dat
    input logic [           1:0] req_offer,   // it_req, xs_req
    input logic [           1:0] req_wb,
    input logic                  snp_offer,
    input logic [           2:0] rsp_offer,   // ot, it, xs
    input logic [           2:0] dat_offer,
    input logic                  isolated
);

  localparam int CLASSES = 5;
  localparam int REQ_POOL = REQ_QUEUE_DEPTH;
  localparam int SNP_POOL = XSNP_ENTRIES;
  localparam int RSP_POOL = 16;
  localparam int DAT_POOL = 16;
  localparam int COUNT_W = 8;

  typedef logic [COUNT_W-1:0] count_t;

  // ---------------------------------------------------------------------------
  // RESET AND CONFIGURATION
  // ---------------------------------------------------------------------------
  logic first_cycle = 1'b1;
  logic isolated_q;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    isolated_q  <= isolated;
  end

  always_comb begin
    assume (rst_n == !first_cycle);
    if (!first_cycle) assume (isolated == isolated_q);
  end

  // ---------------------------------------------------------------------------
  // PORT
  // ---------------------------------------------------------------------------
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
  ) xs_snp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_rsp_t)
  ) ot_rsp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_rsp_t)
  ) it_rsp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_rsp_t)
  ) xs_rsp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_dat_t)
  ) ot_dat (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_dat_t)
  ) it_dat (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_req_t)
  ) it_req (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_req_t)
  ) xs_req (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_snp_t)
  ) it_snp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_rsp_t)
  ) ot_rsp_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_rsp_t)
  ) it_rsp_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_rsp_t)
  ) xs_rsp_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_dat_t)
  ) ot_dat_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_dat_t)
  ) it_dat_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sfx_stream_if #(
      .T(fab_dat_t)
  ) xs_dat_out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Block 0 is homed at socket 1 and every other block is unmapped, so a
  // request is either queued for the arbiter or completed with an error.
  always_comb begin
    cfg.socket_id         = '0;
    cfg.addr_map          = '{default: '0};
    cfg.addr_map[0].valid = 1'b1;
    cfg.addr_map[0].home  = socket_t'(1);
    cfg.rotate_quantum    = 16'd1;
    cfg.replay_limit      = 8'd8;
    cfg.bi_pack_timeout   = 8'd16;
    cfg.filter_wake_delay = 8'd8;
    cfg.standby_idle      = 16'd64;
    cfg.sleep_idle        = 16'd1024;
    cfg.pm_enable         = 1'b0;
    cfg.group_force_on    = '0;
    cfg.isolated          = isolated;
  end

  // Payloads are constant apart from the fields that steer a message.
  fab_req_t req_in;
  fab_snp_t snp_in;
  fab_rsp_t rsp_in;
  fab_dat_t dat_in;

  always_comb begin
    req_in            = '0;
    req_in.src        = req_src;
    req_in.addr       = req_unmapped ? {1'b1, (LINE_W - 1)'(0)} : '0;
    snp_in            = '0;
    snp_in.self_snoop = snp_self;
    rsp_in            = '0;
    rsp_in.tag        = {rsp_space, (HOME_TAG_W - 2)'(0)};
    dat_in            = '0;
    dat_in.op         = dat_op;
    dat_in.tag        = {dat_space, (HOME_TAG_W - 2)'(0)};
  end

  assign arb.pop      = arb_pop;
  assign xs_snp.ready = unit_ready[0];
  assign ot_rsp.ready = unit_ready[1];
  assign it_rsp.ready = unit_ready[2];
  assign xs_rsp.ready = unit_ready[3];
  assign ot_dat.ready = unit_ready[4];
  assign it_dat.ready = unit_ready[5];

  always_comb begin
    it_req.valid     = req_offer[0];
    it_req.data      = '0;
    it_req.data.op   = req_wb[0] ? FREQ_WB : FREQ_RD_SHARED;
    xs_req.valid     = req_offer[1];
    xs_req.data      = '0;
    xs_req.data.op   = req_wb[1] ? FREQ_WB : FREQ_RD_SHARED;
    it_snp.valid     = snp_offer;
    it_snp.data      = '0;
    ot_rsp_out.valid = rsp_offer[0];
    ot_rsp_out.data  = '0;
    it_rsp_out.valid = rsp_offer[1];
    it_rsp_out.data  = '0;
    xs_rsp_out.valid = rsp_offer[2];
    xs_rsp_out.data  = '0;
    ot_dat_out.valid = dat_offer[0];
    ot_dat_out.data  = '0;
    it_dat_out.valid = dat_offer[1];
    it_dat_out.data  = '0;
    xs_dat_out.valid = dat_offer[2];
    xs_dat_out.data  = '0;
  end

  logic     [REQUESTERS-1:0] req_credit;
  logic                      snp_credit;
  logic                      rsp_credit;
  logic                      dat_credit;
  logic                      req_out_valid;
  fab_req_t                  req_out;
  logic                      snp_out_valid;
  logic                      rsp_out_valid;
  logic                      dat_out_valid;
  logic     [   CLASSES-1:0] grant;

  /* verilator lint_off PINCONNECTEMPTY */
  sfx_fabric_port u_port (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg.user),
      .fab_req_in_valid  (req_send),
      .fab_req_in        (req_in),
      .fab_req_in_credit (req_credit),
      .fab_snp_in_valid  (snp_send),
      .fab_snp_in        (snp_in),
      .fab_snp_in_credit (snp_credit),
      .fab_rsp_in_valid  (rsp_send),
      .fab_rsp_in        (rsp_in),
      .fab_rsp_in_credit (rsp_credit),
      .fab_dat_in_valid  (dat_send),
      .fab_dat_in        (dat_in),
      .fab_dat_in_credit (dat_credit),
      .fab_req_out_valid (req_out_valid),
      .fab_req_out       (req_out),
      .fab_req_out_credit(grant[0]),
      .fab_wb_out_credit (grant[1]),
      .fab_snp_out_valid (snp_out_valid),
      .fab_snp_out       (),
      .fab_snp_out_credit(grant[2]),
      .fab_rsp_out_valid (rsp_out_valid),
      .fab_rsp_out       (),
      .fab_rsp_out_credit(grant[3]),
      .fab_dat_out_valid (dat_out_valid),
      .fab_dat_out       (),
      .fab_dat_out_credit(grant[4]),
      .arb               (arb.port),
      .xs_snp            (xs_snp.src),
      .ot_rsp            (ot_rsp.src),
      .it_rsp            (it_rsp.src),
      .xs_rsp            (xs_rsp.src),
      .ot_dat            (ot_dat.src),
      .it_dat            (it_dat.src),
      .it_req            (it_req.dst),
      .xs_req            (xs_req.dst),
      .it_snp            (it_snp.dst),
      .ot_rsp_out        (ot_rsp_out.dst),
      .it_rsp_out        (it_rsp_out.dst),
      .xs_rsp_out        (xs_rsp_out.dst),
      .ot_dat_out        (ot_dat_out.dst),
      .it_dat_out        (it_dat_out.dst),
      .xs_dat_out        (xs_dat_out.dst),
      .err               ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // INGRESS BOOKKEEPING
  // ---------------------------------------------------------------------------
  // Credits the fabric holds count every pulse once it is seen, and a free is
  // seen where the message leaves at a unit port. Two frees have no unit port
  // of their own: the error completion of a request to an unmapped address
  // and the drop of a data beat that no context takes.
  count_t held_req[REQUESTERS];
  count_t queued_req[REQUESTERS];
  count_t held_snp;
  count_t queued_snp;
  count_t held_rsp;
  count_t queued_rsp;
  count_t held_dat;
  count_t queued_dat;

  logic [REQUESTERS-1:0] req_push;
  logic [REQUESTERS-1:0] req_free;
  logic snp_push;
  logic snp_free;
  logic rsp_free;
  logic dat_free;

  always_comb begin
    for (int r = 0; r < REQUESTERS; r++) begin
      req_push[r] = req_send && req_src == node_t'(r);
      req_free[r] = arb_pop[r] || u_port.u_req_queues.error_pop[r];
    end
  end

  assign snp_push = snp_send && !snp_self;
  assign snp_free = xs_snp.valid && xs_snp.ready && !xs_snp.data.self_snoop;
  assign rsp_free = (ot_rsp.valid && ot_rsp.ready) || (it_rsp.valid && it_rsp.ready) ||
      (xs_rsp.valid && xs_rsp.ready);
  assign dat_free = (ot_dat.valid && ot_dat.ready) || (it_dat.valid && it_dat.ready) ||
      u_port.dat_drop;

  // The fabric sends a foreign snoop, a response, data or a request from a
  // requester only on a credit it holds. Self-snoops and requests from nodes
  // above the requesters take no credit. The arbiter pops only a valid head.
  // Requests come from requesters 0 and 1 and from the first node above the
  // requesters. The queues are copies of one generate block, and two of them
  // are enough to show error completions taken in requester order.
  always_comb begin
    assume (req_src == node_t'(0) || req_src == node_t'(1) || req_src == node_t'(REQUESTERS));
    if (!first_cycle) begin
      for (int r = 0; r < REQUESTERS; r++) begin
        if (req_push[r]) assume (held_req[r] != '0);
        assume (!arb_pop[r] || arb.valid[r]);
      end
      if (snp_push) assume (held_snp != '0);
      if (rsp_send) assume (held_rsp != '0);
      if (dat_send) assume (held_dat != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < REQUESTERS; r++) begin
        held_req[r]   <= '0;
        queued_req[r] <= '0;
      end
      held_snp   <= '0;
      queued_snp <= '0;
      held_rsp   <= '0;
      queued_rsp <= '0;
      held_dat   <= '0;
      queued_dat <= '0;
    end else begin
      for (int r = 0; r < REQUESTERS; r++) begin
        held_req[r]   <= held_req[r] + count_t'(req_credit[r]) - count_t'(req_push[r]);
        queued_req[r] <= queued_req[r] + count_t'(req_push[r]) - count_t'(req_free[r]);
      end
      held_snp   <= held_snp + count_t'(snp_credit) - count_t'(snp_push);
      queued_snp <= queued_snp + count_t'(snp_push) - count_t'(snp_free);
      held_rsp   <= held_rsp + count_t'(rsp_credit) - count_t'(rsp_send);
      queued_rsp <= queued_rsp + count_t'(rsp_send) - count_t'(rsp_free);
      held_dat   <= held_dat + count_t'(dat_credit) - count_t'(dat_send);
      queued_dat <= queued_dat + count_t'(dat_send) - count_t'(dat_free);
    end
  end

  // ---------------------------------------------------------------------------
  // EGRESS FABRIC
  // ---------------------------------------------------------------------------
  // Each class has EGRESS_POOL slots. The fabric grants a credit for a free
  // slot when the solver asks, and frees a busy slot likewise.
  count_t free_slots[CLASSES];
  count_t busy_slots[CLASSES];
  logic [CLASSES-1:0] arrive;
  logic [CLASSES-1:0] release_slot;
  count_t port_credits[CLASSES];

  assign arrive[0] = req_out_valid && req_out.op != FREQ_WB;
  assign arrive[1] = req_out_valid && req_out.op == FREQ_WB;
  assign arrive[2] = snp_out_valid;
  assign arrive[3] = rsp_out_valid;
  assign arrive[4] = dat_out_valid;

  assign port_credits[0] = count_t'(u_port.req_credits);
  assign port_credits[1] = count_t'(u_port.wb_credits);
  assign port_credits[2] = count_t'(u_port.snp_credits);
  assign port_credits[3] = count_t'(u_port.rsp_credits);
  assign port_credits[4] = count_t'(u_port.dat_credits);

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      grant[c] = rst_n && fabric_grant[c] && free_slots[c] != '0;
      release_slot[c] = rst_n && fabric_free[c] && busy_slots[c] != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CLASSES; c++) begin
        free_slots[c] <= count_t'(EGRESS_POOL);
        busy_slots[c] <= '0;
      end
    end else begin
      for (int c = 0; c < CLASSES; c++) begin
        free_slots[c] <= free_slots[c] - count_t'(grant[c]) + count_t'(release_slot[c]);
        busy_slots[c] <= busy_slots[c] + count_t'(arrive[c]) - count_t'(release_slot[c]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  // Per class, the credits the fabric holds, the pulse on the wire, the
  // credits the port still owes and the occupied slots make up the pool.
  for (genvar r = 0; r < REQUESTERS; r++) begin : g_requester
    always @(posedge clk) begin
      if (rst_n) begin
        a_req_pool :
        assert (held_req[r] + count_t'(req_credit[r]) + queued_req[r] +
                count_t'(u_port.u_req_queues.g_requester[r].u_credit.owed) == count_t'(REQ_POOL));
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_snp_pool :
      assert (held_snp + count_t'(snp_credit) + queued_snp + count_t'(u_port.u_snp_credit.owed) ==
              count_t'(SNP_POOL));
      a_rsp_pool :
      assert (held_rsp + count_t'(rsp_credit) + queued_rsp + count_t'(u_port.u_rsp_credit.owed) ==
              count_t'(RSP_POOL));
      a_dat_pool :
      assert (held_dat + count_t'(dat_credit) + queued_dat + count_t'(u_port.u_dat_credit.owed) ==
              count_t'(DAT_POOL));
      for (int c = 0; c < CLASSES; c++) begin
        assert (port_credits[c] + count_t'(arrive[c]) + busy_slots[c] + free_slots[c] ==
                count_t'(EGRESS_POOL));
      end
    end
  end

  // REACH
  // A credit granted beyond the pool was returned for a freed slot.
  count_t granted[4];  // requester 0, snoop, response, data
  count_t arrived_wb;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int g = 0; g < 4; g++) granted[g] <= '0;
      arrived_wb <= '0;
    end else begin
      granted[0] <= granted[0] + count_t'(req_credit[0]);
      granted[1] <= granted[1] + count_t'(snp_credit);
      granted[2] <= granted[2] + count_t'(rsp_credit);
      granted[3] <= granted[3] + count_t'(dat_credit);
      arrived_wb <= arrived_wb + count_t'(arrive[1]);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      c_req_returned : cover (granted[0] > count_t'(REQ_POOL));
      c_req_error_returned :
      cover (granted[0] > count_t'(REQ_POOL) && u_port.u_req_queues.error_pop[0]);
      c_snp_returned : cover (granted[1] > count_t'(SNP_POOL));
      c_rsp_returned : cover (granted[2] > count_t'(RSP_POOL));
      c_dat_returned : cover (granted[3] > count_t'(DAT_POOL));
      c_egress_reused : cover (arrived_wb > count_t'(EGRESS_POOL));
    end
  end

endmodule
