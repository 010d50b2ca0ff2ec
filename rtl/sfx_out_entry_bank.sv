// Entry flops of one clock-gated group of the outbound tracker.
module sfx_out_entry_bank
  import sfx_pkg::*;
  import sfx_out_pkg::*;
#(
    parameter int SIZE = GROUP_SIZE
) (
    input  logic      group_clk,
    input  logic      rst_n,
    input  logic      info_write[SIZE],
    input  out_info_t info_next [SIZE],
    input  out_ctrl_t ctrl_next [SIZE],
    output out_info_t info_q    [SIZE],
    output out_ctrl_t ctrl_q    [SIZE]
);

  // CONTROL
  always_ff @(posedge group_clk) begin
    for (int i = 0; i < SIZE; i++) begin
      if (!rst_n) ctrl_q[i] <= '0;
      else ctrl_q[i] <= ctrl_next[i];
    end
  end

  // ALLOCATION FIELDS
  // Not reset: every reader qualifies them with the entry state.
  always_ff @(posedge group_clk) begin
    for (int i = 0; i < SIZE; i++) begin
      if (info_write[i]) info_q[i] <= info_next[i];
    end
  end

endmodule
