module tb_sys;
  import sfx_pkg::*;
  import tb_sys_pkg::*;

  localparam int SOCKETS = 2;
  localparam int ID_VALUE = 32'h5346_5842;

  logic clk = 0;
  logic rst_n = 0;
  logic rst_platform = 1;
  always #1 clk = ~clk;

  // FABRIC SIGNALS
  logic                  req_in_valid  [SOCKETS];
  logic [ FAB_REQ_W-1:0] req_in        [SOCKETS];
  logic [REQUESTERS-1:0] req_in_credit [SOCKETS];
  logic                  snp_in_valid  [SOCKETS];
  logic [ FAB_SNP_W-1:0] snp_in        [SOCKETS];
  logic                  snp_in_credit [SOCKETS];
  logic                  rsp_in_valid  [SOCKETS];
  logic [ FAB_RSP_W-1:0] rsp_in        [SOCKETS];
  logic                  rsp_in_credit [SOCKETS];
  logic                  dat_in_valid  [SOCKETS];
  logic [ FAB_DAT_W-1:0] dat_in        [SOCKETS];
  logic                  dat_in_credit [SOCKETS];
  logic                  req_out_valid [SOCKETS];
  logic [ FAB_REQ_W-1:0] req_out       [SOCKETS];
  logic                  req_out_credit[SOCKETS];
  logic                  wb_out_credit [SOCKETS];
  logic                  snp_out_valid [SOCKETS];
  logic [ FAB_SNP_W-1:0] snp_out       [SOCKETS];
  logic                  snp_out_credit[SOCKETS];
  logic                  rsp_out_valid [SOCKETS];
  logic [ FAB_RSP_W-1:0] rsp_out       [SOCKETS];
  logic                  rsp_out_credit[SOCKETS];
  logic                  dat_out_valid [SOCKETS];
  logic [ FAB_DAT_W-1:0] dat_out       [SOCKETS];
  logic                  dat_out_credit[SOCKETS];

  // PHY, APB AND SIDEBAND SIGNALS
  logic                   tx_valid  [SOCKETS];
  logic [     FLIT_W-1:0] tx_data   [SOCKETS];
  logic                   rx_valid  [SOCKETS];
  logic [     FLIT_W-1:0] rx_data   [SOCKETS];
  logic                   link_up   [SOCKETS];
  logic [            1:0] pm_req    [SOCKETS];
  logic                   pm_ack    [SOCKETS];
  logic                   psel      [SOCKETS];
  logic                   penable   [SOCKETS];
  logic                   pwrite    [SOCKETS];
  logic [           11:0] paddr     [SOCKETS];
  logic [           31:0] pwdata    [SOCKETS];
  logic [           31:0] prdata    [SOCKETS];
  logic                   pready    [SOCKETS];
  logic                   pslverr   [SOCKETS];
  logic                   irq       [SOCKETS];
  logic [FILTER_WAYS-1:0] way_retain[SOCKETS];

  tb_ref_model ref_model;
  tb_fabric fabric[SOCKETS];

  // BRIDGES
  for (genvar s = 0; s < SOCKETS; s++) begin : g_socket
    sfx_duo u_duo (
        .clk(clk),
        .rst_n(rst_n),
        .rst_platform(rst_platform),
        .socket_id(SOCKET_W'(s)),
        .fab_req_in_valid(req_in_valid[s]),
        .fab_req_in(req_in[s]),
        .fab_req_in_credit(req_in_credit[s]),
        .fab_snp_in_valid(snp_in_valid[s]),
        .fab_snp_in(snp_in[s]),
        .fab_snp_in_credit(snp_in_credit[s]),
        .fab_rsp_in_valid(rsp_in_valid[s]),
        .fab_rsp_in(rsp_in[s]),
        .fab_rsp_in_credit(rsp_in_credit[s]),
        .fab_dat_in_valid(dat_in_valid[s]),
        .fab_dat_in(dat_in[s]),
        .fab_dat_in_credit(dat_in_credit[s]),
        .fab_req_out_valid(req_out_valid[s]),
        .fab_req_out(req_out[s]),
        .fab_req_out_credit(req_out_credit[s]),
        .fab_wb_out_credit(wb_out_credit[s]),
        .fab_snp_out_valid(snp_out_valid[s]),
        .fab_snp_out(snp_out[s]),
        .fab_snp_out_credit(snp_out_credit[s]),
        .fab_rsp_out_valid(rsp_out_valid[s]),
        .fab_rsp_out(rsp_out[s]),
        .fab_rsp_out_credit(rsp_out_credit[s]),
        .fab_dat_out_valid(dat_out_valid[s]),
        .fab_dat_out(dat_out[s]),
        .fab_dat_out_credit(dat_out_credit[s]),
        .phy_tx_valid(tx_valid[s]),
        .phy_tx_data(tx_data[s]),
        .phy_rx_valid(rx_valid[s]),
        .phy_rx_data(rx_data[s]),
        .phy_link_up(link_up[s]),
        .phy_pm_req(pm_req[s]),
        .phy_pm_ack(pm_ack[s]),
        .phy_wake(1'b0),
        .apb_psel(psel[s]),
        .apb_penable(penable[s]),
        .apb_pwrite(pwrite[s]),
        .apb_paddr(paddr[s]),
        .apb_pwdata(pwdata[s]),
        .apb_prdata(prdata[s]),
        .apb_pready(pready[s]),
        .apb_pslverr(pslverr[s]),
        .irq(irq[s]),
        .filter_way_retain(way_retain[s])
    );
  end

  // PHY MODELS AND LINK MONITORS
  tb_phy u_phy01 (
      .clk(clk),
      .tx_valid(tx_valid[0]),
      .tx_data(tx_data[0]),
      .rx_valid(rx_valid[1]),
      .rx_data(rx_data[1])
  );

  tb_phy u_phy10 (
      .clk(clk),
      .tx_valid(tx_valid[1]),
      .tx_data(tx_data[1]),
      .rx_valid(rx_valid[0]),
      .rx_data(rx_data[0])
  );

  tb_link_mon #(.NAME("link 0->1")) u_mon01 (
      .clk(clk),
      .rst_n(rst_n && reset_cycles == 0),
      .valid(tx_valid[0]),
      .flit(tx_data[0])
  );

  tb_link_mon #(.NAME("link 1->0")) u_mon10 (
      .clk(clk),
      .rst_n(rst_n && reset_cycles == 0),
      .valid(tx_valid[1]),
      .flit(tx_data[1])
  );

  // Power requests are acknowledged once the PHY has been in the requested
  // state for the exit delay. Power states are not exercised yet.
  int pm_timer[SOCKETS];
  logic [1:0] pm_req_seen[SOCKETS];
  always @(posedge clk) begin
    for (int s = 0; s < SOCKETS; s++) begin
      if (!rst_n || pm_req[s] === pm_req_seen[s]) pm_timer[s] <= pm_timer[s] + 1;
      else pm_timer[s] <= 0;
      pm_req_seen[s] <= pm_req[s];
      pm_ack[s] <= rst_n && pm_req[s] === pm_req_seen[s] && pm_timer[s] >= tb_phy_cfg::exit_delay;
    end
  end

  // FABRIC MODELS
  bit fabric_run = 0;
  bit pready_reported[SOCKETS];
  int reset_cycles = 0;

  // Reset is synchronous, so outputs are checked from the second cycle of reset.
  int cycles_out_of_reset = 0;
  always @(posedge clk) begin
    reset_cycles <= rst_n ? 0 : reset_cycles + 1;
    cycles_out_of_reset <= rst_n ? cycles_out_of_reset + 1 : 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SOCKETS; s++) begin
        if (reset_cycles == 0) continue;
        if (req_out_valid[s] === 1'b1 || snp_out_valid[s] === 1'b1 || rsp_out_valid[s] === 1'b1 ||
            dat_out_valid[s] === 1'b1)
          tb_error($sformatf("socket %0d: fabric valid asserted during reset", s));
        if (req_in_credit[s] !== '0 || snp_in_credit[s] === 1'b1 || rsp_in_credit[s] === 1'b1 ||
            dat_in_credit[s] === 1'b1)
          tb_error($sformatf("socket %0d: credit pulsed during reset", s));
        if (pready[s] === 1'b1) tb_error($sformatf("socket %0d: PREADY during reset", s));
        if (tx_valid[s] === 1'b1) tb_error($sformatf("socket %0d: PHY transmit valid during reset", s));
        req_in_valid[s] <= 0;
        snp_in_valid[s] <= 0;
        rsp_in_valid[s] <= 0;
        dat_in_valid[s] <= 0;
        req_out_credit[s] <= 0;
        wb_out_credit[s] <= 0;
        snp_out_credit[s] <= 0;
        rsp_out_credit[s] <= 0;
        dat_out_credit[s] <= 0;
      end
    end else if (fabric_run) begin
      tb_cfg::now++;
      for (int s = 0; s < SOCKETS; s++)
        if (cycles_out_of_reset > 1 && pready[s] !== 1'b1 && !pready_reported[s]) begin
          tb_error($sformatf("socket %0d: PREADY is %b out of reset (reported once)", s, pready[s]));
          pready_reported[s] = 1;
        end
      for (int s = 0; s < SOCKETS; s++) begin
        fabric[s].take_credits(req_in_credit[s], snp_in_credit[s], rsp_in_credit[s], dat_in_credit[s]);
        if (req_out_valid[s]) fabric[s].bridge_req(fab_req_t'(req_out[s]));
        if (snp_out_valid[s]) fabric[s].bridge_snoop(fab_snp_t'(snp_out[s]));
        if (rsp_out_valid[s]) fabric[s].bridge_rsp(fab_rsp_t'(rsp_out[s]));
        if (dat_out_valid[s]) fabric[s].bridge_dat(fab_dat_t'(dat_out[s]));
        fabric[s].tick();
        req_in_valid[s] <= fabric[s].req_in_valid;
        req_in[s] <= fabric[s].req_in;
        snp_in_valid[s] <= fabric[s].snp_in_valid;
        snp_in[s] <= fabric[s].snp_in;
        rsp_in_valid[s] <= fabric[s].rsp_in_valid;
        rsp_in[s] <= fabric[s].rsp_in;
        dat_in_valid[s] <= fabric[s].dat_in_valid;
        dat_in[s] <= fabric[s].dat_in;
        req_out_credit[s] <= fabric[s].credit_out[CLASS_REQ];
        wb_out_credit[s] <= fabric[s].credit_out[CLASS_WB];
        snp_out_credit[s] <= fabric[s].credit_out[CLASS_SNP];
        rsp_out_credit[s] <= fabric[s].credit_out[CLASS_RSP];
        dat_out_credit[s] <= fabric[s].credit_out[CLASS_DAT];
      end
    end
  end

  // APB
  initial begin
    for (int s = 0; s < SOCKETS; s++) begin
      psel[s] = 0;
      penable[s] = 0;
      pwrite[s] = 0;
      paddr[s] = '0;
      pwdata[s] = '0;
      link_up[s] = 0;
    end
  end

  task automatic apb_access(input int s, input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic error);
    int waited;
    psel[s] <= 1;
    penable[s] <= 0;
    pwrite[s] <= write;
    paddr[s] <= addr;
    pwdata[s] <= wdata;
    @(posedge clk);
    penable[s] <= 1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > 1000) $fatal(1, "socket %0d: APB access to %h never completed", s, addr);
    end while (pready[s] !== 1'b1);
    rdata = prdata[s];
    error = pslverr[s];
    psel[s] <= 0;
    penable[s] <= 0;
  endtask

  task automatic apb_write(input int s, input logic [11:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    logic error;
    apb_access(s, 1, addr, wdata, rdata, error);
    if (error) tb_error($sformatf("socket %0d: PSLVERR on write to %h", s, addr));
  endtask

  task automatic apb_read(input int s, input logic [11:0] addr, output logic [31:0] rdata);
    logic error;
    apb_access(s, 0, addr, '0, rdata, error);
    if (error) tb_error($sformatf("socket %0d: PSLVERR on read of %h", s, addr));
  endtask

  task automatic program_bridge(input int s, input int quantum);
    logic [31:0] value;
    apb_read(s, 12'h000, value);
    if (value !== ID_VALUE) tb_error($sformatf("socket %0d: ID reads %h, expected %h", s, value, ID_VALUE));
    for (int r = 0; r < ADDR_RANGES; r++) begin
      apb_write(s, 12'h100 + 12'(16 * r), 32'(tb_cfg::map[r].base));
      apb_write(s, 12'h104 + 12'(16 * r), 32'(tb_cfg::map[r].limit));
      apb_write(s, 12'h108 + 12'(16 * r), {26'd0, 2'(tb_cfg::map[r].home), 3'd0, tb_cfg::map[r].valid});
    end
    if (quantum != 0) apb_write(s, 12'h020, 32'(quantum));
    apb_read(s, 12'h010, value);
    tb_note($sformatf("socket %0d STATUS %h", s, value));
  endtask

  `include "tb_sys_tests.svh"
endmodule
