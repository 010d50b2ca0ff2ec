// Pin slots of the sharer filter and the pinned ways of one probed set.
module sfx_filter_pin_table
  import sfx_pkg::*;
#(
    parameter int READ_PORTS = 5
) (
    input logic clk,
    input logic rst_n,

    // SET PROBE
    input  logic [FILTER_SET_W-1:0] probe_set,
    output logic [ FILTER_WAYS-1:0] probe_pinned,
    output logic [ FILTER_WAYS-1:0] probe_stale,   // reserved over a valid line not yet replaced

    // SLOT READ PORTS
    input  logic [       PIN_W-1:0] read_pin     [READ_PORTS],
    output logic                    read_valid   [READ_PORTS],
    output logic [FILTER_SET_W-1:0] read_set     [READ_PORTS],
    output logic [FILTER_WAY_W-1:0] read_way     [READ_PORTS],
    output logic [FILTER_TAG_W-1:0] read_tag     [READ_PORTS],
    output logic                    read_occupied[READ_PORTS],
    output logic                    read_stale   [READ_PORTS],

    // PIN FROM A LOOKUP OR CHECK
    input logic                    commit_valid,
    input logic [       PIN_W-1:0] commit_pin,
    input logic [FILTER_SET_W-1:0] commit_set,
    input logic [FILTER_WAY_W-1:0] commit_way,
    input logic [FILTER_TAG_W-1:0] commit_tag,
    input logic                    commit_occupied,  // way held a valid entry
    input logic                    commit_stale,

    // RELEASE BY A WRITE
    input logic             release_valid,
    input logic [PIN_W-1:0] release_pin,

    // MOVE, OR DROP WHEN move_drop IS SET
    input logic             move_valid,
    input logic             move_drop,
    input logic [PIN_W-1:0] move_from,
    input logic [PIN_W-1:0] move_to,

    output logic [FILTER_WAYS-1:0] way_pinned  // in any set
);

  // ---------------------------------------------------------------------------
  // SLOTS
  // ---------------------------------------------------------------------------
  logic [PIN_SLOTS-1:0] slot_valid;
  logic [FILTER_SET_W-1:0] slot_set[PIN_SLOTS];
  logic [FILTER_WAY_W-1:0] slot_way[PIN_SLOTS];
  logic [FILTER_TAG_W-1:0] slot_tag[PIN_SLOTS];
  logic [PIN_SLOTS-1:0] slot_occupied;  // way held a valid entry when pinned
  logic [PIN_SLOTS-1:0] slot_stale;  // reserved over a valid line, RAM tag is that line's

  // ---------------------------------------------------------------------------
  // MOVE SOURCE
  // ---------------------------------------------------------------------------
  logic [FILTER_SET_W-1:0] from_set;
  logic [FILTER_WAY_W-1:0] from_way;
  logic [FILTER_TAG_W-1:0] from_tag;
  logic from_occupied;
  logic from_stale;

  always_comb begin
    from_set      = '0;
    from_way      = '0;
    from_tag      = '0;
    from_occupied = 1'b0;
    from_stale    = 1'b0;
    for (int s = 0; s < PIN_SLOTS; s++) begin
      if (move_from == PIN_W'(s)) begin
        from_set      = slot_set[s];
        from_way      = slot_way[s];
        from_tag      = slot_tag[s];
        from_occupied = slot_occupied[s];
        from_stale    = slot_stale[s];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SLOT UPDATE
  // ---------------------------------------------------------------------------
  // A commit and a move into the same slot cannot meet: the top drops a
  // lookup whose slot is busy and a move whose destination is busy.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
    end else begin
      for (int s = 0; s < PIN_SLOTS; s++) begin
        if ((release_valid && release_pin == PIN_W'(s)) || (move_valid && move_from == PIN_W'(s))) begin
          slot_valid[s] <= 1'b0;
        end
        if (move_valid && !move_drop && move_to == PIN_W'(s)) begin
          slot_valid[s] <= 1'b1;
        end
        if (commit_valid && commit_pin == PIN_W'(s)) begin
          slot_valid[s] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < PIN_SLOTS; s++) begin
      if (move_valid && !move_drop && move_to == PIN_W'(s)) begin
        slot_set[s]      <= from_set;
        slot_way[s]      <= from_way;
        slot_tag[s]      <= from_tag;
        slot_occupied[s] <= from_occupied;
        slot_stale[s]    <= from_stale;
      end
      if (commit_valid && commit_pin == PIN_W'(s)) begin
        slot_set[s]      <= commit_set;
        slot_way[s]      <= commit_way;
        slot_tag[s]      <= commit_tag;
        slot_occupied[s] <= commit_occupied;
        slot_stale[s]    <= commit_stale;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SET PROBE
  // ---------------------------------------------------------------------------
  // Only the set is compared. A stale slot marks the way whose RAM tag still
  // belongs to the displaced line, which is the only line that can match there.
  always_comb begin
    probe_pinned = '0;
    probe_stale  = '0;
    for (int s = 0; s < PIN_SLOTS; s++) begin
      if (slot_valid[s] && slot_set[s] == probe_set) begin
        probe_pinned[slot_way[s]] = 1'b1;
        if (slot_stale[s]) begin
          probe_stale[slot_way[s]] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    way_pinned = '0;
    for (int s = 0; s < PIN_SLOTS; s++) begin
      if (slot_valid[s]) begin
        way_pinned[slot_way[s]] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // READ PORTS
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int p = 0; p < READ_PORTS; p++) begin
      read_valid[p]    = 1'b0;
      read_set[p]      = '0;
      read_way[p]      = '0;
      read_tag[p]      = '0;
      read_occupied[p] = 1'b0;
      read_stale[p]    = 1'b0;
      for (int s = 0; s < PIN_SLOTS; s++) begin
        if (read_pin[p] == PIN_W'(s)) begin
          read_valid[p]    = slot_valid[s];
          read_set[p]      = slot_set[s];
          read_way[p]      = slot_way[s];
          read_tag[p]      = slot_tag[s];
          read_occupied[p] = slot_occupied[s];
          read_stale[p]    = slot_stale[s];
        end
      end
    end
  end

endmodule
