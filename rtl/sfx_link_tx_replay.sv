// Link transmitter replay: sequence numbers, acks, the replay buffer and its time-out.
module sfx_link_tx_replay
  import sfx_pkg::*;
  import sfx_link_tx_pkg::*;
#(
    parameter int ACK_TIMEOUT = 2 * (2 * PHY_LATENCY_MAX + 8)  // cycles
) (
    input logic       clk,
    input logic       rst_n,
    input logic       enable,
    input logic [7:0] replay_limit,

    // FROM THE RECEIVER
    input logic             peer_ack_valid,
    input logic [SEQ_W-1:0] peer_ack,
    input logic             peer_replay_valid,
    input logic [SEQ_W-1:0] peer_replay_seq,

    sfx_link_tx_if.replay tx,

    output logic busy
);

  // ---------------------------------------------------------------------------
  // CONSTANTS AND DECLARATIONS
  // ---------------------------------------------------------------------------
  localparam int SLOT_W = $clog2(REPLAY_DEPTH);
  localparam int REPLAY_COUNT_W = 9;  // counts up to a limit of 255 plus one
  localparam int ACK_TIMER_W = $clog2(ACK_TIMEOUT + 1);

  logic [SEQ_W-1:0] next_seq;
  logic [SEQ_W-1:0] acked_seq;  // last sequence number the peer acknowledged
  logic [SEQ_W-1:0] window_used;
  logic ack_advance;
  logic ack_moved;  // the oldest unacknowledged flit changes

  logic replay_active;
  logic [SEQ_W-1:0] replay_ptr;
  logic replay_request;
  logic replay_start;
  logic [SEQ_W-1:0] replay_start_seq;
  logic [REPLAY_COUNT_W-1:0] replay_count;  // replays from the oldest unacknowledged flit
  logic [ACK_TIMER_W-1:0] ack_timer;
  logic ack_timeout;
  logic [REPLAY_W-1:0] replay_rdata;

  // ---------------------------------------------------------------------------
  // REPLAY WINDOW
  // ---------------------------------------------------------------------------
  assign window_used = next_seq - acked_seq - SEQ_W'(1);
  assign tx.room_one = window_used < SEQ_W'(REPLAY_DEPTH);
  assign tx.room_two = window_used < SEQ_W'(REPLAY_DEPTH - 1);

  assign ack_advance = peer_ack_valid && (peer_ack - acked_seq) <= window_used;
  assign ack_moved = ack_advance && peer_ack != acked_seq;

  // A request for next_seq names nothing unsent and is ignored.
  assign replay_request = peer_replay_valid &&
      (peer_replay_seq - acked_seq - SEQ_W'(1)) < window_used;

  // ---------------------------------------------------------------------------
  // ACK TIME-OUT
  // ---------------------------------------------------------------------------
  // A lost flit with nothing sequenced behind it leaves the receiver no gap to
  // see, so the transmitter resends from the oldest flit when no ack has come
  // back for ACK_TIMEOUT cycles. The timer is held during a replay, because
  // every replay starts with the oldest flit.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_timer <= '0;
    end else if (window_used == '0 || ack_moved || replay_active || replay_start) begin
      ack_timer <= '0;
    end else if (enable) begin
      ack_timer <= ack_timer + ACK_TIMER_W'(1);
    end
  end

  assign ack_timeout = ack_timer == ACK_TIMER_W'(ACK_TIMEOUT) && !ack_moved;

  // A request flit carries the ack just below the number it names, so every
  // replay starts at the oldest unacknowledged flit and one count serves.
  assign replay_start = replay_request || ack_timeout;
  assign replay_start_seq = replay_request ? peer_replay_seq : acked_seq + SEQ_W'(1);

  // ---------------------------------------------------------------------------
  // SEQUENCE AND REPLAY STATE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_seq      <= '0;
      acked_seq     <= '1;
      replay_active <= 1'b0;
      replay_ptr    <= '0;
    end else begin
      if (tx.send_new) begin
        next_seq <= next_seq + SEQ_W'(1);
      end

      if (ack_advance) begin
        acked_seq <= peer_ack;
      end

      if (replay_start) begin
        replay_active <= 1'b1;
        replay_ptr    <= replay_start_seq;
      end else if (tx.send_replay) begin
        replay_ptr <= replay_ptr + SEQ_W'(1);
        if (replay_ptr + SEQ_W'(1) == next_seq) begin
          replay_active <= 1'b0;
        end
      end
    end
  end

  // REPLAY COUNT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replay_count <= '0;
    end else if (replay_start) begin
      if (ack_moved) begin
        replay_count <= REPLAY_COUNT_W'(1);
      end else if (replay_count != '1) begin
        replay_count <= replay_count + REPLAY_COUNT_W'(1);
      end
    end else if (ack_moved) begin
      replay_count <= '0;
    end
  end

  assign tx.next_seq = next_seq;
  assign tx.replay_active = replay_active;
  assign tx.replay_ptr = replay_ptr;
  assign tx.replay_over = replay_count > REPLAY_COUNT_W'(replay_limit);

  // ---------------------------------------------------------------------------
  // REPLAY BUFFER
  // ---------------------------------------------------------------------------
  // The read is issued with the choice, so the data meets the stage register
  // and a replay streams one flit a cycle.
  sfx_ram_1r1w #(
      .DEPTH(REPLAY_DEPTH),
      .WIDTH(REPLAY_W)
  ) u_replay_ram (
      .clk  (clk),
      .wen  (tx.send_new),
      .waddr(next_seq[SLOT_W-1:0]),
      .wdata(tx.new_entry),
      .ren  (tx.send_replay),
      .raddr(replay_ptr[SLOT_W-1:0]),
      .rdata(replay_rdata)
  );

  assign tx.replay_entry = replay_entry_t'(replay_rdata);

  assign busy = window_used != '0 || replay_active;

endmodule
