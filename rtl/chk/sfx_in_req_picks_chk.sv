// Checker for sfx_in_req_picks: every live pick names an entry that wants its port.
module sfx_in_req_picks_chk
  import sfx_pkg::*;
  import sfx_in_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [IN_ENTRIES-1:0] want     [PORTS],
    input logic [     PORTS-1:0] pick_live,
    input logic [  IN_INDEX_W:0] pick_q   [PORTS]
);

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    a_pick_wanted :
    assert property (@(posedge clk) disable iff (!rst_n)
                     pick_live[p] |-> want[p][pick_q[p][IN_INDEX_W-1:0]])
    else
      $error(
          "sfx_in_req_picks_chk: port %0d serves entry %0d, which does not want it",
          p,
          pick_q[p][IN_INDEX_W-1:0]
      );
  end

endmodule
