// Configuration fields that the units read, and the events that they report.
interface sfx_cfg_if (
    input logic clk,
    input logic rst_n
);
  import sfx_pkg::*;

  // FIELDS
  socket_t socket_id;
  addr_range_t addr_map[ADDR_RANGES];
  logic [15:0] rotate_quantum;  // allocation cycles between priority rotations
  logic [7:0] replay_limit;  // replays of one flit before a fatal link error
  logic [7:0] bi_pack_timeout;  // cycles a back-invalidation header may wait
  logic [7:0] filter_wake_delay;  // cycles from retention exit to the first write
  logic [15:0] standby_idle;  // idle cycles before standby entry
  logic [15:0] sleep_idle;  // idle cycles before sleep entry
  logic pm_enable;
  logic [GROUPS-1:0] group_force_on;

  // STATUS
  logic isolated;  // came out of a bridge-only reset, cleared only by a platform reset

  modport cfg(
      output socket_id, output addr_map, output rotate_quantum, output replay_limit,
      output bi_pack_timeout, output filter_wake_delay, output standby_idle, output sleep_idle,
      output pm_enable, output group_force_on, output isolated
  );

  modport user(
      input socket_id, input addr_map, input rotate_quantum, input replay_limit,
      input bi_pack_timeout, input filter_wake_delay, input standby_idle, input sleep_idle,
      input pm_enable, input group_force_on, input isolated
  );

endinterface
