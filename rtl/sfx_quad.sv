// Four-socket build: one bridge core with three 152-lane links.
module sfx_quad
  import sfx_pkg::*;
#(
    localparam int LINKS = 3,
    localparam int LANES = FLIT_W / 2
) (
    input logic clk,
    input logic rst_n,
    input logic rst_platform,
    input logic [SOCKET_W-1:0] socket_id,

    // FABRIC INGRESS
    input  logic                  fab_req_in_valid,
    input  logic [ FAB_REQ_W-1:0] fab_req_in,
    output logic [REQUESTERS-1:0] fab_req_in_credit,
    input  logic                  fab_snp_in_valid,
    input  logic [ FAB_SNP_W-1:0] fab_snp_in,
    output logic                  fab_snp_in_credit,
    input  logic                  fab_rsp_in_valid,
    input  logic [ FAB_RSP_W-1:0] fab_rsp_in,
    output logic                  fab_rsp_in_credit,
    input  logic                  fab_dat_in_valid,
    input  logic [ FAB_DAT_W-1:0] fab_dat_in,
    output logic                  fab_dat_in_credit,

    // FABRIC EGRESS
    output logic                 fab_req_out_valid,
    output logic [FAB_REQ_W-1:0] fab_req_out,
    input  logic                 fab_req_out_credit,
    input  logic                 fab_wb_out_credit,
    output logic                 fab_snp_out_valid,
    output logic [FAB_SNP_W-1:0] fab_snp_out,
    input  logic                 fab_snp_out_credit,
    output logic                 fab_rsp_out_valid,
    output logic [FAB_RSP_W-1:0] fab_rsp_out,
    input  logic                 fab_rsp_out_credit,
    output logic                 fab_dat_out_valid,
    output logic [FAB_DAT_W-1:0] fab_dat_out,
    input  logic                 fab_dat_out_credit,

    // PHY
    output logic [      LINKS-1:0] phy_tx_valid,
    output logic [LINKS*LANES-1:0] phy_tx_data,
    input  logic [      LINKS-1:0] phy_rx_valid,
    input  logic [LINKS*LANES-1:0] phy_rx_data,
    input  logic [      LINKS-1:0] phy_link_up,
    output logic [    2*LINKS-1:0] phy_pm_req,
    input  logic [      LINKS-1:0] phy_pm_ack,
    input  logic [      LINKS-1:0] phy_wake,

    // APB
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [11:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    output logic [31:0] apb_prdata,
    output logic        apb_pready,
    output logic        apb_pslverr,

    output logic irq,
    output logic [FILTER_WAYS-1:0] filter_way_retain
);

  logic      [LINKS-1:0] tx_valid;
  flit_t                 tx_flit  [LINKS];
  logic      [LINKS-1:0] rx_valid;
  flit_t                 rx_flit  [LINKS];
  pm_state_e             pm_req   [LINKS];

  // ---------------------------------------------------------------------------
  // BEAT ADAPTERS
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l < LINKS; l++) begin : g_beat
    sfx_phy_beat u_beat (
        .clk         (clk),
        .rst_n       (rst_n),
        .phy_link_up (phy_link_up[l]),
        .phy_pm_req  (pm_req[l]),
        .phy_pm_ack  (phy_pm_ack[l]),
        .tx_valid    (tx_valid[l]),
        .tx_flit     (tx_flit[l]),
        .rx_valid    (rx_valid[l]),
        .rx_flit     (rx_flit[l]),
        .phy_tx_valid(phy_tx_valid[l]),
        .phy_tx_data (phy_tx_data[l*LANES+:LANES]),
        .phy_rx_valid(phy_rx_valid[l]),
        .phy_rx_data (phy_rx_data[l*LANES+:LANES])
    );

    assign phy_pm_req[2*l+:2] = pm_req[l];
  end

  // ---------------------------------------------------------------------------
  // CORE
  // ---------------------------------------------------------------------------
  sfx_bridge #(
      .SOCKETS(4)
  ) u_bridge (
      .clk               (clk),
      .rst_n             (rst_n),
      .rst_platform      (rst_platform),
      .socket_id         (socket_id),
      .fab_req_in_valid  (fab_req_in_valid),
      .fab_req_in        (fab_req_t'(fab_req_in)),
      .fab_req_in_credit (fab_req_in_credit),
      .fab_snp_in_valid  (fab_snp_in_valid),
      .fab_snp_in        (fab_snp_t'(fab_snp_in)),
      .fab_snp_in_credit (fab_snp_in_credit),
      .fab_rsp_in_valid  (fab_rsp_in_valid),
      .fab_rsp_in        (fab_rsp_t'(fab_rsp_in)),
      .fab_rsp_in_credit (fab_rsp_in_credit),
      .fab_dat_in_valid  (fab_dat_in_valid),
      .fab_dat_in        (fab_dat_t'(fab_dat_in)),
      .fab_dat_in_credit (fab_dat_in_credit),
      .fab_req_out_valid (fab_req_out_valid),
      .fab_req_out       (fab_req_out),
      .fab_req_out_credit(fab_req_out_credit),
      .fab_wb_out_credit (fab_wb_out_credit),
      .fab_snp_out_valid (fab_snp_out_valid),
      .fab_snp_out       (fab_snp_out),
      .fab_snp_out_credit(fab_snp_out_credit),
      .fab_rsp_out_valid (fab_rsp_out_valid),
      .fab_rsp_out       (fab_rsp_out),
      .fab_rsp_out_credit(fab_rsp_out_credit),
      .fab_dat_out_valid (fab_dat_out_valid),
      .fab_dat_out       (fab_dat_out),
      .fab_dat_out_credit(fab_dat_out_credit),
      .phy_tx_valid      (tx_valid),
      .phy_tx_flit       (tx_flit),
      .phy_rx_valid      (rx_valid),
      .phy_rx_flit       (rx_flit),
      .phy_link_up       (phy_link_up),
      .phy_pm_req        (pm_req),
      .phy_pm_ack        (phy_pm_ack),
      .phy_wake          (phy_wake),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_paddr         (apb_paddr),
      .apb_pwdata        (apb_pwdata),
      .apb_prdata        (apb_prdata),
      .apb_pready        (apb_pready),
      .apb_pslverr       (apb_pslverr),
      .irq               (irq),
      .filter_way_retain (filter_way_retain)
  );

endmodule
