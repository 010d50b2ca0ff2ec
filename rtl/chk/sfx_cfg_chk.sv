// Checker for sfx_cfg: APB answers, isolation flop and error event inputs.
module sfx_cfg_chk
  import sfx_pkg::*;
#(
    parameter int LINKS = 1
) (
    input logic       clk,
    input logic       rst_n,
    input logic       apb_psel,
    input logic       apb_penable,
    input logic       apb_pready,
    input logic       apb_pslverr,
    input logic       isolated,
    input err_event_t err_fp,
    input err_event_t err_ot,
    input err_event_t err_it,
    input err_event_t err_xs,
    input err_event_t err_filter,
    input err_event_t err_link   [LINKS]
);

  // APB
  // flops take their reset at the first edge, so the check starts at the second
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !apb_pready)
  else $error("sfx_cfg_chk: PREADY during reset");

  a_ready_in_access :
  assert property (@(posedge clk) apb_pready |-> apb_psel && apb_penable)
  else $error("sfx_cfg_chk: PREADY outside an access phase");

  a_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |=> !apb_pready)
  else $error("sfx_cfg_chk: PREADY held for a second cycle");

  a_error_with_ready :
  assert property (@(posedge clk) apb_pslverr |-> apb_pready)
  else $error("sfx_cfg_chk: PSLVERR without PREADY");

  // ISOLATION
  a_isolated_stable :
  assert property (@(posedge clk) rst_n && $past(rst_n) |-> $stable(isolated))
  else $error("sfx_cfg_chk: isolation changed outside reset");

  // ERROR EVENTS
  function automatic logic well_formed(logic valid, err_code_e code, err_source_e source,
                                       err_source_e expected);
    return !valid || (code >= ERR_UNMAPPED && code <= ERR_REMOTE_ERROR && source == expected);
  endfunction

  a_err_fp :
  assert property (@(posedge clk) disable iff (!rst_n) well_formed(
      err_fp.valid, err_fp.code, err_fp.source, SRC_FABRIC_PORT
  ))
  else $error("sfx_cfg_chk: bad error event from the fabric port");

  a_err_ot :
  assert property (@(posedge clk) disable iff (!rst_n) well_formed(
      err_ot.valid, err_ot.code, err_ot.source, SRC_OUT_TRACKER
  ))
  else $error("sfx_cfg_chk: bad error event from the outbound tracker");

  a_err_it :
  assert property (@(posedge clk) disable iff (!rst_n) well_formed(
      err_it.valid, err_it.code, err_it.source, SRC_IN_TRACKER
  ))
  else $error("sfx_cfg_chk: bad error event from the inbound tracker");

  a_err_xs :
  assert property (@(posedge clk) disable iff (!rst_n) well_formed(
      err_xs.valid, err_xs.code, err_xs.source, SRC_EXPORT
  ))
  else $error("sfx_cfg_chk: bad error event from the export snoop engine");

  a_err_filter :
  assert property (@(posedge clk) disable iff (!rst_n) well_formed(
      err_filter.valid, err_filter.code, err_filter.source, SRC_FILTER
  ))
  else $error("sfx_cfg_chk: bad error event from the filter");

  for (genvar l = 0; l < LINKS; l++) begin : g_link
    a_err_link :
    assert property (@(posedge clk) disable iff (!rst_n) well_formed(
        err_link[l].valid, err_link[l].code, err_link[l].source, err_source_e'(SRC_LINK0 + 4'(l))
    ))
    else $error("sfx_cfg_chk: bad error event from link %0d", l);
  end

endmodule
