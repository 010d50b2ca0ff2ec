module tb_phy
  import sfx_pkg::*;
  import tb_sys_pkg::*;
(
    input  logic              clk,
    input  logic              tx_valid,
    input  logic [FLIT_W-1:0] tx_data,
    output logic              rx_valid,
    output logic [FLIT_W-1:0] rx_data
);
  localparam int SLOTS = 32;

  logic slot_valid[SLOTS];
  logic [FLIT_W-1:0] slot_data[SLOTS];
  int cycle = 0;
  longint sent[4];
  longint corrupted[4];

  initial begin
    for (int k = 0; k < SLOTS; k++) slot_valid[k] = 0;
    rx_valid = 0;
    rx_data = '0;
  end

  // Each flit may get one flipped bit, so the receiver sees a CRC error.
  always @(posedge clk) begin
    logic [FLIT_W-1:0] flit;
    int kind;
    int slot;
    flit = tx_data;
    kind = int'(tx_data[FLIT_PAYLOAD_W+1:FLIT_PAYLOAD_W]);
    if (tx_valid) begin
      sent[kind]++;
      if (tb_phy_cfg::error_kinds[kind] && tb_rng::below(1000000) < tb_phy_cfg::error_ppm) begin
        flit[tb_rng::below(FLIT_W)] ^= 1'b1;
        corrupted[kind]++;
      end
    end
    rx_valid <= slot_valid[cycle % SLOTS];
    rx_data <= slot_data[cycle % SLOTS];
    slot_valid[cycle%SLOTS] = 0;
    slot = (cycle + tb_phy_cfg::latency - 1) % SLOTS;
    slot_valid[slot] = tx_valid;
    slot_data[slot] = flit;
    cycle++;
  end
endmodule
