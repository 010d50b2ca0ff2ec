// Between the export snoop contexts and their link port.
interface sfx_export_link_side_if;
  import sfx_pkg::*;
  import sfx_export_pkg::*;

  // CONTEXTS TO PORT
  ctx_sel_t                 snoop_sel;
  logic                     evict_snoop_valid;
  link_msg_t                evict_snoop;

  // PORT TO CONTEXTS
  logic                     evict_snoop_ready;
  logic                     snoop_valid;  // a context snoop taken into the output register
  logic      [   CTX_W-1:0] snoop_index;
  logic      [SOCKET_W-1:0] snoop_remote;
  logic                     rsp_valid;  // holder response for a context
  logic      [   CTX_W-1:0] rsp_index;
  logic                     dat_valid;  // holder data for a foreign snoop
  logic      [   CTX_W-1:0] dat_index;
  logic                     self_data_valid;  // inbound buffer data for a self-snoop
  logic      [   CTX_W-1:0] self_data_index;

  modport contexts(
      output snoop_sel,
      output evict_snoop_valid,
      output evict_snoop,
      input evict_snoop_ready,
      input snoop_valid,
      input snoop_index,
      input snoop_remote,
      input rsp_valid,
      input rsp_index,
      input dat_valid,
      input dat_index,
      input self_data_valid,
      input self_data_index
  );

  modport port(
      input snoop_sel,
      input evict_snoop_valid,
      input evict_snoop,
      output evict_snoop_ready,
      output snoop_valid,
      output snoop_index,
      output snoop_remote,
      output rsp_valid,
      output rsp_index,
      output dat_valid,
      output dat_index,
      output self_data_valid,
      output self_data_index
  );

endinterface
