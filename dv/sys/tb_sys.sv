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
  logic                   wake      [SOCKETS];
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
  logic                   bridge_reset[SOCKETS] = '{default: 0};  // reset of one bridge alone

  tb_ref_model ref_model;
  tb_fabric fabric[SOCKETS];

  // PHY RECEIVE LANES
  // The bridge must ignore its receive lanes in reset, while phy_link_up is
  // low and while it is isolated, so the PHY drives noise there. Half of the
  // noise beats carry a good CRC and a quarter of those sequence number 0,
  // which a bridge that listened would accept as its first flit.
  bit isolated[SOCKETS] = '{default: 0};
  int noise_pm = 500;  // noise beats per mille of those cycles
  longint unsigned noise_state = 64'h2545_F491_4F6C_DD1D;  // own stream, so tb_rng runs as before
  logic noise_window[SOCKETS];
  logic noise_valid[SOCKETS];
  logic [FLIT_W-1:0] noise_data[SOCKETS];
  logic bridge_rx_valid[SOCKETS];
  logic [FLIT_W-1:0] bridge_rx_data[SOCKETS];
  logic bridge_rst_n_seen[SOCKETS];  // bridge reset as sampled in the last cycle
  longint noise_beats[SOCKETS];
  longint first_cycle_beats[SOCKETS];  // beats in the first cycle after a reset
  longint link_up_first_cycle[SOCKETS];  // resets with phy_link_up high in the first cycle after

  function automatic longint unsigned noise_next();
    noise_state ^= noise_state << 13;
    noise_state ^= noise_state >> 7;
    noise_state ^= noise_state << 17;
    return noise_state;
  endfunction

  function automatic logic [FLIT_W-1:0] noise_flit();
    logic [FLIT_W-1:0] flit;
    flit_trailer_t trailer;
    for (int k = 0; k < FLIT_W; k += 64) flit[k+:64] = noise_next();
    if (noise_next() % 2 == 0) begin
      trailer = flit[FLIT_W-1:FLIT_PAYLOAD_W];
      if (noise_next() % 4 == 0) trailer.seq = '0;
      flit[FLIT_W-1:FLIT_PAYLOAD_W] = trailer;
      trailer.crc = tb_crc16({flit[FLIT_PAYLOAD_W+31:FLIT_PAYLOAD_W], flit[FLIT_PAYLOAD_W-1:0]});
      flit[FLIT_W-1:FLIT_PAYLOAD_W] = trailer;
    end
    return flit;
  endfunction

  for (genvar s = 0; s < SOCKETS; s++) begin : g_rx
    logic bridge_out_of_reset;
    assign bridge_out_of_reset = rst_n && !bridge_reset[s];
    assign noise_window[s] = !bridge_out_of_reset || link_up[s] !== 1'b1 || isolated[s];
    assign bridge_rx_valid[s] = noise_window[s] ? noise_valid[s] : rx_valid[s];
    assign bridge_rx_data[s] = noise_window[s] ? noise_data[s] : rx_data[s];

    initial begin
      noise_valid[s] = 0;
      noise_data[s] = '0;
      bridge_rst_n_seen[s] = 0;
    end

    always @(posedge clk) begin
      if (bridge_out_of_reset && !bridge_rst_n_seen[s]) begin
        if (link_up[s] === 1'b1) link_up_first_cycle[s]++;
        if (bridge_rx_valid[s] === 1'b1) first_cycle_beats[s]++;
      end
      if (noise_window[s] && bridge_rx_valid[s] === 1'b1) noise_beats[s]++;
      bridge_rst_n_seen[s] <= bridge_out_of_reset;
      noise_valid[s] <= !bridge_out_of_reset || noise_next() % 1000 < noise_pm;  // always in the first cycle after reset
      noise_data[s] <= noise_flit();
    end
  end

  // BRIDGES
  for (genvar s = 0; s < SOCKETS; s++) begin : g_socket
    logic bridge_rst_n;
    logic bridge_platform;
    assign bridge_rst_n = rst_n && !bridge_reset[s];
    assign bridge_platform = bridge_reset[s] ? 1'b0 : rst_platform;

    sfx_duo u_duo (
        .clk(clk),
        .rst_n(bridge_rst_n),
        .rst_platform(bridge_platform),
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
        .phy_rx_valid(bridge_rx_valid[s]),
        .phy_rx_data(bridge_rx_data[s]),
        .phy_link_up(link_up[s]),
        .phy_pm_req(pm_req[s]),
        .phy_pm_ack(pm_ack[s]),
        .phy_wake(wake[s]),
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

  // LOST LINK
  // A fall of phy_link_up outside reset is a fatal link error, and so is a
  // transmitter that stops while its link is up, active and not isolated,
  // which only the replay limit does. From that cycle the reference model
  // applies the lost-link rule to the two sockets, and the fatal end must
  // raise its interrupt within a few cycles.
  localparam int StopSettle = 8;  // cycles of PM_ACTIVE before a missing flit counts
  localparam int IrqDelay = 4;

  bit link_was_up[SOCKETS] = '{default: 0};
  bit link_lost[SOCKETS] = '{default: 0};
  int must_send[SOCKETS] = '{default: 0};
  int irq_due[SOCKETS] = '{default: 0};

  always @(posedge clk)
    for (int s = 0; s < SOCKETS; s++) begin
      if (irq_due[s] > 0) begin
        if (irq[s] === 1'b1) irq_due[s] = 0;
        else if (--irq_due[s] == 0) tb_error($sformatf("socket %0d: transmitter stopped with no interrupt", s));
      end
      if (!rst_n || bridge_reset[s]) begin
        link_was_up[s] <= 0;
        link_lost[s] = 0;
        must_send[s] = 0;
        irq_due[s] = 0;
      end else if (link_up[s] === 1'b1 && !isolated[s]) begin
        link_was_up[s] <= 1;
        must_send[s] = link_was_up[s] && pm_req[s] == PM_ACTIVE && pm_ack[s] === 1'b1 ? must_send[s] + 1 : 0;
        if (must_send[s] > StopSettle && tx_valid[s] !== 1'b1 && !link_lost[s]) begin
          link_lost[s] = 1;
          irq_due[s] = IrqDelay;
          tb_link_fatal(s, 1 - s, "its transmitter stopped with the link up and active");
          if (ref_model != null) ref_model.lose_link(s, 1 - s);
        end
      end else if (link_was_up[s] && !link_lost[s]) begin
        link_lost[s] = 1;
        tb_link_fatal(s, 1 - s, isolated[s] ? "it is isolated" : "phy_link_up fell");
        if (ref_model != null) ref_model.lose_link(s, 1 - s);
      end
    end

  // COMPLETION BOUND MONITORS
  for (genvar s = 0; s < SOCKETS; s++) begin : g_bound
    tb_bound_mon #(
        .SOCKET(s)
    ) u_bound (
        .clk(clk),
        .rst_n(rst_n && !bridge_reset[s]),
        .req_in_valid(req_in_valid[s]),
        .req_in(req_in[s]),
        .rsp_out_valid(rsp_out_valid[s]),
        .rsp_out(rsp_out[s]),
        .dat_out_valid(dat_out_valid[s]),
        .dat_out(dat_out[s]),
        .snp_out_valid(snp_out_valid[s]),
        .snp_out(snp_out[s]),
        .rsp_in_valid(rsp_in_valid[s]),
        .rsp_in(rsp_in[s]),
        .rsp_in_credit(rsp_in_credit[s]),
        .dat_in_valid(dat_in_valid[s]),
        .dat_in(dat_in[s]),
        .dat_in_credit(dat_in_credit[s]),
        .req_out_valid(req_out_valid[s]),
        .req_out(req_out[s]),
        .req_out_credit(req_out_credit[s]),
        .wb_out_credit(wb_out_credit[s]),
        .snp_out_credit(snp_out_credit[s]),
        .rsp_out_credit(rsp_out_credit[s]),
        .dat_out_credit(dat_out_credit[s])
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
      .rst_n(rst_n),
      .link_up(link_up[0]),
      .valid(tx_valid[0]),
      .flit(tx_data[0])
  );

  tb_link_mon #(.NAME("link 1->0")) u_mon10 (
      .clk(clk),
      .rst_n(rst_n),
      .link_up(link_up[1]),
      .valid(tx_valid[1]),
      .flit(tx_data[1])
  );

  // PHY POWER STATES
  int flit_trace = 0;  // also prints the PHY power state changes
  int cycles_out_of_reset = 0;
  longint phy_state_cycles[4];

  tb_phy_power u_power (
      .clk(clk),
      .rst_n(rst_n && !bridge_reset[0] && !bridge_reset[1]),
      .trace(flit_trace != 0),
      .pm_req(pm_req),
      .tx_valid(tx_valid),
      .pm_ack(pm_ack),
      .wake(wake)
  );

  always @(posedge clk) if (rst_n) phy_state_cycles[u_power.state]++;

  // FABRIC MODELS
  bit fabric_run = 0;
  int reset_cycles = 0;

  // Reset is synchronous, so outputs are checked from the second cycle of reset.
  always @(posedge clk) begin
    reset_cycles <= rst_n ? 0 : reset_cycles + 1;
    cycles_out_of_reset <= rst_n ? cycles_out_of_reset + 1 : 0;
  end

  // In the last cycle of reset the fabric already ticks, so its first credit
  // pulses reach the bridge in the first cycle after reset.
  bit releasing = 0;

  always @(posedge clk) begin
    if (!rst_n && !releasing) begin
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
      tb_fabric::update_hold();
      for (int s = 0; s < SOCKETS; s++) begin
        if (!bridge_reset[s]) begin
          fabric[s].take_credits(req_in_credit[s], snp_in_credit[s], rsp_in_credit[s], dat_in_credit[s]);
          if (req_out_valid[s]) fabric[s].bridge_req(fab_req_t'(req_out[s]));
          if (snp_out_valid[s]) fabric[s].bridge_snoop(fab_snp_t'(snp_out[s]));
          if (rsp_out_valid[s]) fabric[s].bridge_rsp(fab_rsp_t'(rsp_out[s]));
          if (dat_out_valid[s]) fabric[s].bridge_dat(fab_dat_t'(dat_out[s]));
        end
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

  // Every access has exactly one wait state, so PREADY must be low in the
  // first access cycle and high in the second. The driver still waits for
  // PREADY, so a late one is reported and the access completes.
  localparam int ApbAccessCycles = 2;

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
    if (waited != ApbAccessCycles)
      tb_error($sformatf("socket %0d: APB %s of %h completed in access cycle %0d, expected %0d", s,
                         write ? "write" : "read", addr, waited, ApbAccessCycles));
    rdata = prdata[s];
    error = pslverr[s];
    psel[s] <= 0;
    penable[s] <= 0;
  endtask

  // APB READ ACROSS A RESET RELEASE
  // The setup phase is driven in the last reset cycle and the access phase in
  // the first cycle after it, which the bridge must complete in the second.
  logic [31:0] release_data[SOCKETS];
  bit release_done[SOCKETS];

  function automatic void release_read_setup(input int s, input logic [11:0] addr);
    release_done[s] = 0;
    psel[s] = 1;
    penable[s] = 0;
    pwrite[s] = 0;
    paddr[s] = addr;
  endfunction

  task automatic release_read_access(input int s);
    penable[s] = 1;
    fork
      begin
        int waited;
        waited = 0;
        do begin
          @(posedge clk);
          waited++;
          if (waited > 1000) $fatal(1, "socket %0d: APB access across the reset release never completed", s);
        end while (pready[s] !== 1'b1);
        if (waited != ApbAccessCycles)
          tb_error($sformatf("socket %0d: APB read across the reset release completed in access cycle %0d, expected %0d",
                             s, waited, ApbAccessCycles));
        if (pslverr[s] === 1'b1) tb_error($sformatf("socket %0d: PSLVERR on the read across the reset release", s));
        release_data[s] = prdata[s];
        psel[s] <= 0;
        penable[s] <= 0;
        release_done[s] = 1;
      end
    join_none
  endtask

  // FIRST CYCLES AFTER RESET
  // Cycle of the first APB access phase, fabric credit pulse, and REQ credit
  // and request of each requester, counted from 1 for the first cycle after
  // the release of each bridge's reset.
  int since_reset[SOCKETS];
  int first_apb[SOCKETS];
  int first_credit[SOCKETS];
  int first_req_credit[SOCKETS][REQUESTERS];
  int first_request[SOCKETS][REQUESTERS];

  always @(posedge clk)
    for (int s = 0; s < SOCKETS; s++) begin
      if (!rst_n || bridge_reset[s]) begin
        since_reset[s] = 0;
        first_apb[s] = 0;
        first_credit[s] = 0;
        for (int a = 0; a < REQUESTERS; a++) begin
          first_req_credit[s][a] = 0;
          first_request[s][a] = 0;
        end
      end else begin
        fab_req_t req;
        req = fab_req_t'(req_in[s]);
        since_reset[s]++;
        if (first_apb[s] == 0 && psel[s] === 1'b1 && penable[s] === 1'b1) first_apb[s] = since_reset[s];
        if (first_credit[s] == 0 && (req_out_credit[s] === 1'b1 || wb_out_credit[s] === 1'b1 ||
            snp_out_credit[s] === 1'b1 || rsp_out_credit[s] === 1'b1 || dat_out_credit[s] === 1'b1))
          first_credit[s] = since_reset[s];
        for (int a = 0; a < REQUESTERS; a++)
          if (first_req_credit[s][a] == 0 && req_in_credit[s][a] === 1'b1) first_req_credit[s][a] = since_reset[s];
        if (req_in_valid[s] === 1'b1 && int'(req.src) < REQUESTERS && first_request[s][req.src] == 0)
          first_request[s][req.src] = since_reset[s];
      end
    end

  // The accesses across a reset release came as early as the ports allow.
  // A requester given (requester >= 0) had a request queued at the release.
  function automatic void check_first_cycles(int s, string what, int requester);
    $display("[%0d] socket %0d after %s: APB access phase in cycle %0d, first fabric credit in cycle %0d", tb_cfg::now, s,
             what, first_apb[s], first_credit[s]);
    if (first_apb[s] != 1) tb_error($sformatf("socket %0d: no APB access phase in the first cycle after %s", s, what));
    if (first_credit[s] != 1) tb_error($sformatf("socket %0d: no fabric credit pulse in the first cycle after %s", s, what));
    if (requester < 0) return;
    $display("[%0d] socket %0d after %s: first REQ credit of requester %0d in cycle %0d, its first request in cycle %0d",
             tb_cfg::now, s, what, requester, first_req_credit[s][requester], first_request[s][requester]);
    if (first_req_credit[s][requester] == 0 || first_request[s][requester] != first_req_credit[s][requester] + 1)
      tb_error($sformatf("socket %0d: requester %0d did not send in the cycle after its first credit after %s", s,
                         requester, what));
  endfunction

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

    // read the map back
    for (int r = 0; r < ADDR_RANGES; r++) begin
      apb_read(s, 12'h100 + 12'(16 * r), value);
      if (value !== 32'(tb_cfg::map[r].base))
        tb_error($sformatf("socket %0d: ADDR_BASE %0d reads %h, written %h", s, r, value, tb_cfg::map[r].base));
      apb_read(s, 12'h104 + 12'(16 * r), value);
      if (value !== 32'(tb_cfg::map[r].limit))
        tb_error($sformatf("socket %0d: ADDR_LIMIT %0d reads %h, written %h", s, r, value, tb_cfg::map[r].limit));
      apb_read(s, 12'h108 + 12'(16 * r), value);
      if (value !== {26'd0, 2'(tb_cfg::map[r].home), 3'd0, tb_cfg::map[r].valid})
        tb_error($sformatf("socket %0d: ADDR_ATTR %0d reads %h", s, r, value));
    end
    apb_read(s, 12'h00C, value);
    if (value !== 32'(s)) tb_error($sformatf("socket %0d: SOCKET reads %h", s, value));
    apb_read(s, 12'h010, value);
    tb_note($sformatf("socket %0d STATUS %h", s, value));
  endtask

  // ERROR LOG READOUT
  // Printed at the end of every test and before a hang is reported, as seen
  // through the registers. ERR_STATUS bit c stands for err_code_e value c.
  task automatic show_error_log();
    logic [31:0] status, first, low, high, count, crc, state;
    for (int s = 0; s < SOCKETS; s++) begin
      apb_read(s, 12'h010, state);
      apb_read(s, 12'h040, status);
      apb_read(s, 12'h044, first);
      apb_read(s, 12'h048, low);
      apb_read(s, 12'h04C, high);
      apb_read(s, 12'h050, count);
      apb_read(s, 12'h054, crc);
      $display("socket %0d: STATUS %h, ERR_STATUS %h, first valid %0d code %0d source %0d line %h, ERR_COUNT %0d, CRC_COUNT %0d",
               s, state, status, first[31], first[3:0], first[11:8], {high[9:0], low}, count, crc);
    end
  endtask

  // FLIT TRACE
  // +flit_trace=N prints the first N flits that each bridge hands to its PHY
  // after reset, with the cycle counted from the release of rst_n.
  int flits_traced[SOCKETS];

  function automatic string flit_text(logic [FLIT_W-1:0] flit);
    flit_trailer_t trailer;
    flit_hdr_t header;
    data_tag_t data_tag;
    string text;
    trailer = flit[FLIT_W-1:FLIT_PAYLOAD_W];
    text = $sformatf("%s seq %0d ack %0d credits %0d on VC %0d", flit_kind_e'(trailer.kind), trailer.seq, trailer.ack,
                     trailer.credit_count, trailer.credit_vc);
    case (trailer.kind)
      FLIT_LINK:
      text = {text, $sformatf(", %s(%0d)", link_ctl_e'(trailer.kind_field[2:0]), flit[6:0])};
      FLIT_DATA: begin
        data_tag = trailer.kind_field;
        text = {text, $sformatf(", tag %h beat %0d meta %0d", data_tag.tag, data_tag.beat, data_tag.meta)};
      end
      FLIT_CONTROL:
      for (int h = 0; h < HDRS_PER_FLIT; h++) begin
        header = flit[h*HDR_W+:HDR_W];
        if (header.valid)
          text = {text, $sformatf(", [VC %0d op %0d line %h src %h dst %h]", header.vc, header.op, header.addr,
                                  header.src_tag, header.dst_tag)};
      end
      default: ;
    endcase
    return text;
  endfunction

  always @(posedge clk) begin
    for (int s = 0; s < SOCKETS; s++) begin
      if (!rst_n) flits_traced[s] <= 0;
      else if (tx_valid[s] === 1'b1 && flits_traced[s] < flit_trace) begin
        flits_traced[s] <= flits_traced[s] + 1;
        $display("flit trace: cycle %0d after reset, socket %0d sends %s (link_up %b)", cycles_out_of_reset, s,
                 flit_text(tx_data[s]), link_up[s]);
      end
    end
  end

  `include "tb_sys_tests.svh"
  `include "tb_sys_power.svh"
  `include "tb_sys_stress.svh"
  `include "tb_sys_ports.svh"
  `include "tb_sys_link_faults.svh"
endmodule
