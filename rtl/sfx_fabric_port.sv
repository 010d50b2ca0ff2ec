// Fabric port: ingress queues and credits, egress arbitration and credit counters.
module sfx_fabric_port
  import sfx_pkg::*;
#(
    localparam int ERR_EVENTS = 2  // request decode, dropped data beat
) (
    input logic clk,
    input logic rst_n,
    sfx_cfg_if.user cfg,

    // FABRIC INGRESS
    input  logic                      fab_req_in_valid,
    input  fab_req_t                  fab_req_in,
    output logic     [REQUESTERS-1:0] fab_req_in_credit,
    input  logic                      fab_snp_in_valid,
    input  fab_snp_t                  fab_snp_in,
    output logic                      fab_snp_in_credit,
    input  logic                      fab_rsp_in_valid,
    input  fab_rsp_t                  fab_rsp_in,
    output logic                      fab_rsp_in_credit,
    input  logic                      fab_dat_in_valid,
    input  fab_dat_t                  fab_dat_in,
    output logic                      fab_dat_in_credit,

    // FABRIC EGRESS
    output logic     fab_req_out_valid,
    output fab_req_t fab_req_out,
    input  logic     fab_req_out_credit,
    input  logic     fab_wb_out_credit,
    output logic     fab_snp_out_valid,
    output fab_snp_t fab_snp_out,
    input  logic     fab_snp_out_credit,
    output logic     fab_rsp_out_valid,
    output fab_rsp_t fab_rsp_out,
    input  logic     fab_rsp_out_credit,
    output logic     fab_dat_out_valid,
    output fab_dat_t fab_dat_out,
    input  logic     fab_dat_out_credit,

    // TO THE UNITS
    sfx_req_arb_if.port arb,
    sfx_stream_if.src   xs_snp,
    sfx_stream_if.src   ot_rsp,
    sfx_stream_if.src   it_rsp,
    sfx_stream_if.src   xs_rsp,
    sfx_stream_if.src   ot_dat,
    sfx_stream_if.src   it_dat,

    // FROM THE UNITS
    sfx_stream_if.dst it_req,
    sfx_stream_if.dst xs_req,
    sfx_stream_if.dst it_snp,
    sfx_stream_if.dst ot_rsp_out,
    sfx_stream_if.dst it_rsp_out,
    sfx_stream_if.dst xs_rsp_out,
    sfx_stream_if.dst ot_dat_out,
    sfx_stream_if.dst it_dat_out,
    sfx_stream_if.dst xs_dat_out,

    // REGISTERED REQUEST, FOR THE LINK WAKE
    output logic       req_arrival_valid,
    output line_addr_t req_arrival_addr,

    output err_event_t err[ERR_EVENTS]
);

  localparam int SNP_CREDITS = XSNP_ENTRIES;
  localparam int SELF_SNOOPS = IN_ENTRIES;  // at most one per inbound entry
  localparam int RSP_SLOTS = 16;
  localparam int DAT_SLOTS = 16;
  localparam int OUT_CREDIT_W = 8;  // egress credit counters
  localparam int RSP_SOURCES = 4;  // outbound, inbound, export, own error completions
  localparam int DAT_SOURCES = 3;
  localparam int REQ_SOURCES = 2;
  localparam int RSP_COUNT_W = $clog2(RSP_SLOTS + 1);

  // REQUEST INGRESS
  logic err_comp_valid;
  fab_rsp_t err_comp;
  logic err_comp_ready;
  logic unmapped_valid;
  logic stray_valid;
  line_addr_t request_addr;

  // SNOOP INGRESS
  logic snp_in_accept;
  logic foreign_valid;
  fab_snp_t foreign_head;
  logic foreign_empty;
  // occupancies, read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(SNP_CREDITS+1)-1:0] foreign_count;
  logic [RSP_COUNT_W-1:0] rsp_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic self_valid;
  fab_snp_t self_head;
  logic self_ready;
  logic foreign_taken;

  // RESPONSE AND DATA INGRESS
  fab_rsp_t rsp_head;
  logic rsp_empty;
  tag_space_e rsp_head_space;
  logic rsp_pop;
  logic dat_valid;
  fab_dat_t dat_head;
  logic dat_ready;
  tag_space_e dat_head_space;
  logic dat_head_wb;
  logic dat_drop;

  // EGRESS
  logic [OUT_CREDIT_W-1:0] req_credits;
  logic [OUT_CREDIT_W-1:0] wb_credits;
  logic [OUT_CREDIT_W-1:0] snp_credits;
  logic [OUT_CREDIT_W-1:0] rsp_credits;
  logic [OUT_CREDIT_W-1:0] dat_credits;
  logic [REQ_SOURCES-1:0] req_valid;
  fab_req_t req_data[REQ_SOURCES];
  logic [REQ_SOURCES-1:0] req_allow;
  logic [REQ_SOURCES-1:0] req_ready;
  logic req_read_sent;
  logic req_wb_sent;
  logic [0:0] snp_ready;
  fab_snp_t snp_data[1];
  logic [RSP_SOURCES-1:0] rsp_valid;
  fab_rsp_t rsp_data[RSP_SOURCES];
  logic [RSP_SOURCES-1:0] rsp_ready;
  logic [DAT_SOURCES-1:0] dat_out_valid;
  fab_dat_t dat_out_data[DAT_SOURCES];
  logic [DAT_SOURCES-1:0] dat_out_ready;

  // ---------------------------------------------------------------------------
  // REQUEST INGRESS
  // ---------------------------------------------------------------------------
  sfx_fabric_req_queues u_req_queues (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .fab_req_in_valid (fab_req_in_valid && rst_n),
      .fab_req_in       (fab_req_in),
      .fab_req_in_credit(fab_req_in_credit),
      .arb              (arb),
      .err_comp_valid   (err_comp_valid),
      .err_comp         (err_comp),
      .err_comp_ready   (err_comp_ready),
      .unmapped_valid   (unmapped_valid),
      .stray_valid      (stray_valid),
      .arrival_valid    (req_arrival_valid),
      .request_addr     (request_addr)
  );

  assign req_arrival_addr = request_addr;

  // ---------------------------------------------------------------------------
  // SNOOP INGRESS
  // ---------------------------------------------------------------------------
  // Self-snoops have their own queue and go first, so they never wait behind
  // foreign snoops that wait for a snoop entry. Only foreign snoops use
  // credits; a self-snoop has room because there is at most one per inbound
  // entry.
  assign snp_in_accept = fab_snp_in_valid && rst_n;

  sfx_fabric_fifo #(
      .T    (fab_snp_t),
      .DEPTH(SNP_CREDITS)
  ) u_foreign_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (snp_in_accept && !fab_snp_in.self_snoop),
      .push_data(fab_snp_in),
      .pop      (foreign_taken),
      .head     (foreign_head),
      .empty    (foreign_empty),
      .count    (foreign_count)
  );

  sfx_fabric_ram_fifo #(
      .T    (fab_snp_t),
      .DEPTH(SELF_SNOOPS),
      .RAM_W(64)
  ) u_self_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (snp_in_accept && fab_snp_in.self_snoop),
      .push_data(fab_snp_in),
      .out_valid(self_valid),
      .out_data (self_head),
      .out_ready(self_ready)
  );

  assign foreign_valid = !foreign_empty;
  assign xs_snp.valid  = self_valid || foreign_valid;
  assign xs_snp.data   = self_valid ? self_head : foreign_head;
  assign self_ready    = xs_snp.ready;
  assign foreign_taken = xs_snp.ready && !self_valid && foreign_valid;

  sfx_fabric_credit_return #(
      .INITIAL(SNP_CREDITS)
  ) u_snp_credit (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot_freed(foreign_taken),
      .credit    (fab_snp_in_credit)
  );

  // ---------------------------------------------------------------------------
  // RESPONSE INGRESS
  // ---------------------------------------------------------------------------
  sfx_fabric_fifo #(
      .T    (fab_rsp_t),
      .DEPTH(RSP_SLOTS)
  ) u_rsp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fab_rsp_in_valid && rst_n),
      .push_data(fab_rsp_in),
      .pop      (rsp_pop),
      .head     (rsp_head),
      .empty    (rsp_empty),
      .count    (rsp_count)
  );

  // route by the tag space of the destination context
  assign rsp_head_space = tag_space_e'(rsp_head.tag[TAG_W-1-:2]);
  assign ot_rsp.valid = !rsp_empty && rsp_head_space == TAG_OUT;
  assign it_rsp.valid = !rsp_empty && (rsp_head_space == TAG_IN || rsp_head_space == TAG_SNP);
  assign xs_rsp.valid = !rsp_empty && rsp_head_space == TAG_EVICT;
  assign ot_rsp.data = rsp_head;
  assign it_rsp.data = rsp_head;
  assign xs_rsp.data = rsp_head;
  assign rsp_pop = (ot_rsp.valid && ot_rsp.ready) || (it_rsp.valid && it_rsp.ready) ||
      (xs_rsp.valid && xs_rsp.ready);

  sfx_fabric_credit_return #(
      .INITIAL(RSP_SLOTS)
  ) u_rsp_credit (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot_freed(rsp_pop),
      .credit    (fab_rsp_in_credit)
  );

  // ---------------------------------------------------------------------------
  // DATA INGRESS
  // ---------------------------------------------------------------------------
  // The beat goes to the RAM and the header to flops beside it.
  sfx_fabric_ram_fifo #(
      .T    (fab_dat_t),
      .DEPTH(DAT_SLOTS),
      .RAM_W(BEAT_W)
  ) u_dat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fab_dat_in_valid && rst_n),
      .push_data(fab_dat_in),
      .out_valid(dat_valid),
      .out_data (dat_head),
      .out_ready(dat_ready)
  );

  // Writeback beats from the agents carry the agent's own tag and always go
  // to the outbound tracker, which is their home. Other data is routed by the
  // tag space; no context of the eviction space takes fabric data, so such a
  // beat is dropped and logged.
  assign dat_head_space = tag_space_e'(dat_head.tag[TAG_W-1-:2]);
  assign dat_head_wb = dat_head.op == FDAT_WB_DATA || dat_head.op == FDAT_WB_CANCEL;
  // While isolated such a beat is home data that matches no entry, which the
  // inbound tracker sinks and acknowledges.
  assign dat_drop = dat_valid && !dat_head_wb && dat_head_space == TAG_EVICT && !cfg.isolated;
  assign ot_dat.valid = dat_valid && (dat_head_wb || dat_head_space == TAG_OUT);
  assign it_dat.valid   = dat_valid && !dat_head_wb &&
      (dat_head_space == TAG_IN || dat_head_space == TAG_SNP ||
       (dat_head_space == TAG_EVICT && cfg.isolated));
  assign ot_dat.data = dat_head;
  assign it_dat.data = dat_head;
  assign dat_ready = dat_drop || (ot_dat.valid && ot_dat.ready) || (it_dat.valid && it_dat.ready);

  sfx_fabric_credit_return #(
      .INITIAL(DAT_SLOTS)
  ) u_dat_credit (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot_freed(dat_valid && dat_ready),
      .credit    (fab_dat_in_credit)
  );

  // ---------------------------------------------------------------------------
  // REQUEST EGRESS
  // ---------------------------------------------------------------------------
  // Reads and writebacks draw on separate home-agent credits, so a source
  // whose head has no credit of its kind does not block the other.
  assign req_valid    = {xs_req.valid, it_req.valid};
  assign req_data[0]  = it_req.data;
  assign req_data[1]  = xs_req.data;
  assign req_allow[0] = (it_req.data.op == FREQ_WB) ? wb_credits != '0 : req_credits != '0;
  assign req_allow[1] = (xs_req.data.op == FREQ_WB) ? wb_credits != '0 : req_credits != '0;
  assign it_req.ready = req_ready[0];
  assign xs_req.ready = req_ready[1];

  sfx_fabric_egress #(
      .T      (fab_req_t),
      .SOURCES(REQ_SOURCES)
  ) u_req_egress (
      .clk      (clk),
      .rst_n    (rst_n),
      .valid    (req_valid),
      .data     (req_data),
      .allow    (req_allow),
      .ready    (req_ready),
      .out_valid(fab_req_out_valid),
      .out_data (fab_req_out)
  );

  assign req_wb_sent = (req_ready[0] && it_req.data.op == FREQ_WB) ||
      (req_ready[1] && xs_req.data.op == FREQ_WB);
  assign req_read_sent = |req_ready && !req_wb_sent;

  // ---------------------------------------------------------------------------
  // SNOOP EGRESS
  // ---------------------------------------------------------------------------
  assign snp_data[0] = it_snp.data;
  assign it_snp.ready = snp_ready[0];

  sfx_fabric_egress #(
      .T      (fab_snp_t),
      .SOURCES(1)
  ) u_snp_egress (
      .clk      (clk),
      .rst_n    (rst_n),
      .valid    (it_snp.valid),
      .data     (snp_data),
      .allow    (snp_credits != '0),
      .ready    (snp_ready),
      .out_valid(fab_snp_out_valid),
      .out_data (fab_snp_out)
  );

  // ---------------------------------------------------------------------------
  // RESPONSE EGRESS
  // ---------------------------------------------------------------------------
  assign rsp_valid = {err_comp_valid, xs_rsp_out.valid, it_rsp_out.valid, ot_rsp_out.valid};
  assign rsp_data[0] = ot_rsp_out.data;
  assign rsp_data[1] = it_rsp_out.data;
  assign rsp_data[2] = xs_rsp_out.data;
  assign rsp_data[3] = err_comp;
  assign ot_rsp_out.ready = rsp_ready[0];
  assign it_rsp_out.ready = rsp_ready[1];
  assign xs_rsp_out.ready = rsp_ready[2];
  assign err_comp_ready = rsp_ready[3];

  sfx_fabric_egress #(
      .T      (fab_rsp_t),
      .SOURCES(RSP_SOURCES)
  ) u_rsp_egress (
      .clk      (clk),
      .rst_n    (rst_n),
      .valid    (rsp_valid),
      .data     (rsp_data),
      .allow    ({RSP_SOURCES{rsp_credits != '0}}),
      .ready    (rsp_ready),
      .out_valid(fab_rsp_out_valid),
      .out_data (fab_rsp_out)
  );

  // ---------------------------------------------------------------------------
  // DATA EGRESS
  // ---------------------------------------------------------------------------
  // Beats of different lines may interleave; each source keeps its own beats
  // in order.
  assign dat_out_valid = {xs_dat_out.valid, it_dat_out.valid, ot_dat_out.valid};
  assign dat_out_data[0] = ot_dat_out.data;
  assign dat_out_data[1] = it_dat_out.data;
  assign dat_out_data[2] = xs_dat_out.data;
  assign ot_dat_out.ready = dat_out_ready[0];
  assign it_dat_out.ready = dat_out_ready[1];
  assign xs_dat_out.ready = dat_out_ready[2];

  sfx_fabric_egress #(
      .T      (fab_dat_t),
      .SOURCES(DAT_SOURCES)
  ) u_dat_egress (
      .clk      (clk),
      .rst_n    (rst_n),
      .valid    (dat_out_valid),
      .data     (dat_out_data),
      .allow    ({DAT_SOURCES{dat_credits != '0}}),
      .ready    (dat_out_ready),
      .out_valid(fab_dat_out_valid),
      .out_data (fab_dat_out)
  );

  // ---------------------------------------------------------------------------
  // EGRESS CREDIT COUNTERS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_credits <= '0;
      wb_credits  <= '0;
      snp_credits <= '0;
      rsp_credits <= '0;
      dat_credits <= '0;
    end else begin
      req_credits <= req_credits + OUT_CREDIT_W'(fab_req_out_credit) - OUT_CREDIT_W'(req_read_sent);
      wb_credits <= wb_credits + OUT_CREDIT_W'(fab_wb_out_credit) - OUT_CREDIT_W'(req_wb_sent);
      snp_credits <= snp_credits + OUT_CREDIT_W'(fab_snp_out_credit) - OUT_CREDIT_W'(|snp_ready);
      rsp_credits <= rsp_credits + OUT_CREDIT_W'(fab_rsp_out_credit) - OUT_CREDIT_W'(|rsp_ready);
      dat_credits <= dat_credits + OUT_CREDIT_W'(fab_dat_out_credit) - OUT_CREDIT_W'(|dat_out_ready);
    end
  end

  // ---------------------------------------------------------------------------
  // ERROR EVENTS
  // ---------------------------------------------------------------------------
  // The request decode and the data ingress can each fail once a cycle. An
  // unmapped address and an unknown requester never meet in one request.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < ERR_EVENTS; e++) begin
        err[e] <= '0;
      end
    end else begin
      err[0]        <= '0;
      err[0].source <= SRC_FABRIC_PORT;
      err[0].addr   <= request_addr;
      if (unmapped_valid) begin
        err[0].valid <= 1'b1;
        err[0].code  <= ERR_UNMAPPED;
      end else if (stray_valid) begin
        err[0].valid <= 1'b1;
        err[0].code  <= ERR_NO_ENTRY;
      end

      err[1]        <= '0;
      err[1].source <= SRC_FABRIC_PORT;
      err[1].addr   <= dat_head.addr;
      if (dat_drop) begin
        err[1].valid <= 1'b1;
        err[1].code  <= ERR_NO_ENTRY;
      end
    end
  end

endmodule
