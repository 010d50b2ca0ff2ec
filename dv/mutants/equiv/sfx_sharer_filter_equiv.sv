// Sharer filter with its interfaces opened into plain ports, for the equivalence checks.
module sfx_sharer_filter_equiv
  import sfx_pkg::*;
#(
    parameter int SETS = 2
) (
    input logic clk,
    input logic rst_n,

    input logic [7:0] filter_wake_delay,

    // CLIENTS, 0 IS XS AND 1 IS IT
    input  logic                    req_valid       [2],
    input  filter_op_e              req_op          [2],
    input  line_addr_t              req_addr        [2],
    input  logic [FILTER_WAY_W-1:0] req_way         [2],
    input  filter_entry_t           req_entry       [2],
    input  logic [       PIN_W-1:0] req_pin         [2],
    output logic                    req_ready       [2],
    input  logic                    move_valid      [2],
    input  line_addr_t              move_addr       [2],
    input  logic [       PIN_W-1:0] move_pin        [2],
    input  logic [       PIN_W-1:0] move_pin_to     [2],
    output logic                    move_ready      [2],
    output logic                    rsp_valid       [2],
    output logic [       PIN_W-1:0] rsp_pin         [2],
    output logic                    rsp_hit         [2],
    output logic                    rsp_reserved    [2],
    output logic                    rsp_all_pinned  [2],
    output logic                    rsp_evicting    [2],
    output logic [FILTER_WAY_W-1:0] rsp_way         [2],
    output filter_entry_t           rsp_entry       [2],
    output logic                    rsp_victim_valid[2],
    output line_addr_t              rsp_victim_addr [2],
    output filter_entry_t           rsp_victim_entry[2],

    output logic                   ready,
    output logic [FILTER_WAYS-1:0] way_empty,
    output logic [FILTER_WAYS-1:0] way_retain,
    output err_event_t             err       [3]
);

  sfx_cfg_if cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );

  sfx_filter_if client[2] (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // The filter reads no other configuration field.
  assign cfg.filter_wake_delay = filter_wake_delay;

  for (genvar c = 0; c < 2; c++) begin : g_client
    assign client[c].req_valid   = req_valid[c];
    assign client[c].req_op      = req_op[c];
    assign client[c].req_addr    = req_addr[c];
    assign client[c].req_way     = req_way[c];
    assign client[c].req_entry   = req_entry[c];
    assign client[c].req_pin     = req_pin[c];
    assign client[c].move_valid  = move_valid[c];
    assign client[c].move_addr   = move_addr[c];
    assign client[c].move_pin    = move_pin[c];
    assign client[c].move_pin_to = move_pin_to[c];

    assign req_ready[c]        = client[c].req_ready;
    assign move_ready[c]       = client[c].move_ready;
    assign rsp_valid[c]        = client[c].rsp_valid;
    assign rsp_pin[c]          = client[c].rsp_pin;
    assign rsp_hit[c]          = client[c].rsp_hit;
    assign rsp_reserved[c]     = client[c].rsp_reserved;
    assign rsp_all_pinned[c]   = client[c].rsp_all_pinned;
    assign rsp_evicting[c]     = client[c].rsp_evicting;
    assign rsp_way[c]          = client[c].rsp_way;
    assign rsp_entry[c]        = client[c].rsp_entry;
    assign rsp_victim_valid[c] = client[c].rsp_victim_valid;
    assign rsp_victim_addr[c]  = client[c].rsp_victim_addr;
    assign rsp_victim_entry[c] = client[c].rsp_victim_entry;
  end

  sfx_sharer_filter #(
      .SETS(SETS)
  ) u_filter (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg.user),
      .xs        (client[0].server),
      .it        (client[1].server),
      .ready     (ready),
      .way_empty (way_empty),
      .way_retain(way_retain),
      .err       (err)
  );

endmodule
