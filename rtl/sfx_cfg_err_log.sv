// First-error log, sticky error bits and error counters of the register block.
module sfx_cfg_err_log
  import sfx_pkg::*;
#(
    parameter int SOURCES = 8,  // event ports
    localparam int ERR_BITS = 2 ** $bits(err_code_e),
    localparam int COUNT_W = 32
) (
    input logic clk,
    input logic rst_n,

    input err_event_t events[SOURCES],  // a lower index wins the first-error capture
    input err_event_t reset_event,  // logged by the reset itself, sampled while rst_n is low
    input logic [ERR_BITS-1:0] clear,  // ones written to ERR_STATUS

    output logic       [ERR_BITS-1:0] status,
    output err_event_t                first,
    output logic       [ COUNT_W-1:0] total_count,
    output logic       [ COUNT_W-1:0] crc_count
);

  localparam int SOURCE_W = $clog2(SOURCES + 1);

  logic       [ SOURCES-1:0] counted;  // valid event with a defined code
  logic       [ SOURCES-1:0] crc_event;
  logic       [ERR_BITS-1:0] event_bits;
  logic       [ERR_BITS-1:0] status_kept;
  logic                      rearm;
  logic                      any_event;
  err_event_t                winner;
  logic       [SOURCE_W-1:0] total_events;
  logic       [SOURCE_W-1:0] crc_events;
  logic       [   COUNT_W:0] total_sum;
  logic       [   COUNT_W:0] crc_sum;
  logic                      reset_logged;
  logic       [ERR_BITS-1:0] reset_bits;

  function automatic logic defined_code(err_code_e code);
    return code >= ERR_UNMAPPED && code <= ERR_REMOTE_ERROR;
  endfunction

  // EVENTS OF THIS CYCLE
  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      counted[s]   = events[s].valid && defined_code(events[s].code);
      crc_event[s] = counted[s] && events[s].code == ERR_CRC;
    end
  end

  always_comb begin
    event_bits = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (counted[s]) begin
        event_bits[events[s].code] = 1'b1;
      end
    end
  end

  always_comb begin
    winner = '0;
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if (counted[s] && !crc_event[s]) begin
        winner = events[s];
      end
    end
  end

  // CRC errors only set their sticky bit and count in CRC_COUNT
  assign any_event = |(counted & ~crc_event);

  // EVENT OF THE RESET
  // A bridge-only reset is logged while rst_n is low, so the log already
  // holds it in the first cycle after reset and irq can follow one cycle later.
  assign reset_logged = reset_event.valid && defined_code(
      reset_event.code
  ) && reset_event.code != ERR_CRC;

  always_comb begin
    reset_bits = '0;
    if (reset_logged) begin
      reset_bits[reset_event.code] = 1'b1;
    end
  end

  // STICKY BITS
  assign status_kept = status & ~clear;

  // The log takes a new first error once a write has cleared every sticky bit.
  assign rearm = first.valid && |clear && status_kept == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status <= reset_bits;
    end else begin
      status <= status_kept | event_bits;
    end
  end

  // FIRST ERROR
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first <= reset_logged ? reset_event : '0;
    end else if ((!first.valid || rearm) && any_event) begin
      first <= winner;
    end else if (rearm) begin
      first <= '0;
    end
  end

  // COUNTERS
  // The events of a cycle are summed in a tree of pairs, so the sum is
  // log2(SOURCES) adders deep rather than SOURCES.
  function automatic logic [SOURCE_W-1:0] count_ones(logic [SOURCES-1:0] bits);
    logic [SOURCE_W-1:0] partial[SOURCES];
    for (int s = 0; s < SOURCES; s++) begin
      partial[s] = SOURCE_W'(bits[s]);
    end
    for (int step = 1; step < SOURCES; step = step * 2) begin
      for (int s = 0; s + step < SOURCES; s = s + 2 * step) begin
        partial[s] = partial[s] + partial[s+step];
      end
    end
    return partial[0];
  endfunction

  assign total_events = count_ones(counted & ~crc_event);
  assign crc_events = count_ones(crc_event);

  assign total_sum = {1'b0, total_count} + (COUNT_W + 1)'(total_events);
  assign crc_sum = {1'b0, crc_count} + (COUNT_W + 1)'(crc_events);

  // Both counters saturate instead of wrapping.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      total_count <= COUNT_W'(reset_logged);
      crc_count   <= '0;
    end else begin
      total_count <= total_sum[COUNT_W] ? '1 : total_sum[COUNT_W-1:0];
      crc_count   <= crc_sum[COUNT_W] ? '1 : crc_sum[COUNT_W-1:0];
    end
  end

endmodule
