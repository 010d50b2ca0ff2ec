// Pin slots of the sharer filter and the pinned ways of one probed set.
module sfx_filter_pin_table
  import sfx_pkg::*;
#(
    parameter  int READ_PORTS = 4,
    parameter  int SETS       = FILTER_SETS,
    localparam int SET_W      = $clog2(SETS),
    localparam int LINE_TAG_W = LINE_W - SET_W
) (
    input logic clk,
    input logic rst_n,

    // SET PROBE
    input  logic [      SET_W-1:0] probe_set,
    output logic [FILTER_WAYS-1:0] probe_pinned,
    output logic [FILTER_WAYS-1:0] probe_stale,   // reserved over a valid line not yet replaced

    // SLOT VALID READS
    input  logic [PIN_W-1:0] read_pin  [READ_PORTS],
    output logic             read_valid[READ_PORTS],

    // SLOT READ OF A CHECKED WRITE
    input  logic [       PIN_W-1:0] check_pin,
    output logic [       SET_W-1:0] check_set,
    output logic [FILTER_WAY_W-1:0] check_way,
    output logic [  LINE_TAG_W-1:0] check_tag,
    output logic                    check_occupied,

    // PIN FROM A LOOKUP OR CHECK
    input logic                    commit_valid,
    input logic [       PIN_W-1:0] commit_pin,
    input logic [       SET_W-1:0] commit_set,
    input logic [FILTER_WAY_W-1:0] commit_way,
    input logic [  LINE_TAG_W-1:0] commit_tag,
    input logic                    commit_occupied,  // way held a valid entry
    input logic                    commit_stale,

    // RELEASE BY A WRITE
    input logic             release_valid,
    input logic [PIN_W-1:0] release_pin,

    // ENTRY WRITTEN, SEEN BY OTHER PINS OF THE SAME WAY
    input logic                    update_valid,
    input logic [       SET_W-1:0] update_set,
    input logic [FILTER_WAY_W-1:0] update_way,
    input logic                    update_occupied,  // entry written valid

    // MOVE, OR DROP WHEN move_drop IS SET
    input  logic             move_valid,
    input  logic             move_drop,
    input  logic [PIN_W-1:0] move_from,
    input  logic [PIN_W-1:0] move_to,
    output logic             move_from_stale,

    output logic [FILTER_WAYS-1:0] way_pinned  // in any set
);

  // ---------------------------------------------------------------------------
  // SLOTS
  // ---------------------------------------------------------------------------
  logic [PIN_SLOTS-1:0] slot_valid;
  logic [SET_W-1:0] slot_set[PIN_SLOTS];
  logic [FILTER_WAY_W-1:0] slot_way[PIN_SLOTS];
  logic [LINE_TAG_W-1:0] slot_tag[PIN_SLOTS];
  logic [PIN_SLOTS-1:0] slot_occupied;  // way held a valid entry when pinned
  logic [PIN_SLOTS-1:0] slot_stale;  // reserved over a valid line, RAM tag is that line's

  // ---------------------------------------------------------------------------
  // EVENT DECODE
  // ---------------------------------------------------------------------------
  // Each event names one slot, so it is decoded once and every slot reads
  // its own bit. The reads select with the same one-hot vectors.
  function automatic logic [PIN_SLOTS-1:0] decode(logic valid, logic [PIN_W-1:0] pin);
    return PIN_SLOTS'(valid) << pin;
  endfunction

  logic [PIN_SLOTS-1:0] commit_hit;
  logic [PIN_SLOTS-1:0] release_hit;
  logic [PIN_SLOTS-1:0] from_hit;
  logic [PIN_SLOTS-1:0] to_hit;
  logic [PIN_SLOTS-1:0] from_select;
  logic [PIN_SLOTS-1:0] check_select;

  assign commit_hit   = decode(commit_valid, commit_pin);
  assign release_hit  = decode(release_valid, release_pin);
  assign from_select  = decode(1'b1, move_from);
  assign from_hit     = move_valid ? from_select : '0;
  assign to_hit       = decode(move_valid && !move_drop, move_to);
  assign check_select = decode(1'b1, check_pin);

  // ---------------------------------------------------------------------------
  // MOVE SOURCE
  // ---------------------------------------------------------------------------
  logic [SET_W-1:0] from_set;
  logic [FILTER_WAY_W-1:0] from_way;
  logic [LINE_TAG_W-1:0] from_tag;
  logic from_occupied;

  always_comb begin
    from_set = '0;
    from_way = '0;
    from_tag = '0;
    for (int s = 0; s < PIN_SLOTS; s++) begin
      from_set = from_set | (from_select[s] ? slot_set[s] : '0);
      from_way = from_way | (from_select[s] ? slot_way[s] : '0);
      from_tag = from_tag | (from_select[s] ? slot_tag[s] : '0);
    end
  end

  // Two pins can hold one valid entry, so a write through one of them must
  // reach the other, or its later write would count the entry twice.
  logic [PIN_SLOTS-1:0] update_hit;

  always_comb begin
    for (int s = 0; s < PIN_SLOTS; s++) begin
      update_hit[s] = update_valid && slot_valid[s] && slot_set[s] == update_set &&
          slot_way[s] == update_way;
    end
  end

  logic commit_updated;

  assign commit_updated = update_valid && commit_set == update_set && commit_way == update_way;

  assign from_occupied   = |(from_select & update_hit) ? update_occupied :
      |(from_select & slot_occupied);
  assign move_from_stale = |(from_select & slot_stale);

  // ---------------------------------------------------------------------------
  // SLOT UPDATE
  // ---------------------------------------------------------------------------
  // A commit and a move into the same slot cannot meet: the top drops a
  // lookup whose slot is busy and a move whose destination is busy.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
    end else begin
      slot_valid <= (slot_valid & ~release_hit & ~from_hit) | to_hit | commit_hit;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < PIN_SLOTS; s++) begin
      if (to_hit[s]) begin
        slot_set[s]      <= from_set;
        slot_way[s]      <= from_way;
        slot_tag[s]      <= from_tag;
        slot_occupied[s] <= from_occupied;
        slot_stale[s]    <= move_from_stale;
      end
      if (commit_hit[s]) begin
        slot_set[s]      <= commit_set;
        slot_way[s]      <= commit_way;
        slot_tag[s]      <= commit_tag;
        slot_occupied[s] <= commit_updated ? update_occupied : commit_occupied;
        slot_stale[s]    <= commit_stale;
      end
      if (update_hit[s] && !to_hit[s] && !commit_hit[s]) begin
        slot_occupied[s] <= update_occupied;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SET PROBE
  // ---------------------------------------------------------------------------
  // Only the set is compared. A stale slot marks the way whose RAM tag still
  // belongs to the displaced line, which is the only line that can match there.
  logic [FILTER_WAYS-1:0] slot_way_hot[PIN_SLOTS];

  always_comb begin
    for (int s = 0; s < PIN_SLOTS; s++) begin
      slot_way_hot[s] = slot_valid[s] ? (FILTER_WAYS'(1) << slot_way[s]) : '0;
    end
  end

  always_comb begin
    probe_pinned = '0;
    probe_stale  = '0;
    way_pinned   = '0;
    for (int s = 0; s < PIN_SLOTS; s++) begin
      way_pinned = way_pinned | slot_way_hot[s];
      if (slot_set[s] == probe_set) begin
        probe_pinned = probe_pinned | slot_way_hot[s];
        probe_stale  = probe_stale | (slot_stale[s] ? slot_way_hot[s] : '0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // READS
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int p = 0; p < READ_PORTS; p++) begin
      read_valid[p] = |(decode(1'b1, read_pin[p]) & slot_valid);
    end
  end

  always_comb begin
    check_set = '0;
    check_way = '0;
    check_tag = '0;
    for (int s = 0; s < PIN_SLOTS; s++) begin
      check_set = check_set | (check_select[s] ? slot_set[s] : '0);
      check_way = check_way | (check_select[s] ? slot_way[s] : '0);
      check_tag = check_tag | (check_select[s] ? slot_tag[s] : '0);
    end
  end

  assign check_occupied = |(check_select & slot_occupied);

endmodule
