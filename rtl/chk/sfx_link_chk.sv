// Checker for sfx_link: fatal state, quiet PHY, power requests and the handshake flit.
module sfx_link_chk
  import sfx_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            enable,
    input logic            fatal,
    input logic            phy_tx_valid,
    input pm_state_e       phy_pm_req,
    input logic            phy_pm_ack,
    input logic      [2:0] pm_fsm,
    input logic            pm_entry,
    input logic            pm_early_exit,
    input logic            pm_tx_on,
    input logic            pm_seq_stop,
    input logic            seq_sent,
    input logic            pm_flit_send,
    input logic            pm_flit_sent,
    input link_ctl_e       pm_flit_ctl,
    input logic            own_send,
    input logic            own_wake,
    input logic            replay_empty,   // no unacknowledged flit and no replay running
    input logic            replay_start,
    input logic            replay_pending  // the receiver awaits a replay
);

  // encodings of the link's power states
  localparam logic [2:0] PM_ST_ACTIVE = 3'd0;
  localparam logic [2:0] PM_ST_REQUEST = 3'd1;
  localparam logic [2:0] PM_ST_WITHDRAW = 3'd2;
  localparam logic [2:0] PM_ST_COMMIT = 3'd3;
  localparam logic [2:0] PM_ST_LOW = 3'd4;
  localparam logic [2:0] PM_ST_WAKE = 3'd5;

  // LINK STATE
  a_fatal_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) fatal |=> fatal);
  a_quiet_when_unusable :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |=> !phy_tx_valid);

  // PHY POWER REQUESTS
  a_quiet_when_low :
  assert property (@(posedge clk) disable iff (!rst_n)
      phy_pm_req != PM_ACTIVE && phy_pm_ack |-> !phy_tx_valid);
  a_quiet_until_active :
  assert property (@(posedge clk) disable iff (!rst_n) !pm_tx_on |=> !phy_tx_valid);
  a_pm_req_encoding :
  assert property (@(posedge clk) disable iff (!rst_n) phy_pm_req != pm_state_e'(2'd3));
  a_low_request_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
      phy_pm_req != PM_ACTIVE |-> pm_fsm == PM_ST_COMMIT || pm_fsm == PM_ST_LOW);

  // DR-4: nothing can need a replay once the PHY has entered
  a_replay_empty_at_entry :
  assert property (@(posedge clk) disable iff (!rst_n) pm_entry |-> replay_empty);
  a_replay_empty_at_early_exit :
  assert property (@(posedge clk) disable iff (!rst_n) pm_early_exit |-> replay_empty);

  // SEQUENCED FLITS STOP DURING THE HANDSHAKE
  a_no_sequenced_in_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
      pm_fsm == PM_ST_REQUEST || pm_fsm == PM_ST_COMMIT |-> !seq_sent);
  a_stop_in_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
      pm_fsm == PM_ST_REQUEST || pm_fsm == PM_ST_COMMIT |-> pm_seq_stop);
  a_no_sequenced_when_off :
  assert property (@(posedge clk) disable iff (!rst_n) !pm_tx_on |-> !seq_sent);

  // HANDSHAKE FLIT
  a_pm_flit_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      pm_flit_send |-> pm_flit_ctl != LCTL_REPLAY_REQ);
  a_pm_flit_sent_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) pm_flit_sent |-> pm_flit_send && pm_tx_on);
  a_own_flit_in_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
      own_send |-> pm_fsm == PM_ST_REQUEST || pm_fsm == PM_ST_WITHDRAW ||
      (pm_fsm == PM_ST_ACTIVE && own_wake));

  // POWER TRANSITIONS
  logic [2:0] pm_fsm_q;
  pm_state_e low_state;  // state that the PHY entered last

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pm_fsm_q  <= PM_ST_ACTIVE;
      low_state <= PM_ACTIVE;
    end else begin
      pm_fsm_q <= pm_fsm;
      if (pm_entry) low_state <= phy_pm_req;
    end
  end

  function automatic logic moved(logic [2:0] from, logic [2:0] to);
    return pm_fsm_q == from && pm_fsm == to;
  endfunction

  c_pm_request :
  cover property (@(posedge clk) disable iff (!rst_n) moved(PM_ST_ACTIVE, PM_ST_REQUEST));
  c_pm_respond :
  cover property (@(posedge clk) disable iff (!rst_n) moved(PM_ST_ACTIVE, PM_ST_COMMIT));
  c_pm_acknowledged :
  cover property (@(posedge clk) disable iff (!rst_n) moved(PM_ST_REQUEST, PM_ST_COMMIT));
  c_pm_declined :
  cover property (@(posedge clk) disable iff (!rst_n) moved(PM_ST_REQUEST, PM_ST_ACTIVE));
  c_pm_withdraw :
  cover property (@(posedge clk) disable iff (!rst_n) moved(PM_ST_REQUEST, PM_ST_WITHDRAW));
  c_pm_withdrawn :
  cover property (@(posedge clk) disable iff (!rst_n) moved(PM_ST_WITHDRAW, PM_ST_ACTIVE));
  c_pm_back_out :
  cover property (@(posedge clk) disable iff (!rst_n) moved(PM_ST_COMMIT, PM_ST_ACTIVE));
  c_pm_enter_standby :
  cover property (@(posedge clk) disable iff (!rst_n) pm_entry && phy_pm_req == PM_STANDBY);
  c_pm_enter_sleep :
  cover property (@(posedge clk) disable iff (!rst_n) pm_entry && phy_pm_req == PM_SLEEP);
  c_pm_early_exit :
  cover property (@(posedge clk) disable iff (!rst_n) pm_early_exit);
  c_pm_exit_standby :
  cover property (@(posedge clk) disable iff (!rst_n) moved(
      PM_ST_WAKE, PM_ST_ACTIVE
  ) && low_state == PM_STANDBY);
  c_pm_exit_sleep :
  cover property (@(posedge clk) disable iff (!rst_n) moved(
      PM_ST_WAKE, PM_ST_ACTIVE
  ) && low_state == PM_SLEEP);

  // REPLAYS DURING ENTRY
  // Sequenced flits have stopped, so a replay here follows a dropped idle or
  // link flit.
  c_replay_pending_in_entry :
  cover property (@(posedge clk) disable iff (!rst_n) replay_pending && pm_seq_stop);
  c_replay_in_entry :
  cover property (@(posedge clk) disable iff (!rst_n) replay_start && pm_seq_stop);

endmodule
