// Flit CRC-16 as one XOR tree per check bit.
module sfx_link_crc16
  import sfx_pkg::*;
(
    input  logic [CRC_MSG_W-1:0] message,
    output logic [    CRC_W-1:0] crc
);

  // Row j holds the message bits that feed check bit j, with the share of the
  // initial value in the top bit. The table is folded from the serial register
  // at elaboration, so each check bit becomes a balanced tree of about 10 levels.
  localparam int ROW_W = CRC_MSG_W + 1;

  typedef logic [CRC_W-1:0][ROW_W-1:0] crc_table_t;

  function automatic crc_table_t crc_table();
    crc_table_t state;
    logic [ROW_W-1:0] feedback;

    for (int j = 0; j < CRC_W; j++) begin
      state[j] = '0;
      state[j][CRC_MSG_W] = CRC_INIT[j];
    end

    for (int i = CRC_MSG_W - 1; i >= 0; i--) begin
      feedback = state[CRC_W-1];
      feedback[i] = ~feedback[i];
      for (int j = CRC_W - 1; j > 0; j--) begin
        state[j] = state[j-1] ^ (CRC_POLY[j] ? feedback : '0);
      end
      state[0] = CRC_POLY[0] ? feedback : '0;
    end

    return state;
  endfunction

  localparam crc_table_t TABLE = crc_table();

  always_comb begin
    for (int j = 0; j < CRC_W; j++) begin
      crc[j] = ^(TABLE[j][CRC_MSG_W-1:0] & message) ^ TABLE[j][CRC_MSG_W];
    end
  end

endmodule
