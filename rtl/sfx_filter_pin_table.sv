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

    // RECORD READ FOR THE WRITE ACCEPTED IN THIS CYCLE
    input logic             next_check_read,
    input logic             next_check_first,    // the write comes from the first pin below
    input logic [PIN_W-1:0] next_check_pin  [2],

    // SLOT READ OF A CHECKED WRITE, ONE CYCLE LATER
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
    input logic                    update_occupied, // entry written valid

    // MOVE, OR DROP WHEN move_drop IS SET
    input  logic             move_valid,
    input  logic             move_drop,
    input  logic [PIN_W-1:0] move_from,
    input  logic [PIN_W-1:0] move_to,
    output logic             move_from_stale,

    output logic [FILTER_WAYS-1:0] way_pinned  // in any set
);

  localparam int RECORDS = 2 ** PIN_W;

  typedef struct packed {
    logic [SET_W-1:0]        set;
    logic [FILTER_WAY_W-1:0] way;
    logic [LINE_TAG_W-1:0]   tag;
  } record_t;

  localparam int RECORD_W = $bits(record_t);

  // ---------------------------------------------------------------------------
  // SLOTS
  // ---------------------------------------------------------------------------
  // Set, way and tag of a pin are kept in a record RAM, and each slot points
  // at its own record. A move swaps the two slots' pointers instead of copying
  // the record, so the RAM needs one read port for the write check and one
  // write port for the commit. The pointers stay a permutation of the records.
  // The set and way are also held in flops for the set probe.
  logic [PIN_SLOTS-1:0] slot_valid;
  logic [SET_W-1:0] slot_set[PIN_SLOTS];
  logic [FILTER_WAY_W-1:0] slot_way[PIN_SLOTS];
  logic [PIN_SLOTS-1:0] slot_occupied;  // way held a valid entry when pinned
  logic [PIN_SLOTS-1:0] slot_stale;  // reserved over a valid line, RAM tag is that line's
  logic [PIN_W-1:0] slot_record[PIN_SLOTS];

  // ---------------------------------------------------------------------------
  // EVENT DECODE
  // ---------------------------------------------------------------------------
  // Each event names one slot, so it is decoded once and every slot reads
  // its own bit. The reads select with the same one-hot vectors.
  function automatic logic [PIN_SLOTS-1:0] decode(logic valid, logic [PIN_W-1:0] pin);
    return PIN_SLOTS'(valid) << pin;
  endfunction

  function automatic logic [PIN_W-1:0] record_of(logic [PIN_SLOTS-1:0] select,
                                                 logic [PIN_W-1:0] records[PIN_SLOTS]);
    logic [PIN_W-1:0] result;
    result = '0;
    for (int s = 0; s < PIN_SLOTS; s++) begin
      result = result | (select[s] ? records[s] : '0);
    end
    return result;
  endfunction

  logic [PIN_SLOTS-1:0] commit_hit;
  logic [PIN_SLOTS-1:0] release_hit;
  logic [PIN_SLOTS-1:0] from_hit;
  logic [PIN_SLOTS-1:0] to_hit;
  logic [PIN_SLOTS-1:0] from_select;
  logic [PIN_SLOTS-1:0] to_select;
  logic [PIN_SLOTS-1:0] check_select;

  assign commit_hit   = decode(commit_valid, commit_pin);
  assign release_hit  = decode(release_valid, release_pin);
  assign from_select  = decode(1'b1, move_from);
  assign to_select    = decode(1'b1, move_to);
  assign from_hit     = move_valid ? from_select : '0;
  assign to_hit       = (move_valid && !move_drop) ? to_select : '0;
  assign check_select = decode(1'b1, check_pin);

  // ---------------------------------------------------------------------------
  // MOVE SOURCE
  // ---------------------------------------------------------------------------
  logic [SET_W-1:0] from_set;
  logic [FILTER_WAY_W-1:0] from_way;
  logic from_occupied;
  logic [PIN_W-1:0] from_record;
  logic [PIN_W-1:0] to_record;

  always_comb begin
    from_set = '0;
    from_way = '0;
    for (int s = 0; s < PIN_SLOTS; s++) begin
      from_set = from_set | (from_select[s] ? slot_set[s] : '0);
      from_way = from_way | (from_select[s] ? slot_way[s] : '0);
    end
  end

  assign from_record = record_of(from_select, slot_record);
  assign to_record   = record_of(to_select, slot_record);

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
    if (!rst_n) begin
      for (int s = 0; s < PIN_SLOTS; s++) begin
        slot_record[s] <= PIN_W'(s);
      end
    end else begin
      for (int s = 0; s < PIN_SLOTS; s++) begin
        if (to_hit[s]) begin
          slot_record[s] <= from_record;
        end else if (from_hit[s] && !move_drop) begin
          slot_record[s] <= to_record;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < PIN_SLOTS; s++) begin
      if (to_hit[s]) begin
        slot_set[s]      <= from_set;
        slot_way[s]      <= from_way;
        slot_occupied[s] <= from_occupied;
        slot_stale[s]    <= move_from_stale;
      end
      if (commit_hit[s]) begin
        slot_set[s]      <= commit_set;
        slot_way[s]      <= commit_way;
        slot_occupied[s] <= commit_updated ? update_occupied : commit_occupied;
        slot_stale[s]    <= commit_stale;
      end
      if (update_hit[s] && !to_hit[s] && !commit_hit[s]) begin
        slot_occupied[s] <= update_occupied;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RECORD RAM
  // ---------------------------------------------------------------------------
  // The record of the write's slot is read in its acceptance cycle. A move
  // into that slot in the same cycle hands it the source's record. The RAM
  // returns no data for a row written in the cycle of its read, so a commit
  // to the row read is forwarded.
  logic [PIN_W-1:0] commit_record;
  logic [PIN_W-1:0] next_record[2];
  logic [PIN_W-1:0] next_pin;
  logic [PIN_W-1:0] read_record;
  logic move_fill;  // a move fills the slot read
  logic commit_from;
  logic commit_next;
  logic read_collides;
  record_t commit_data;
  record_t ram_rdata;
  logic forward_q;
  logic record_read;
  record_t forward_data_q;
  record_t check_record;

  assign commit_record = record_of(decode(1'b1, commit_pin), slot_record);
  assign commit_data   = '{set: commit_set, way: commit_way, tag: commit_tag};

  for (genvar c = 0; c < 2; c++) begin : g_next
    assign next_record[c] = record_of(decode(1'b1, next_check_pin[c]), slot_record);
  end

  assign next_pin = next_check_first ? next_check_pin[0] : next_check_pin[1];
  assign move_fill = move_valid && !move_drop && move_to == next_pin;
  assign read_record = move_fill ? from_record :
      (next_check_first ? next_record[0] : next_record[1]);

  // The slots hold distinct records, so the commit meets the row read exactly
  // when it names the slot whose record is read. The pins are compared rather
  // than the records, which keeps the pointer select and the move check off
  // the path to the read enable.
  assign commit_from = commit_valid && commit_pin == move_from;
  assign commit_next = commit_valid && commit_pin == next_pin;
  assign read_collides = move_fill ? commit_from : commit_next;

  // A read of the row being committed is left out, and the forward below
  // supplies its data. A pin past the last slot has no record, and its write
  // fails the check whatever is read.
  assign record_read = next_check_read && !read_collides && next_pin < PIN_W'(PIN_SLOTS);

  sfx_ram_1r1w #(
      .DEPTH(RECORDS),
      .WIDTH(RECORD_W)
  ) u_records (
      .clk  (clk),
      .wen  (commit_valid),
      .waddr(commit_record),
      .wdata(commit_data),
      .ren  (record_read),
      .raddr(read_record),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      forward_q <= 1'b0;
    end else begin
      forward_q <= read_collides;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_valid) begin
      forward_data_q <= commit_data;
    end
  end

  assign check_record = forward_q ? forward_data_q : ram_rdata;
  assign check_set = check_record.set;
  assign check_way = check_record.way;
  assign check_tag = check_record.tag;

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

  assign check_occupied = |(check_select & slot_occupied);

endmodule
