// Checker for sfx_ram_1r1w: no read of the row written in the same cycle.
module sfx_ram_chk #(
    parameter int ADDR_W = 6
) (
    input logic              clk,
    input logic              wen,
    input logic [ADDR_W-1:0] waddr,
    input logic              ren,
    input logic [ADDR_W-1:0] raddr
);

  // CONTROL NEVER UNKNOWN
  a_wen_known :
  assert property (@(posedge clk) !$isunknown(wen))
  else $error("sfx_ram_chk: wen is unknown");

  a_ren_known :
  assert property (@(posedge clk) !$isunknown(ren))
  else $error("sfx_ram_chk: ren is unknown");

  // The wrapper has no reset, and at the first clock edge the flops behind
  // its enables still hold their random initial values, so the row check
  // starts at the second edge.
  bit started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  // READ DURING WRITE OF THE SAME ROW
  a_no_read_of_written_row :
  assert property (@(posedge clk) disable iff (!started) !(wen && ren && waddr == raddr))
  else $error("sfx_ram_chk: row %0d read in the cycle it is written", raddr);

endmodule
