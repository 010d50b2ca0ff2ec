// Sharer filter response stage for both clients, which pick theirs by pin.
module sfx_filter_response
  import sfx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // SELECT STAGE
    input logic                             s2_valid,
    input logic                             s2_answer,       // a client access that was not dropped
    input logic          [       PIN_W-1:0] s2_pin,
    input logic          [FILTER_TAG_W-1:0] reserved_tag,    // the looked-up line's
    input filter_entry_t                    chosen_entry,
    input line_addr_t                       victim_line,     // line held by the chosen way
    input logic                             sel_hit,
    input logic                             sel_reserved,
    input logic                             sel_all_pinned,
    input logic                             sel_evicting,
    input logic          [FILTER_WAY_W-1:0] sel_way,
    input logic                             sel_victim_live,

    // RESPONSE, THE SAME TO BOTH CLIENTS
    output logic rsp_valid,
    output logic [PIN_W-1:0] rsp_pin,
    output logic rsp_hit,
    output logic rsp_reserved,
    output logic rsp_all_pinned,
    output logic rsp_evicting,
    output logic [FILTER_WAY_W-1:0] rsp_way,
    output filter_entry_t rsp_entry,
    output logic rsp_victim_valid,
    output line_addr_t rsp_victim_addr,
    output filter_entry_t rsp_victim_entry
);

  logic                             rsp_valid_q;
  logic          [       PIN_W-1:0] rsp_pin_q;
  logic                             rsp_hit_q;
  logic                             rsp_reserved_q;
  logic                             rsp_all_pinned_q;
  logic                             rsp_evicting_q;
  logic          [FILTER_WAY_W-1:0] rsp_way_q;
  filter_entry_t                    rsp_entry_q;
  logic                             rsp_victim_valid_q;
  line_addr_t                       rsp_victim_addr_q;
  filter_entry_t                    rsp_victim_entry_q;
  filter_entry_t                    reserved_entry;

  always_comb begin
    reserved_entry     = '0;
    reserved_entry.tag = reserved_tag;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= s2_answer;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      rsp_pin_q          <= s2_pin;
      rsp_hit_q          <= sel_hit;
      rsp_reserved_q     <= sel_reserved;
      rsp_all_pinned_q   <= sel_all_pinned;
      rsp_evicting_q     <= sel_evicting;
      rsp_way_q          <= sel_way;
      rsp_entry_q        <= sel_hit ? chosen_entry : (sel_reserved ? reserved_entry : '0);
      rsp_victim_valid_q <= sel_victim_live;
      rsp_victim_addr_q  <= sel_victim_live ? victim_line : '0;
      rsp_victim_entry_q <= sel_victim_live ? chosen_entry : '0;
    end
  end

  assign rsp_valid = rsp_valid_q;
  assign rsp_pin = rsp_pin_q;
  assign rsp_hit = rsp_hit_q;
  assign rsp_reserved = rsp_reserved_q;
  assign rsp_all_pinned = rsp_all_pinned_q;
  assign rsp_evicting = rsp_evicting_q;
  assign rsp_way = rsp_way_q;
  assign rsp_entry = rsp_entry_q;
  assign rsp_victim_valid = rsp_victim_valid_q;
  assign rsp_victim_addr = rsp_victim_addr_q;
  assign rsp_victim_entry = rsp_victim_entry_q;

endmodule
