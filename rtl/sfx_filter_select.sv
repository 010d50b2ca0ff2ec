// Hit and victim way selection of the sharer filter.
module sfx_filter_select
  import sfx_pkg::*;
(
    input logic                   reserve_allowed,  // FOP_LOOKUP
    input logic [FILTER_WAYS-1:0] match,            // RAM tag equal to the looked-up tag
    input logic [FILTER_WAYS-1:0] live,             // valid entry in an awake way
    input logic [FILTER_WAYS-1:0] nru,
    input logic [FILTER_WAYS-1:0] pinned,
    input logic [FILTER_WAYS-1:0] stale,

    output logic                    hit,
    output logic                    evicting,
    output logic                    reserved,
    output logic                    all_pinned,
    output logic [FILTER_WAY_W-1:0] way,
    output logic                    victim_live,
    output logic                    age_request,  // victim taken without a clear nru bit
    output logic [ FILTER_WAYS-1:0] age_mask      // unpinned valid ways
);

  function automatic logic [FILTER_WAY_W-1:0] lowest_way(input logic [FILTER_WAYS-1:0] mask);
    lowest_way = '0;
    for (int w = FILTER_WAYS - 1; w >= 0; w--) begin
      if (mask[w]) begin
        lowest_way = FILTER_WAY_W'(w);
      end
    end
  endfunction

  // HIT
  logic [FILTER_WAYS-1:0] hit_ways;
  logic [FILTER_WAYS-1:0] stale_ways;

  assign hit_ways   = match & live & ~stale;
  assign stale_ways = match & live & stale;
  assign hit        = |hit_ways;
  assign evicting   = |stale_ways;

  // VICTIM CLASSES
  logic [FILTER_WAYS-1:0] free_invalid;
  logic [FILTER_WAYS-1:0] free_clear;
  logic [FILTER_WAYS-1:0] free_any;

  assign free_any     = ~pinned;
  assign free_invalid = free_any & ~live;
  assign free_clear   = free_any & live & ~nru;
  assign age_mask     = free_any & live;

  logic [FILTER_WAY_W-1:0] victim_way;

  always_comb begin
    if (|free_invalid) begin
      victim_way = lowest_way(free_invalid);
    end else if (|free_clear) begin
      victim_way = lowest_way(free_clear);
    end else begin
      victim_way = lowest_way(free_any);
    end
  end

  // RESULT
  assign reserved    = reserve_allowed && !hit && (|free_any);
  assign all_pinned  = reserve_allowed && !hit && !(|free_any);
  assign way         = hit ? lowest_way(hit_ways) : (reserved ? victim_way : '0);
  assign victim_live = reserved && live[victim_way];
  assign age_request = reserved && !(|free_invalid) && !(|free_clear);

endmodule
