// Allocation pipeline of the outbound tracker: CAM stage, then allocation and wake-list join.
module sfx_out_alloc
  import sfx_pkg::*;
  import sfx_out_pkg::*;
#(
    parameter int ENTRIES = OUT_ENTRIES
) (
    input logic clk,
    input logic rst_n,

    // GRANT FROM THE ARBITER
    input  logic        grant_valid,
    input  fab_req_op_e grant_op,
    input  line_addr_t  grant_addr,
    input  node_t       grant_src,
    input  tag_t        grant_txn,
    input  socket_t     grant_home,
    output logic        pool_room,

    // CAM, STAGE 1
    output line_addr_t cam_addr,
    input  logic       cam_hit,
    input  out_index_t cam_index,

    // ENTRY STATE
    input logic       [ENTRIES-1:0] free,
    input logic       [ENTRIES-1:0] next_valid,
    input out_index_t               tail      [ENTRIES],

    // RETIRE PORT
    input  out_retire_t retire_choice,  // entry that retires in the next cycle
    output out_retire_t retire,

    output out_alloc_t alloc,

    // BYPASS EVENTS
    output logic bypass_retire_same_cycle,
    output logic bypass_retire_cycle_before,
    output logic bypass_handover,

    // an allocation of this cycle may join a wake list
    output logic may_join
);

  localparam int FREE_COUNT_W = OUT_INDEX_W + 1;

  logic s1_valid;
  out_info_t s1_info;
  logic s1_same_line;

  logic s2_valid;
  out_info_t s2_info;
  logic s2_hit;
  out_index_t s2_owner;
  logic s2_same_line;  // same line as the request allocated in the previous cycle

  out_index_t resolved_owner_q;  // owner of the line allocated in the previous cycle
  logic retire_q_valid;  // retirement the stage 2 CAM result does not reflect
  out_index_t retire_q_entry;
  logic retire_q_next_valid;
  out_index_t retire_q_next;

  logic [FREE_COUNT_W-1:0] free_count;
  logic [ENTRIES-1:0] free_next;
  logic [OUT_INDEX_W:0] free_pick;

  logic owner_valid;
  out_index_t owner;
  logic handover_now;
  out_index_t join_tail;

  logic choice_join;  // this cycle's allocation joins behind the chosen entry
  logic choice_owner;  // and the chosen entry owns its line

  // STAGE 1: CAM COMPARE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_valid) begin
      s1_info.is_wb <= (grant_op == FREQ_WB);
      s1_info.op    <= grant_op;
      s1_info.addr  <= grant_addr;
      s1_info.src   <= grant_src;
      s1_info.txn   <= grant_txn;
      s1_info.home  <= grant_home;
    end
  end

  assign cam_addr     = s1_info.addr;
  assign s1_same_line = s2_valid && (s2_info.addr == s1_info.addr);

  // STAGE 2 REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid            <= 1'b0;
      s2_hit              <= 1'b0;
      s2_owner            <= '0;
      s2_same_line        <= 1'b0;
      resolved_owner_q    <= '0;
      retire_q_valid      <= 1'b0;
      retire_q_entry      <= '0;
      retire_q_next_valid <= 1'b0;
      retire_q_next       <= '0;
    end else begin
      s2_valid     <= s1_valid;
      s2_hit       <= s1_valid && cam_hit;
      s2_owner     <= cam_index;
      s2_same_line <= s1_valid && s1_same_line;
      if (alloc.valid) resolved_owner_q <= owner_valid ? owner : alloc.entry;
      retire_q_valid      <= retire.valid;
      retire_q_entry      <= retire.entry;
      retire_q_next_valid <= retire.next_valid;
      retire_q_next       <= retire.next;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) s2_info <= s1_info;
  end

  // STAGE 2: OWNER RESOLUTION
  // The CAM result is one cycle old. A same-line request allocated in the
  // previous cycle, and the retirement of that cycle and of this one, are
  // applied here so that a request never joins an owner that has gone.
  always_comb begin
    owner_valid                = s2_same_line || s2_hit;
    owner                      = s2_same_line ? resolved_owner_q : s2_owner;
    handover_now               = 1'b0;
    bypass_retire_cycle_before = 1'b0;
    bypass_retire_same_cycle   = 1'b0;
    bypass_handover            = 1'b0;

    if (s2_valid && !s2_same_line && owner_valid && retire_q_valid && retire_q_entry == owner) begin
      owner_valid                = retire_q_next_valid;
      owner                      = retire_q_next;
      bypass_retire_cycle_before = !retire_q_next_valid;
      bypass_handover            = retire_q_next_valid;
    end

    if (s2_valid && owner_valid && retire.valid && retire.entry == owner) begin
      owner_valid              = retire.next_valid;
      owner                    = retire.next;
      handover_now             = retire.next_valid;
      bypass_retire_same_cycle = !retire.next_valid;
      bypass_handover          = bypass_handover || retire.next_valid;
    end
  end

  // The new waiter goes behind the last entry of the owner's list. In a
  // hand-over of this cycle the tail is still held by the retiring entry.
  always_comb begin
    if (handover_now) join_tail = retire.tail;
    else if (next_valid[owner]) join_tail = tail[owner];
    else join_tail = owner;
  end

  // STAGE 2: ALLOCATION
  // The lowest free entry is found one cycle ahead, from this cycle's free
  // entries less the one allocated now and plus the one retired now.
  always_comb begin
    free_next = free;
    if (alloc.valid) free_next[alloc.entry] = 1'b0;
    if (retire.valid) free_next[retire.entry] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) free_pick <= {1'b1, OUT_INDEX_W'(0)};
    else free_pick <= find_first(OUT_ENTRIES'(free_next));
  end

  always_comb begin
    alloc       = '0;
    alloc.valid = s2_valid && free_pick[OUT_INDEX_W];
    alloc.entry = free_pick[OUT_INDEX_W-1:0];
    alloc.info  = s2_info;
    alloc.park  = owner_valid;
    alloc.owner = owner;
    alloc.tail  = join_tail;
  end

  assign may_join = s2_valid && (s2_hit || s2_same_line);

  // RETIRE REGISTER
  // The tracker chooses the entry one cycle before it retires. The
  // allocation of the choosing cycle may join the chosen list, so it is
  // added to the list here. The register sits in this unit, so that the
  // owner resolution above starts from a flop and not from the tracker.
  assign choice_join = alloc.valid && alloc.park && alloc.tail == retire_choice.entry;
  assign choice_owner = alloc.valid && alloc.park && alloc.owner == retire_choice.entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire <= '0;
    end else begin
      retire.valid      <= retire_choice.valid;
      retire.entry      <= retire_choice.entry;
      retire.next_valid <= retire_choice.next_valid || choice_join;
      retire.next       <= choice_join ? alloc.entry : retire_choice.next;
      retire.tail       <= choice_owner ? alloc.entry : retire_choice.tail;
    end
  end

  // POOL ROOM
  // A grant is made only when an entry is certain to be free for it in
  // stage 2, so the pipeline never stalls and its CAM result stays one cycle
  // old.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_count <= FREE_COUNT_W'(ENTRIES);
    end else begin
      free_count <= free_count - FREE_COUNT_W'(alloc.valid) + FREE_COUNT_W'(retire.valid);
    end
  end

  assign pool_room = free_count > (FREE_COUNT_W'(s1_valid) + FREE_COUNT_W'(s2_valid));

endmodule
