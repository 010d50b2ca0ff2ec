// Flat-port top of the fabric port for unit synthesis.
module sfx_fabric_port_unit
  import sfx_pkg::*;
#(
    localparam int ERR_EVENTS = 2
) (
    input  logic                                clk,
    input  logic                                rst_n,
           sfx_cfg_if.user                      cfg,
    input  logic                                fab_req_in_valid,
    input  fab_req_t                            fab_req_in,
    output logic               [REQUESTERS-1:0] fab_req_in_credit,
    input  logic                                fab_snp_in_valid,
    input  fab_snp_t                            fab_snp_in,
    output logic                                fab_snp_in_credit,
    input  logic                                fab_rsp_in_valid,
    input  fab_rsp_t                            fab_rsp_in,
    output logic                                fab_rsp_in_credit,
    input  logic                                fab_dat_in_valid,
    input  fab_dat_t                            fab_dat_in,
    output logic                                fab_dat_in_credit,
    output logic                                fab_req_out_valid,
    output fab_req_t                            fab_req_out,
    input  logic                                fab_req_out_credit,
    input  logic                                fab_wb_out_credit,
    output logic                                fab_snp_out_valid,
    output fab_snp_t                            fab_snp_out,
    input  logic                                fab_snp_out_credit,
    output logic                                fab_rsp_out_valid,
    output fab_rsp_t                            fab_rsp_out,
    input  logic                                fab_rsp_out_credit,
    output logic                                fab_dat_out_valid,
    output fab_dat_t                            fab_dat_out,
    input  logic                                fab_dat_out_credit,
           sfx_req_arb_if.port                  arb,
    output logic                                req_arrival_valid,
    output line_addr_t                          req_arrival_addr,
    output err_event_t                          err               [ERR_EVENTS],
    output logic                                xs_snp_valid,
    output fab_snp_t                            xs_snp_data,
    input  logic                                xs_snp_ready,
    output logic                                ot_rsp_valid,
    output fab_rsp_t                            ot_rsp_data,
    input  logic                                ot_rsp_ready,
    output logic                                it_rsp_valid,
    output fab_rsp_t                            it_rsp_data,
    input  logic                                it_rsp_ready,
    output logic                                xs_rsp_valid,
    output fab_rsp_t                            xs_rsp_data,
    input  logic                                xs_rsp_ready,
    output logic                                ot_dat_valid,
    output fab_dat_t                            ot_dat_data,
    input  logic                                ot_dat_ready,
    output logic                                it_dat_valid,
    output fab_dat_t                            it_dat_data,
    input  logic                                it_dat_ready,
    input  logic                                it_req_valid,
    input  fab_req_t                            it_req_data,
    output logic                                it_req_ready,
    input  logic                                xs_req_valid,
    input  fab_req_t                            xs_req_data,
    output logic                                xs_req_ready,
    input  logic                                it_snp_valid,
    input  fab_snp_t                            it_snp_data,
    output logic                                it_snp_ready,
    input  logic                                ot_rsp_out_valid,
    input  fab_rsp_t                            ot_rsp_out_data,
    output logic                                ot_rsp_out_ready,
    input  logic                                it_rsp_out_valid,
    input  fab_rsp_t                            it_rsp_out_data,
    output logic                                it_rsp_out_ready,
    input  logic                                xs_rsp_out_valid,
    input  fab_rsp_t                            xs_rsp_out_data,
    output logic                                xs_rsp_out_ready,
    input  logic                                ot_dat_out_valid,
    input  fab_dat_t                            ot_dat_out_data,
    output logic                                ot_dat_out_ready,
    input  logic                                it_dat_out_valid,
    input  fab_dat_t                            it_dat_out_data,
    output logic                                it_dat_out_ready,
    input  logic                                xs_dat_out_valid,
    input  fab_dat_t                            xs_dat_out_data,
    output logic                                xs_dat_out_ready
);

  // STREAMS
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

  assign xs_snp_valid = xs_snp.valid;
  assign xs_snp_data = xs_snp.data;
  assign xs_snp.ready = xs_snp_ready;
  assign ot_rsp_valid = ot_rsp.valid;
  assign ot_rsp_data = ot_rsp.data;
  assign ot_rsp.ready = ot_rsp_ready;
  assign it_rsp_valid = it_rsp.valid;
  assign it_rsp_data = it_rsp.data;
  assign it_rsp.ready = it_rsp_ready;
  assign xs_rsp_valid = xs_rsp.valid;
  assign xs_rsp_data = xs_rsp.data;
  assign xs_rsp.ready = xs_rsp_ready;
  assign ot_dat_valid = ot_dat.valid;
  assign ot_dat_data = ot_dat.data;
  assign ot_dat.ready = ot_dat_ready;
  assign it_dat_valid = it_dat.valid;
  assign it_dat_data = it_dat.data;
  assign it_dat.ready = it_dat_ready;
  assign it_req.valid = it_req_valid;
  assign it_req.data = it_req_data;
  assign it_req_ready = it_req.ready;
  assign xs_req.valid = xs_req_valid;
  assign xs_req.data = xs_req_data;
  assign xs_req_ready = xs_req.ready;
  assign it_snp.valid = it_snp_valid;
  assign it_snp.data = it_snp_data;
  assign it_snp_ready = it_snp.ready;
  assign ot_rsp_out.valid = ot_rsp_out_valid;
  assign ot_rsp_out.data = ot_rsp_out_data;
  assign ot_rsp_out_ready = ot_rsp_out.ready;
  assign it_rsp_out.valid = it_rsp_out_valid;
  assign it_rsp_out.data = it_rsp_out_data;
  assign it_rsp_out_ready = it_rsp_out.ready;
  assign xs_rsp_out.valid = xs_rsp_out_valid;
  assign xs_rsp_out.data = xs_rsp_out_data;
  assign xs_rsp_out_ready = xs_rsp_out.ready;
  assign ot_dat_out.valid = ot_dat_out_valid;
  assign ot_dat_out.data = ot_dat_out_data;
  assign ot_dat_out_ready = ot_dat_out.ready;
  assign it_dat_out.valid = it_dat_out_valid;
  assign it_dat_out.data = it_dat_out_data;
  assign it_dat_out_ready = it_dat_out.ready;
  assign xs_dat_out.valid = xs_dat_out_valid;
  assign xs_dat_out.data = xs_dat_out_data;
  assign xs_dat_out_ready = xs_dat_out.ready;

  sfx_fabric_port u_fabric_port (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .fab_req_in_valid(fab_req_in_valid),
      .fab_req_in(fab_req_in),
      .fab_req_in_credit(fab_req_in_credit),
      .fab_snp_in_valid(fab_snp_in_valid),
      .fab_snp_in(fab_snp_in),
      .fab_snp_in_credit(fab_snp_in_credit),
      .fab_rsp_in_valid(fab_rsp_in_valid),
      .fab_rsp_in(fab_rsp_in),
      .fab_rsp_in_credit(fab_rsp_in_credit),
      .fab_dat_in_valid(fab_dat_in_valid),
      .fab_dat_in(fab_dat_in),
      .fab_dat_in_credit(fab_dat_in_credit),
      .fab_req_out_valid(fab_req_out_valid),
      .fab_req_out(fab_req_out),
      .fab_req_out_credit(fab_req_out_credit),
      .fab_wb_out_credit(fab_wb_out_credit),
      .fab_snp_out_valid(fab_snp_out_valid),
      .fab_snp_out(fab_snp_out),
      .fab_snp_out_credit(fab_snp_out_credit),
      .fab_rsp_out_valid(fab_rsp_out_valid),
      .fab_rsp_out(fab_rsp_out),
      .fab_rsp_out_credit(fab_rsp_out_credit),
      .fab_dat_out_valid(fab_dat_out_valid),
      .fab_dat_out(fab_dat_out),
      .fab_dat_out_credit(fab_dat_out_credit),
      .arb(arb),
      .xs_snp(xs_snp.src),
      .ot_rsp(ot_rsp.src),
      .it_rsp(it_rsp.src),
      .xs_rsp(xs_rsp.src),
      .ot_dat(ot_dat.src),
      .it_dat(it_dat.src),
      .it_req(it_req.dst),
      .xs_req(xs_req.dst),
      .it_snp(it_snp.dst),
      .ot_rsp_out(ot_rsp_out.dst),
      .it_rsp_out(it_rsp_out.dst),
      .xs_rsp_out(xs_rsp_out.dst),
      .ot_dat_out(ot_dat_out.dst),
      .it_dat_out(it_dat_out.dst),
      .xs_dat_out(xs_dat_out.dst),
      .req_arrival_valid(req_arrival_valid),
      .req_arrival_addr(req_arrival_addr),
      .err(err)
  );

endmodule
