// Between the export snoop contexts and their answer port.
interface sfx_export_answer_side_if #(
    parameter int EVICTION_ENTRIES = sfx_pkg::EVICT_ENTRIES,
    parameter int LINE_INDEX_W = $clog2(EVICTION_ENTRIES) + 1
);
  import sfx_pkg::*;
  import sfx_export_pkg::*;

  localparam int EVICT_INDEX_W = $clog2(EVICTION_ENTRIES);

  // CONTEXTS TO PORT
  ctx_sel_t answer_pick;  // offered from the next cycle
  ctx_sel_t data_sel;
  ctx_sel_t report_pick;  // offered from the next cycle
  ctx_sel_t evict_sel;
  logic evict_job_valid;
  logic [EVICT_INDEX_W-1:0] evict_job_index;
  fab_dat_t evict_job_header;
  logic [EVICTION_ENTRIES-1:0] evict_active;
  logic [EVICTION_ENTRIES-1:0] evict_lendable;
  line_addr_t evict_addr[EVICTION_ENTRIES];
  logic job_ready;
  logic done_valid;
  logic [CTX_W:0] done_owner;  // {eviction, index}

  // PORT TO CONTEXTS
  ctx_sel_t answer_sel;  // offered this cycle
  ctx_sel_t report_sel;  // offered this cycle
  logic evict_take;  // the waiting snoop borrows the eviction's data
  logic evict_job_ready;
  logic lend_done_valid;
  logic [EVICT_INDEX_W-1:0] lend_done_index;
  logic job_valid;
  logic [LINE_INDEX_W-1:0] job_line;
  logic [CTX_W:0] job_owner;
  fab_dat_t job_header;

  modport contexts(
      output answer_pick,
      output data_sel,
      output report_pick,
      output evict_sel,
      output evict_job_valid,
      output evict_job_index,
      output evict_job_header,
      output evict_active,
      output evict_lendable,
      output evict_addr,
      output job_ready,
      output done_valid,
      output done_owner,
      input answer_sel,
      input report_sel,
      input evict_take,
      input evict_job_ready,
      input lend_done_valid,
      input lend_done_index,
      input job_valid,
      input job_line,
      input job_owner,
      input job_header
  );

  modport port(
      input answer_pick,
      input data_sel,
      input report_pick,
      input evict_sel,
      input evict_job_valid,
      input evict_job_index,
      input evict_job_header,
      input evict_active,
      input evict_lendable,
      input evict_addr,
      input job_ready,
      input done_valid,
      input done_owner,
      output answer_sel,
      output report_sel,
      output evict_take,
      output evict_job_ready,
      output lend_done_valid,
      output lend_done_index,
      output job_valid,
      output job_line,
      output job_owner,
      output job_header
  );

endinterface
