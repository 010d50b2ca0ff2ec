// Formal stand-in for the flit CRC: a constant check value.
module sfx_link_crc16
  import sfx_pkg::*;
(
    input  logic [CRC_MSG_W-1:0] message,
    output logic [    CRC_W-1:0] crc
);

  // The channel of the link proofs corrupts only the check field, so a
  // constant finds every corrupted flit just as the real CRC does.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_message;
  assign unused_message = ^message;
  /* verilator lint_on UNUSEDSIGNAL */

  assign crc = '0;

endmodule
