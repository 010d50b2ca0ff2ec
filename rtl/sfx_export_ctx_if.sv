// Context array of the export snoop engine as its ports see it.
interface sfx_export_ctx_if #(
    parameter int CONTEXTS = sfx_pkg::IN_ENTRIES + sfx_pkg::XSNP_ENTRIES
);
  import sfx_export_pkg::*;

  ctx_t ctx[CONTEXTS];

  modport owner(output ctx);
  modport reader(input ctx);

endinterface
