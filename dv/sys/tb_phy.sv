module tb_phy
  import sfx_pkg::*;
  import tb_sys_pkg::*;
#(
    parameter int BEATS = 1  // PHY beats per flit
) (
    input  logic                    clk,
    input  logic                    tx_valid,
    input  logic [FLIT_W/BEATS-1:0] tx_data,
    output logic                    rx_valid,
    output logic [FLIT_W/BEATS-1:0] rx_data
);
  localparam int SLOTS = 32;
  localparam int LANE_W = FLIT_W / BEATS;

  logic slot_valid[SLOTS];
  logic slot_bad[SLOTS];
  logic [LANE_W-1:0] slot_data[SLOTS];
  logic [FLIT_W-1:0] assembled;  // beats of the flit coming in
  int in_beat = 0;  // beat index of the next valid input beat
  int cycle = 0;
  longint sent[4];
  longint corrupted[4];

  // FAULT KNOBS
  // Set by the tests through hierarchical names.
  int latency = 0;  // this direction's latency, 0 takes tb_phy_cfg::latency, set only before a reset
  bit down = 0;  // link down, flits in flight and new ones are lost
  bit mute = 0;  // beats sent now are lost, those in flight still arrive
  int corrupt_kind = -1;  // flit_kind_e of the next flits to corrupt, -1 for none
  int corrupt_ctl = -1;  // with FLIT_LINK, only this link_ctl_e, -1 for any
  int corrupt_left = 0;
  longint corrupt_from = -1;  // every flit from this tb_cfg::now on gets a bad CRC, -1 for none
  int drop_left = 0;  // first-time sequenced flits still to drop, one beat per flit only
  bit drop_before_idle = 1;  // drop only a flit that idle flits follow
  int drop_idle_run = 1;  // how many, at most the latency less one
  longint corrupted_ctl[8];  // link flits corrupted, by link_ctl_e
  longint dropped;
  int delivered_next_seq = 0;  // next new sequence number seen at the output

  initial begin
    for (int k = 0; k < SLOTS; k++) begin
      slot_valid[k] = 0;
      slot_bad[k] = 0;
    end
    rx_valid = 0;
    rx_data = '0;
  end

  function automatic int delay();
    return latency > 0 ? latency : tb_phy_cfg::latency;
  endfunction

  function automatic bit sequenced(logic [FLIT_W-1:0] flit);
    flit_trailer_t trailer;
    trailer = flit[FLIT_W-1:FLIT_PAYLOAD_W];
    return trailer.kind == FLIT_CONTROL || trailer.kind == FLIT_DATA;
  endfunction

  function automatic int seq_of(logic [FLIT_W-1:0] flit);
    flit_trailer_t trailer;
    trailer = flit[FLIT_W-1:FLIT_PAYLOAD_W];
    return int'(trailer.seq);
  endfunction

  // Slot of beat b of the flit whose last beat comes in this cycle. Earlier
  // beats are still in the delay line, because the latency is at least two.
  function automatic int beat_slot(int b);
    return (cycle - (BEATS - 1 - b) + delay() - 1) % SLOTS;
  endfunction

  // Each flit may get one flipped bit, so the receiver sees a CRC error. A
  // flit is judged when its last beat comes in, which holds the trailer. The
  // input is stored before the output is read, so the drop can look one flit
  // ahead for any latency of two or more.
  always @(posedge clk) begin
    logic [FLIT_W-1:0] flit;
    flit_trailer_t trailer;
    logic out_valid;
    logic out_bad;
    logic [LANE_W-1:0] out_data;
    logic [FLIT_W-1:0] out_flit;
    logic [FLIT_W-1:0] next_flit;
    int kind;
    int slot;
    int out_slot;
    int next_slot;
    int beat;
    int bit_index;
    bit bad;
    bit last_beat;

    if (down) foreach (slot_valid[k]) slot_valid[k] = 0;

    // INPUT
    beat = in_beat;
    if (tx_valid && !down) in_beat = (in_beat + 1) % BEATS;
    else in_beat = 0;
    assembled[beat*LANE_W+:LANE_W] = tx_data;
    last_beat = tx_valid && !down && !mute && beat == BEATS - 1;
    slot = (cycle + delay() - 1) % SLOTS;
    slot_valid[slot] = tx_valid && !down && !mute;
    slot_data[slot] = tx_data;
    slot_bad[slot] = 0;
    flit = assembled;
    trailer = flit[FLIT_W-1:FLIT_PAYLOAD_W];
    kind = int'(trailer.kind);
    bad = 0;
    bit_index = -1;
    if (last_beat) begin
      sent[kind]++;
      if (tb_phy_cfg::error_kinds[kind] && tb_rng::below(1000000) < tb_phy_cfg::error_ppm) begin
        bit_index = tb_rng::below(FLIT_W);
        corrupted[kind]++;
        bad = 1;
      end else if (corrupt_from >= 0 && tb_cfg::now >= corrupt_from) begin
        bit_index = FLIT_W - 1 - tb_rng::below(CRC_W);
        corrupted[kind]++;
        bad = 1;
      end else if (corrupt_left > 0 && kind == corrupt_kind &&
                   (kind != FLIT_LINK || corrupt_ctl < 0 || int'(trailer.kind_field[2:0]) == corrupt_ctl)) begin
        // flip a CRC bit, so the flit's fields stay readable in a trace
        bit_index = FLIT_W - 1 - tb_rng::below(CRC_W);
        corrupted[kind]++;
        if (kind == FLIT_LINK) corrupted_ctl[trailer.kind_field[2:0]]++;
        corrupt_left--;
        bad = 1;
        $display("[%0d] %m: corrupts a %s flit (link control %0d, seq %0d)", tb_cfg::now, flit_kind_e'(kind),
                 trailer.kind_field[2:0], trailer.seq);
      end
    end
    if (bad) begin
      slot_data[beat_slot(bit_index / LANE_W)][bit_index%LANE_W] ^= 1'b1;
      for (int b = 0; b < BEATS; b++) slot_bad[beat_slot(b)] = 1;
    end

    // OUTPUT
    out_slot = cycle % SLOTS;
    out_valid = slot_valid[out_slot] && !down;
    out_data = slot_data[out_slot];
    out_bad = slot_bad[out_slot];
    if (down) delivered_next_seq = 0;
    if (BEATS > 1 && drop_left > 0) $fatal(1, "%m: whole-flit drops need one beat per flit");
    out_flit = FLIT_W'(out_data);
    if (BEATS == 1 && out_valid && !out_bad && sequenced(out_flit) && seq_of(out_flit) == delivered_next_seq) begin
      bit idle_after;
      idle_after = 1;
      for (int k = 0; k < drop_idle_run && k < delay() - 1; k++) begin
        next_slot = (cycle + 1 + k) % SLOTS;
        next_flit = FLIT_W'(slot_data[next_slot]);
        if (!slot_valid[next_slot] || next_flit[FLIT_PAYLOAD_W+1:FLIT_PAYLOAD_W] != FLIT_IDLE) idle_after = 0;
      end
      delivered_next_seq = (delivered_next_seq + 1) % 128;
      if (drop_left > 0 && (!drop_before_idle || idle_after)) begin
        out_valid = 0;
        drop_left--;
        dropped++;
        $display("[%0d] %m: drops the flit with seq %0d", tb_cfg::now, seq_of(out_flit));
      end
    end
    rx_valid <= out_valid;
    rx_data <= out_data;
    slot_valid[out_slot] = 0;
    cycle++;
  end
endmodule

// POWER STATES OF ONE LINK
// The PHY enters standby or sleep only when both ends request it, and only
// after the entry time. When either end asks to leave, phy_wake is raised
// at the other end until the exit time has passed.
module tb_phy_power
  import sfx_pkg::*;
  import tb_sys_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       trace,
    input  logic [1:0] pm_req  [2],
    input  logic       tx_valid[2],
    output logic       pm_ack  [2],
    output logic       wake    [2]
);
  typedef enum int {
    PHY_ACTIVE,
    PHY_ENTERING,
    PHY_LOW,
    PHY_EXITING
  } tb_phy_power_e;

  // Times by pm_state_e, overridden by +phy_standby_entry and the like
  int entry_cycles[3] = '{0, 8, 32};
  int exit_cycles[3] = '{0, 32, 256};

  tb_phy_power_e power;
  logic [1:0] state;  // pm_state_e the PHY is in
  logic [1:0] target;
  int timer;
  int cycles;
  logic low_acked[2];  // the bridge has seen its standby or sleep acknowledged

  initial begin
    if ($value$plusargs("phy_standby_entry=%d", entry_cycles[PM_STANDBY])) ;
    if ($value$plusargs("phy_sleep_entry=%d", entry_cycles[PM_SLEEP])) ;
    if ($value$plusargs("phy_standby_exit=%d", exit_cycles[PM_STANDBY])) ;
    if ($value$plusargs("phy_sleep_exit=%d", exit_cycles[PM_SLEEP])) ;
    for (int k = 1; k < 3; k++)
      if (entry_cycles[k] < 1 || exit_cycles[k] < 1) $fatal(1, "PHY entry and exit times must be at least one cycle");
  end

  // The acknowledge compares with the current request, so it is never a
  // stale one for the state the bridge asked for a cycle earlier.
  always_comb for (int s = 0; s < 2; s++) pm_ack[s] = rst_n && pm_req[s] === state;

  always @(posedge clk) begin
    if (!rst_n) begin
      power <= PHY_ACTIVE;
      state <= PM_ACTIVE;
      timer <= 0;
      cycles <= 0;
      for (int s = 0; s < 2; s++) begin
        low_acked[s] <= 0;
        wake[s] <= 0;
      end
    end else begin
      cycles <= cycles + 1;
      case (power)
        PHY_ACTIVE:
        if (pm_req[0] === pm_req[1] && pm_req[0] != PM_ACTIVE) begin
          power  <= PHY_ENTERING;
          target <= pm_req[0];
          timer  <= entry_cycles[pm_req[0]];
        end
        PHY_ENTERING:
        if (pm_req[0] !== target || pm_req[1] !== target) begin
          power <= PHY_ACTIVE;
        end else if (timer <= 1) begin
          power <= PHY_LOW;
          state <= target;
          if (trace) $display("%m: PHY enters power state %0d at cycle %0d after reset", target, cycles);
        end else begin
          timer <= timer - 1;
        end
        PHY_LOW:
        if (pm_req[0] !== state || pm_req[1] !== state) begin
          power <= PHY_EXITING;
          timer <= exit_cycles[state];
          for (int s = 0; s < 2; s++) wake[s] <= pm_req[1-s] !== state;
        end
        PHY_EXITING:
        if (timer <= 1) begin
          power <= PHY_ACTIVE;
          state <= PM_ACTIVE;
          for (int s = 0; s < 2; s++) wake[s] <= 0;
          if (trace) $display("%m: PHY active again at cycle %0d after reset", cycles);
        end else begin
          timer <= timer - 1;
          for (int s = 0; s < 2; s++) wake[s] <= wake[s] | (pm_req[1-s] !== state);
        end
        default: ;
      endcase
      for (int s = 0; s < 2; s++) begin
        low_acked[s] <= pm_ack[s] && pm_req[s] !== PM_ACTIVE;
        if (tx_valid[s] === 1'b1 && low_acked[s])
          tb_error($sformatf("socket %0d: flit sent after the PHY acknowledged power state %0d", s, pm_req[s]));
      end
    end
  end
endmodule
