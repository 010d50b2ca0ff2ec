// Line-address CAM of the outbound entries with an allocation and a snoop port.
module sfx_out_cam
  import sfx_pkg::*;
  import sfx_out_pkg::*;
#(
    parameter int ENTRIES = OUT_ENTRIES
) (
    input  line_addr_t               addr       [ENTRIES],
    input  logic       [ENTRIES-1:0] alloc_mask,
    input  line_addr_t               alloc_addr,
    output logic                     alloc_hit,
    output out_index_t               alloc_index,
    input  logic       [ENTRIES-1:0] snoop_mask,
    input  line_addr_t               snoop_addr,
    output logic       [ENTRIES-1:0] snoop_match,
    output logic                     snoop_hit,
    output out_index_t               snoop_index
);

  logic [ENTRIES-1:0] alloc_match;

  // COMPARE
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      alloc_match[e] = alloc_mask[e] && (addr[e] == alloc_addr);
      snoop_match[e] = snoop_mask[e] && (addr[e] == snoop_addr);
    end
  end

  // HIT REDUCTION
  // At most one entry matches under each mask, so the index is an OR over the
  // matching entry numbers rather than a priority encoder.
  always_comb begin
    alloc_index = '0;
    snoop_index = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (alloc_match[e]) alloc_index = alloc_index | OUT_INDEX_W'(e);
      if (snoop_match[e]) snoop_index = snoop_index | OUT_INDEX_W'(e);
    end
  end

  assign alloc_hit = |alloc_match;
  assign snoop_hit = |snoop_match;

endmodule
