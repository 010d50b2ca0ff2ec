// Assertions on the fabric port: reset behaviour, credits, queue bounds and handshakes.
module sfx_fabric_port_chk
  import sfx_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic     [REQUESTERS-1:0] fab_req_in_credit,
    input logic                      fab_snp_in_credit,
    input logic                      fab_rsp_in_credit,
    input logic                      fab_dat_in_credit,
    input logic                      fab_req_out_valid,
    input logic                      fab_snp_out_valid,
    input logic                      fab_rsp_out_valid,
    input logic                      fab_dat_out_valid,
    input logic     [REQUESTERS-1:0] request_push,
    input logic     [           1:0] request_count    [REQUESTERS],
    input logic                      rsp_push,
    input logic     [           4:0] rsp_count,
    input logic                      foreign_push,
    input logic     [           4:0] foreign_count,
    input logic     [           7:0] req_credits,
    input logic     [           7:0] wb_credits,
    input logic     [           7:0] snp_credits,
    input logic     [           7:0] rsp_credits,
    input logic     [           7:0] dat_credits,
    input logic                      req_read_sent,
    input logic                      req_wb_sent,
    input logic                      snp_sent,
    input logic                      rsp_sent,
    input logic                      dat_sent,
    input logic                      xs_snp_valid,
    input logic                      xs_snp_ready,
    input fab_snp_t                  xs_snp_data,
    input logic                      ot_rsp_valid,
    input logic                      ot_rsp_ready,
    input fab_rsp_t                  ot_rsp_data,
    input logic                      it_rsp_valid,
    input logic                      it_rsp_ready,
    input fab_rsp_t                  it_rsp_data,
    input logic                      ot_dat_valid,
    input logic                      ot_dat_ready,
    input fab_dat_t                  ot_dat_data,
    input logic                      it_dat_valid,
    input logic                      it_dat_ready,
    input fab_dat_t                  it_dat_data,
    input logic                      self_push,                      // self-snoop FIFO write
    input logic                      dat_push,                       // data FIFO write

    // ingress slot frees and the credits each class still owes
    input logic [REQUESTERS-1:0] request_free,
    input logic                  xs_rsp_valid,
    input logic                  xs_rsp_ready,
    input logic                  dat_drop,
    input logic [           1:0] request_owed[REQUESTERS],
    input logic [           4:0] snp_owed,
    input logic [           4:0] rsp_owed,
    input logic [           4:0] dat_owed
);

  // Reset edges seen so far. Checker state starts from its initial value
  // because the first reset edge has not yet cleared the design.
  int reset_edges = 0;

  always @(posedge clk) begin
    if (!rst_n) reset_edges <= reset_edges + 1;
    else reset_edges <= 0;
  end

  // RESET
  // Registered outputs are cleared by the first reset edge; from the second
  // reset cycle on nothing may be valid and no credit may pulse.
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n && reset_edges != 0 |-> fab_req_in_credit == '0 && !fab_snp_in_credit && !fab_rsp_in_credit && !fab_dat_in_credit &&
      !fab_req_out_valid && !fab_snp_out_valid && !fab_rsp_out_valid && !fab_dat_out_valid)
  else $error("fabric port active during reset");

  // Nothing from the fabric enters a queue while rst_n is low.
  a_no_ingress_in_reset :
  assert property (@(posedge clk) !rst_n |-> request_push == '0 && !rsp_push && !foreign_push &&
      !self_push && !dat_push)
  else $error("fabric port took a message during reset");

  // The first cycle after reset has no egress credit yet.
  a_no_egress_first_cycle :
  assert property (@(posedge clk) rst_n && !$past(
      rst_n
  ) |-> !fab_req_out_valid && !fab_snp_out_valid && !fab_rsp_out_valid && !fab_dat_out_valid)
  else $error("fabric port sent in the first cycle after reset");

  // INGRESS BOUNDS
  // An overflow means the fabric sent without a credit.
  for (genvar r = 0; r < REQUESTERS; r++) begin : g_requester
    a_request_queue :
    assert property (@(posedge clk) disable iff (!rst_n)
                     request_push[r] |-> request_count[r] < 2'(REQ_QUEUE_DEPTH))
    else $error("request queue %0d overflow", r);
  end

  a_rsp_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_push |-> rsp_count < 5'd16)
  else $error("response ingress FIFO overflow");

  a_foreign_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) foreign_push |-> foreign_count < 5'd16)
  else $error("snoop ingress FIFO overflow");

  // EGRESS CREDITS
  a_req_credit :
  assert property (@(posedge clk) disable iff (!rst_n) req_read_sent |-> req_credits != '0)
  else $error("read request sent without a credit");

  a_wb_credit :
  assert property (@(posedge clk) disable iff (!rst_n) req_wb_sent |-> wb_credits != '0)
  else $error("writeback request sent without a credit");

  a_snp_credit :
  assert property (@(posedge clk) disable iff (!rst_n) snp_sent |-> snp_credits != '0)
  else $error("snoop sent without a credit");

  a_rsp_credit :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_sent |-> rsp_credits != '0)
  else $error("response sent without a credit");

  a_dat_credit :
  assert property (@(posedge clk) disable iff (!rst_n) dat_sent |-> dat_credits != '0)
  else $error("data sent without a credit");

  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_credits != '1 && wb_credits != '1 && snp_credits != '1 &&
                   rsp_credits != '1 && dat_credits != '1)
  else $error("egress credit counter at its limit");

  // HANDSHAKES TOWARD THE UNITS
  // A self-snoop may take the place of a foreign snoop that the export engine
  // has not taken, so that self-snoops never wait behind foreign ones. Any
  // other offered snoop stays until it is taken.
  a_xs_snp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   xs_snp_valid && !xs_snp_ready |=>
                   xs_snp_valid && ($stable(
      xs_snp_data
  ) || (!$past(
      xs_snp_data.self_snoop
  ) && xs_snp_data.self_snoop)))
  else $error("snoop toward the export engine changed before it was taken");

  a_ot_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ot_rsp_valid && !ot_rsp_ready |=> ot_rsp_valid && $stable(
      ot_rsp_data
  ))
  else $error("response toward the outbound tracker changed before it was taken");

  a_it_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   it_rsp_valid && !it_rsp_ready |=> it_rsp_valid && $stable(
      it_rsp_data
  ))
  else $error("response toward the inbound tracker changed before it was taken");

  a_ot_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ot_dat_valid && !ot_dat_ready |=> ot_dat_valid && $stable(
      ot_dat_data
  ))
  else $error("data toward the outbound tracker changed before it was taken");

  a_it_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   it_dat_valid && !it_dat_ready |=> it_dat_valid && $stable(
      it_dat_data
  ))
  else $error("data toward the inbound tracker changed before it was taken");

  // INGRESS CREDIT POOLS
  // Per class, the credits the fabric holds, the pulse on the wire, the
  // occupied slots and the credits still owed make up the pool. Held credits
  // and occupied slots are counted from the port's pins and the unit-side
  // handshakes, as in the formal proof of the fabric port.
  localparam int COUNT_W = 8;
  localparam int SLOTS = 16;

  typedef logic [COUNT_W-1:0] count_t;

  count_t held_req[REQUESTERS];
  count_t queued_req[REQUESTERS];
  count_t held_snp;
  count_t queued_snp;
  count_t held_rsp;
  count_t queued_rsp;
  count_t held_dat;
  count_t queued_dat;
  logic snp_free;
  logic rsp_free;
  logic dat_free;

  assign snp_free = xs_snp_valid && xs_snp_ready && !xs_snp_data.self_snoop;
  assign rsp_free = (ot_rsp_valid && ot_rsp_ready) || (it_rsp_valid && it_rsp_ready) ||
      (xs_rsp_valid && xs_rsp_ready);
  assign dat_free = (ot_dat_valid && ot_dat_ready) || (it_dat_valid && it_dat_ready) || dat_drop;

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
        held_req[r]   <= held_req[r] + count_t'(fab_req_in_credit[r]) - count_t'(request_push[r]);
        queued_req[r] <= queued_req[r] + count_t'(request_push[r]) - count_t'(request_free[r]);
      end
      held_snp   <= held_snp + count_t'(fab_snp_in_credit) - count_t'(foreign_push);
      queued_snp <= queued_snp + count_t'(foreign_push) - count_t'(snp_free);
      held_rsp   <= held_rsp + count_t'(fab_rsp_in_credit) - count_t'(rsp_push);
      queued_rsp <= queued_rsp + count_t'(rsp_push) - count_t'(rsp_free);
      held_dat   <= held_dat + count_t'(fab_dat_in_credit) - count_t'(dat_push);
      queued_dat <= queued_dat + count_t'(dat_push) - count_t'(dat_free);
    end
  end

  for (genvar r = 0; r < REQUESTERS; r++) begin : g_request_pool
    a_req_pool :
    assert property (@(posedge clk) disable iff (!rst_n)
        held_req[r] + count_t'(fab_req_in_credit[r]) + queued_req[r] + count_t'(request_owed[r]) ==
        count_t'(REQ_QUEUE_DEPTH))
    else $error("request credits of requester %0d do not add up to the queue depth", r);
  end

  a_snp_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_snp + count_t'(fab_snp_in_credit) + queued_snp + count_t'(snp_owed) ==
      count_t'(XSNP_ENTRIES))
  else $error("snoop credits do not add up to the snoop entries");

  a_rsp_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_rsp + count_t'(fab_rsp_in_credit) + queued_rsp + count_t'(rsp_owed) == count_t'(SLOTS))
  else $error("response credits do not add up to the response slots");

  a_dat_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_dat + count_t'(fab_dat_in_credit) + queued_dat + count_t'(dat_owed) == count_t'(SLOTS))
  else $error("data credits do not add up to the data slots");

  // ONE CLASS OUT OF CREDIT
  c_starved_other_moves :
  cover property (@(posedge clk) disable iff (!rst_n)
      (req_credits == '0 && (snp_sent || rsp_sent || dat_sent)) ||
      (snp_credits == '0 && (req_read_sent || rsp_sent || dat_sent)) ||
      (rsp_credits == '0 && (req_read_sent || snp_sent || dat_sent)) ||
      (dat_credits == '0 && (req_read_sent || snp_sent || rsp_sent)));

endmodule
