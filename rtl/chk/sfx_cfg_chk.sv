// Checker for sfx_cfg: APB answers, reset behaviour, isolation flop, link strobes and error events.
module sfx_cfg_chk
  import sfx_pkg::*;
#(
    parameter int LINKS         = 1,
    parameter int FP_EVENTS     = 2,
    parameter int OT_EVENTS     = 1,
    parameter int IT_EVENTS     = 1,
    parameter int XS_EVENTS     = 1,
    parameter int FILTER_EVENTS = 1,
    parameter int LINK_EVENTS   = 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   apb_psel,
    input logic                   apb_penable,
    input logic                   apb_pready,
    input logic                   apb_pslverr,
    input logic                   irq,
    input logic                   isolated,
    input logic       [LINKS-1:0] link_up,
    input logic       [LINKS-1:0] link_fatal,
    input pm_state_e              link_pm        [            LINKS],
    input logic       [LINKS-1:0] link_slot,
    input logic       [LINKS-1:0] link_data_first,
    input logic       [LINKS-1:0] link_replayed,
    input err_event_t             err_fp         [        FP_EVENTS],
    input err_event_t             err_ot         [        OT_EVENTS],
    input err_event_t             err_it         [        IT_EVENTS],
    input err_event_t             err_xs         [        XS_EVENTS],
    input err_event_t             err_filter     [    FILTER_EVENTS],
    input err_event_t             err_link       [LINKS*LINK_EVENTS]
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

  // Every access has one wait state, the first cycle after reset included.
  a_one_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n)
                   apb_psel && apb_penable && !apb_pready |=> apb_pready)
  else $error("sfx_cfg_chk: access not answered after one wait state");

  a_first_cycle_wait :
  assert property (@(posedge clk) rst_n && !$past(rst_n) |-> !apb_pready)
  else $error("sfx_cfg_chk: PREADY in the first cycle after reset");

  // INTERRUPT
  a_no_irq_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !irq)
  else $error("sfx_cfg_chk: irq during reset");

  a_no_irq_first_cycle :
  assert property (@(posedge clk) rst_n && !$past(rst_n) |-> !irq)
  else $error("sfx_cfg_chk: irq in the first cycle after reset");

  // ISOLATION
  a_isolated_stable :
  assert property (@(posedge clk) rst_n && $past(rst_n) |-> $stable(isolated))
  else $error("sfx_cfg_chk: isolation changed outside reset");

  a_isolated_irq :
  assert property (@(posedge clk) rst_n && !$past(rst_n) && isolated |=> irq || !rst_n)
  else $error("sfx_cfg_chk: no interrupt in the second cycle after a bridge-only reset");

  // LINK COUNTER STROBES
  // The link's flops take their reset at the first edge, so the reset check
  // starts at the second reset cycle.
  a_strobes_quiet_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |->
                   (link_slot | link_data_first | link_replayed) == '0)
  else $error("sfx_cfg_chk: link counter strobe during reset");

  a_strobes_quiet_first_cycle :
  assert property (@(posedge clk) rst_n && !$past(
      rst_n
  ) |-> (link_slot | link_data_first | link_replayed) == '0)
  else $error("sfx_cfg_chk: link counter strobe in the first cycle after reset");

  for (genvar l = 0; l < LINKS; l++) begin : g_strobe
    // A slot counts only on a link that was up, not fatal and not isolated
    // when its flit was chosen, and only while the link is active.
    a_slot_usable :
    assert property (@(posedge clk) disable iff (!rst_n) link_slot[l] |-> $past(
        link_up[l] && !link_fatal[l] && !isolated
    ))
    else $error("sfx_cfg_chk: slot counted on link %0d while it was not usable", l);

    a_slot_active :
    assert property (@(posedge clk) disable iff (!rst_n) link_slot[l] |-> link_pm[l] == PM_ACTIVE)
    else $error("sfx_cfg_chk: slot counted on link %0d outside PM_ACTIVE", l);

    a_flit_in_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
                     link_data_first[l] || link_replayed[l] |-> link_slot[l])
    else $error("sfx_cfg_chk: flit counted on link %0d outside a slot", l);

    a_first_or_replayed :
    assert property (@(posedge clk) disable iff (!rst_n) !(link_data_first[l] && link_replayed[l]))
    else $error("sfx_cfg_chk: flit on link %0d counted as first and as replayed", l);
  end

  // ERROR EVENTS
  function automatic logic well_formed(err_event_t event_in, err_source_e expected);
    return !event_in.valid || (event_in.code >= ERR_UNMAPPED &&
        event_in.code <= ERR_REMOTE_ERROR && event_in.source == expected);
  endfunction

  for (genvar e = 0; e < FP_EVENTS; e++) begin : g_fp
    a_err_fp :
    assert property (@(posedge clk) disable iff (!rst_n) well_formed(err_fp[e], SRC_FABRIC_PORT))
    else $error("sfx_cfg_chk: bad error event %0d from the fabric port", e);
  end

  for (genvar e = 0; e < OT_EVENTS; e++) begin : g_ot
    a_err_ot :
    assert property (@(posedge clk) disable iff (!rst_n) well_formed(err_ot[e], SRC_OUT_TRACKER))
    else $error("sfx_cfg_chk: bad error event %0d from the outbound tracker", e);
  end

  for (genvar e = 0; e < IT_EVENTS; e++) begin : g_it
    a_err_it :
    assert property (@(posedge clk) disable iff (!rst_n) well_formed(err_it[e], SRC_IN_TRACKER))
    else $error("sfx_cfg_chk: bad error event %0d from the inbound tracker", e);
  end

  for (genvar e = 0; e < XS_EVENTS; e++) begin : g_xs
    a_err_xs :
    assert property (@(posedge clk) disable iff (!rst_n) well_formed(err_xs[e], SRC_EXPORT))
    else $error("sfx_cfg_chk: bad error event %0d from the export snoop engine", e);
  end

  for (genvar e = 0; e < FILTER_EVENTS; e++) begin : g_filter
    a_err_filter :
    assert property (@(posedge clk) disable iff (!rst_n) well_formed(err_filter[e], SRC_FILTER))
    else $error("sfx_cfg_chk: bad error event %0d from the filter", e);
  end

  for (genvar e = 0; e < LINKS * LINK_EVENTS; e++) begin : g_link
    a_err_link :
    assert property (@(posedge clk) disable iff (!rst_n) well_formed(
        err_link[e], err_source_e'(SRC_LINK0 + 4'(e / LINK_EVENTS))
    ))
    else $error("sfx_cfg_chk: bad error event %0d from link %0d", e, e / LINK_EVENTS);
  end

endmodule
