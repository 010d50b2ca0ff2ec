module tb_power_mon
  import sfx_pkg::*;
  import tb_sys_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 bridge_rst_n [2],
    input int                   phy_power,       // tb_phy_power_e of the PHY model
    input logic [          1:0] phy_state,
    input int                   phy_timer,
    input int                   exit_standby,
    input int                   exit_sleep,
    input logic [          1:0] pm_req       [2],
    input logic                 pm_ack       [2],
    input logic                 req_valid    [2],
    input logic [FAB_REQ_W-1:0] req          [2],
    input logic                 tx_valid     [2],
    input logic [   FLIT_W-1:0] tx_data      [2],
    input logic [         15:0] group_enable [2]   // enable inputs of the 16 tracker clock gates
);
  localparam int PhyLow = 2;  // PHY_LOW and PHY_EXITING of tb_phy_power
  localparam int PhyExiting = 3;

  typedef struct {
    line_addr_t line;
    longint offered;
    int allowance;  // PHY exit cycles still to run when the request was offered
    int state;
  } tb_wake_t;

  // WINDOW COUNTERS
  longint cycles;
  longint sleep_cycles[2];  // the PHY reports sleep at this end
  longint standby_cycles[2];
  longint group_on[2];

  // SINCE EACH BRIDGE'S RESET
  longint bridge_cycles[2];
  longint bridge_sleep[2];
  longint bridge_standby[2];
  longint bridge_group_on[2];
  longint bridge_sleep_entries[2];
  longint bridge_standby_entries[2];
  logic was_sleep[2];
  logic was_standby[2];

  // WAKE OVERHEAD
  tb_wake_t waiting[2][$];
  longint wake_samples[3];  // by pm_state_e
  int wake_max[3];
  int wake_worst_socket[3];

  bit report = 0;  // print every wake measurement

  // HANDSHAKE FLITS SENT
  longint ctl_sent[2][8];  // by socket and link_ctl_e
  int ctl_target[2][8];  // payload bits 1:0 of the last one

  function automatic void clear();
    cycles = 0;
    for (int s = 0; s < 2; s++) begin
      sleep_cycles[s] = 0;
      standby_cycles[s] = 0;
      group_on[s] = 0;
    end
  endfunction

  function automatic void clear_wake();
    for (int k = 0; k < 3; k++) begin
      wake_samples[k] = 0;
      wake_max[k] = -1000000;
      wake_worst_socket[k] = -1;
    end
    for (int s = 0; s < 2; s++) waiting[s].delete();
  endfunction

  initial begin
    clear();
    clear_wake();
    for (int s = 0; s < 2; s++) begin
      bridge_cycles[s] = 0;
      bridge_sleep[s] = 0;
      bridge_standby[s] = 0;
      bridge_group_on[s] = 0;
      bridge_sleep_entries[s] = 0;
      bridge_standby_entries[s] = 0;
      was_sleep[s] = 0;
      was_standby[s] = 0;
      for (int k = 0; k < 8; k++) ctl_sent[s][k] = 0;
    end
  end

  always @(posedge clk) begin
    flit_trailer_t trailer;
    flit_hdr_t header;
    fab_req_t request;
    socket_t home;
    tb_wake_t entry;
    int overhead;
    if (rst_n) cycles++;
    for (int s = 0; s < 2; s++) begin
      if (!bridge_rst_n[s]) begin
        bridge_cycles[s] = 0;
        bridge_sleep[s] = 0;
        bridge_standby[s] = 0;
        bridge_group_on[s] = 0;
        bridge_sleep_entries[s] = 0;
        bridge_standby_entries[s] = 0;
        was_sleep[s] = 0;
        was_standby[s] = 0;
        waiting[s].delete();
        continue;
      end
      bridge_cycles[s]++;
      bridge_group_on[s] += $countones(group_enable[s]);
      if (pm_ack[s] && pm_req[s] == PM_SLEEP) bridge_sleep[s]++;
      if (pm_ack[s] && pm_req[s] == PM_STANDBY) bridge_standby[s]++;
      if (pm_ack[s] && pm_req[s] == PM_SLEEP && !was_sleep[s]) bridge_sleep_entries[s]++;
      if (pm_ack[s] && pm_req[s] == PM_STANDBY && !was_standby[s]) bridge_standby_entries[s]++;
      was_sleep[s] = pm_ack[s] && pm_req[s] == PM_SLEEP;
      was_standby[s] = pm_ack[s] && pm_req[s] == PM_STANDBY;
      if (rst_n) begin
        group_on[s] += $countones(group_enable[s]);
        if (pm_ack[s] && pm_req[s] == PM_SLEEP) sleep_cycles[s]++;
        if (pm_ack[s] && pm_req[s] == PM_STANDBY) standby_cycles[s]++;
      end

      // requests offered at the fabric port while the link is in standby or sleep
      if (req_valid[s] === 1'b1 && (phy_power == PhyLow || phy_power == PhyExiting)) begin
        request = fab_req_t'(req[s]);
        if (tb_decode(request.addr, home) && int'(home) != s) begin
          entry.line = request.addr;
          entry.offered = cycles;
          entry.state = int'(phy_state);
          if (phy_power == PhyLow) entry.allowance = phy_state == PM_SLEEP ? exit_sleep : exit_standby;
          else entry.allowance = phy_timer;
          waiting[s].push_back(entry);
        end
      end

      // its first flit at the PHY
      if (tx_valid[s] === 1'b1) begin
        trailer = tx_data[s][FLIT_W-1:FLIT_PAYLOAD_W];
        if (trailer.kind == FLIT_LINK) begin
          ctl_sent[s][trailer.kind_field[2:0]]++;
          ctl_target[s][trailer.kind_field[2:0]] = int'(tx_data[s][1:0]);
        end
        if (trailer.kind == FLIT_CONTROL)
          for (int h = 0; h < HDRS_PER_FLIT; h++) begin
            header = tx_data[s][h*HDR_W+:HDR_W];
            if (!header.valid || header.vc != VC_REQ) continue;
            for (int k = 0; k < waiting[s].size(); k++) begin
              if (waiting[s][k].line != header.addr) continue;
              overhead = int'(cycles - waiting[s][k].offered) - waiting[s][k].allowance;
              if (report)
                $display("[%0d] wake: socket %0d line %h offered in power state %0d, first flit after %0d cycles, overhead %0d",
                       tb_cfg::now, s, header.addr, waiting[s][k].state, cycles - waiting[s][k].offered, overhead);
              wake_samples[waiting[s][k].state]++;
              if (overhead > wake_max[waiting[s][k].state]) begin
                wake_max[waiting[s][k].state] = overhead;
                wake_worst_socket[waiting[s][k].state] = s;
              end
              waiting[s].delete(k);
              break;
            end
          end
      end
    end
  end
endmodule
