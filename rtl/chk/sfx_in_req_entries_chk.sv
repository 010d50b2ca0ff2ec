// Checker for sfx_in_req_entries: every flop change is covered by its group clock request.
module sfx_in_req_entries_chk
  import sfx_pkg::*;
  import sfx_in_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input req_entry_t                  entry_q  [IN_ENTRIES],
    input req_entry_t                  entry_d  [IN_ENTRIES],
    input logic       [IN_ENTRIES-1:0] touch,
    input logic       [    GROUPS-1:0] group_req
);

  for (genvar i = 0; i < IN_ENTRIES; i++) begin : g_entry
    a_change_requests_clock :
    assert property (@(posedge clk) disable iff (!rst_n) entry_d[i] != entry_q[i] |-> touch[i])
    else $error("sfx_in_req_entries_chk: entry %0d changes without its group clock", i);

    a_group_follows_touch :
    assert property (@(posedge clk) disable iff (!rst_n) touch[i] |-> group_req[i/GROUP_SIZE])
    else $error("sfx_in_req_entries_chk: group %0d not requested", i / GROUP_SIZE);
  end

endmodule
