// Valid-entry counts and retention state of the sharer filter ways.
module sfx_filter_occupancy
  import sfx_pkg::*;
#(
    parameter int SETS = FILTER_SETS
) (
    input logic clk,
    input logic rst_n,

    input logic       sweep_done,
    input logic [7:0] wake_delay,

    // accepted write
    input logic                    write_valid,
    input logic [FILTER_WAY_W-1:0] write_way,
    input logic                    write_set_valid,  // entry written valid
    input logic                    write_was_valid,  // way held a valid entry at the pin

    input logic [FILTER_WAYS-1:0] way_pinned,
    input logic [FILTER_WAYS-1:0] way_queued,  // write accepted, not yet in the RAM

    output logic [FILTER_WAYS-1:0] way_empty,
    output logic [FILTER_WAYS-1:0] way_retain,
    output logic [FILTER_WAYS-1:0] way_awake,
    output logic [FILTER_WAYS-1:0] way_entering  // goes to retention at the next edge
);

  localparam int COUNT_W = $clog2(SETS) + 1;

  typedef enum logic [1:0] {
    WAY_AWAKE    = 2'd0,
    WAY_RETAINED = 2'd1,
    WAY_WAKING   = 2'd2
  } way_state_e;

  way_state_e state_q[FILTER_WAYS];
  logic [7:0] timer_q[FILTER_WAYS];
  logic [COUNT_W-1:0] count_q[FILTER_WAYS];

  // ---------------------------------------------------------------------------
  // COUNTS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int w = 0; w < FILTER_WAYS; w++) begin
        count_q[w] <= '0;
      end
    end else if (write_valid) begin
      if (write_set_valid && !write_was_valid) begin
        count_q[write_way] <= count_q[write_way] + 1'b1;
      end else if (!write_set_valid && write_was_valid) begin
        count_q[write_way] <= count_q[write_way] - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RETENTION
  // ---------------------------------------------------------------------------
  // A way sleeps only while it holds nothing, no slot pins it and no write to
  // it is queued, so its entries are all invalid and reading it as empty is
  // exact.
  always_comb begin
    for (int w = 0; w < FILTER_WAYS; w++) begin
      way_empty[w] = count_q[w] == '0;
      way_retain[w] = state_q[w] == WAY_RETAINED;
      way_awake[w] = state_q[w] == WAY_AWAKE;
      way_entering[w] = way_awake[w] && sweep_done && way_empty[w] && !way_pinned[w] &&
          !way_queued[w];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int w = 0; w < FILTER_WAYS; w++) begin
        state_q[w] <= WAY_AWAKE;
        timer_q[w] <= '0;
      end
    end else begin
      for (int w = 0; w < FILTER_WAYS; w++) begin
        unique case (state_q[w])
          WAY_AWAKE: begin
            if (way_entering[w]) begin
              state_q[w] <= WAY_RETAINED;
            end
          end
          WAY_RETAINED: begin
            if (way_pinned[w]) begin
              state_q[w] <= (wake_delay == '0) ? WAY_AWAKE : WAY_WAKING;
              timer_q[w] <= wake_delay;
            end
          end
          WAY_WAKING: begin
            timer_q[w] <= timer_q[w] - 1'b1;
            if (timer_q[w] == 8'd1) begin
              state_q[w] <= WAY_AWAKE;
            end
          end
          default: begin
            state_q[w] <= WAY_AWAKE;
          end
        endcase
      end
    end
  end

endmodule
