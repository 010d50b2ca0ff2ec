// Checker for sfx_link_rxq_rows: row and output buffer bounds, bypass only when empty.
module sfx_link_rxq_rows_chk #(
    parameter int DEPTH     = 64,
    parameter int PTR_W     = 7,
    parameter int SLOT_W    = 2,
    parameter int OUT_DEPTH = 8,
    parameter int OUT_CNT_W = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [    PTR_W-1:0] stored_rows,
    input logic                 ram_wen,
    input logic                 issue,
    input logic                 bypass,
    input logic [   SLOT_W-1:0] inflight,
    input logic [OUT_CNT_W-1:0] out_count
);

  a_rows :
  assert property (@(posedge clk) disable iff (!rst_n) int'(stored_rows) <= DEPTH)
  else $error("row RAM holds more rows than its depth");

  a_row_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ram_wen && !issue && int'(stored_rows) == DEPTH))
  else $error("row written to a full row RAM");

  a_out_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(out_count) <= OUT_DEPTH)
  else $error("output buffer over its depth");

  a_bypass_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      bypass |-> stored_rows == '0 && inflight == '0)
  else $error("bypass past stored rows");

endmodule
