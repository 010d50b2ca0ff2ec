// Sharer filter response stage, driven to both clients, which pick theirs by pin.
module sfx_filter_response
  import sfx_pkg::*;
#(
    parameter int SETS = FILTER_SETS,
    localparam int SET_W = $clog2(SETS),
    localparam int LINE_TAG_W = LINE_W - SET_W
) (
    input logic clk,
    input logic rst_n,

    // SELECT STAGE
    input logic                             s2_valid,
    input logic                             s2_answer,       // a client access that was not dropped
    input logic          [       PIN_W-1:0] s2_pin,
    input logic          [       SET_W-1:0] s2_set,
    input logic          [  LINE_TAG_W-1:0] s2_tag,
    input filter_entry_t                    chosen_entry,
    input logic          [  LINE_TAG_W-1:0] chosen_tag,      // with the set, the victim's line
    input logic                             sel_hit,
    input logic                             sel_reserved,
    input logic                             sel_all_pinned,
    input logic                             sel_evicting,
    input logic          [FILTER_WAY_W-1:0] sel_way,
    input logic                             sel_victim_live,

    sfx_filter_if.server xs,
    sfx_filter_if.server it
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
    reserved_entry.tag = s2_tag[LINE_TAG_W-1-:FILTER_TAG_W];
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
      rsp_victim_addr_q  <= sel_victim_live ? {chosen_tag, s2_set} : '0;
      rsp_victim_entry_q <= sel_victim_live ? chosen_entry : '0;
    end
  end

  always_comb begin
    xs.rsp_valid        = rsp_valid_q;
    xs.rsp_pin          = rsp_pin_q;
    xs.rsp_hit          = rsp_hit_q;
    xs.rsp_reserved     = rsp_reserved_q;
    xs.rsp_all_pinned   = rsp_all_pinned_q;
    xs.rsp_evicting     = rsp_evicting_q;
    xs.rsp_way          = rsp_way_q;
    xs.rsp_entry        = rsp_entry_q;
    xs.rsp_victim_valid = rsp_victim_valid_q;
    xs.rsp_victim_addr  = rsp_victim_addr_q;
    xs.rsp_victim_entry = rsp_victim_entry_q;
    it.rsp_valid        = rsp_valid_q;
    it.rsp_pin          = rsp_pin_q;
    it.rsp_hit          = rsp_hit_q;
    it.rsp_reserved     = rsp_reserved_q;
    it.rsp_all_pinned   = rsp_all_pinned_q;
    it.rsp_evicting     = rsp_evicting_q;
    it.rsp_way          = rsp_way_q;
    it.rsp_entry        = rsp_entry_q;
    it.rsp_victim_valid = rsp_victim_valid_q;
    it.rsp_victim_addr  = rsp_victim_addr_q;
    it.rsp_victim_entry = rsp_victim_entry_q;
  end

endmodule
