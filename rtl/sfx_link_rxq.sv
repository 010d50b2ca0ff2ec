// Receive queue taking up to three headers a cycle, in one row RAM or in four interleaved banks.
module sfx_link_rxq #(
    parameter int WIDTH = 8,
    parameter int CAPACITY = 64,  // entries the link credits allow
    parameter int WRITES = 3,
    localparam int BANKS = 4,
    localparam int BANK_W = 2,
    localparam int DEPTH = (2 ** $clog2(CAPACITY) < 2 * BANKS) ? 2 * BANKS : 2 ** $clog2(CAPACITY),
    localparam int ROWS = DEPTH / BANKS,
    localparam int PTR_W = $clog2(DEPTH) + 1,  // wraps at twice the depth
    localparam int ROW_W = $clog2(ROWS),
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam int OUT_DEPTH = 4,
    localparam int OUT_PTR_W = 2,
    localparam int OUT_CNT_W = 3
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic [ WRITES-1:0]            write_valid,
    input  logic [ WRITES-1:0][WIDTH-1:0] write_data,
    output logic                          out_valid,
    output logic [  WIDTH-1:0]            out_data,
    input  logic                          out_ready,
    output logic [COUNT_W-1:0]            occupancy
);

  // A queue above the flop limit of the RAM wrapper keeps a flit's headers
  // in one row of a single RAM, which the wrapper maps to a macro. A smaller
  // queue spreads them over four banks that stay in flops.
  localparam int FLOP_LIMIT = 4096;
  localparam bit ROW_RAM = DEPTH * WIDTH > FLOP_LIMIT && (DEPTH == 64 || DEPTH == 128);

  if (ROW_RAM) begin : g_rows

    sfx_link_rxq_rows #(
        .WIDTH  (WIDTH),
        .DEPTH  (DEPTH),
        .WRITES (WRITES),
        .COUNT_W(COUNT_W)
    ) u_rows (
        .clk        (clk),
        .rst_n      (rst_n),
        .write_valid(write_valid),
        .write_data (write_data),
        .out_valid  (out_valid),
        .out_data   (out_data),
        .out_ready  (out_ready),
        .occupancy  (occupancy)
    );

  end else begin : g_banks

    // Consecutive entries sit in consecutive banks, so the three writes of one
    // flit always land in different banks. Each bank is small enough that the
    // wrapper keeps it in flops.
    logic [PTR_W-1:0] write_ptr;
    logic [PTR_W-1:0] read_ptr;
    logic [PTR_W-1:0] write_offset[WRITES];  // among this cycle's writes
    logic [PTR_W-1:0] write_pos[WRITES];
    logic [PTR_W-1:0] write_total;
    logic [PTR_W-1:0] stored;

    logic [BANKS-1:0] bank_wen;
    logic [ROW_W-1:0] bank_waddr[BANKS];
    logic [WIDTH-1:0] bank_wdata[BANKS];
    logic [BANKS-1:0] bank_ren;
    logic [WIDTH-1:0] bank_rdata[BANKS];

    logic bypass;  // writes go straight to the output buffer
    logic [OUT_CNT_W-1:0] write_count;
    logic forward;  // the first write is offered in its own cycle
    logic forward_taken;
    logic [WIDTH-1:0] first_data;
    logic issue;
    logic inflight;
    logic [BANK_W-1:0] inflight_bank;

    logic [WIDTH-1:0] out_buffer[OUT_DEPTH];
    logic [OUT_PTR_W-1:0] out_write;
    logic [OUT_PTR_W-1:0] out_read;
    logic [OUT_CNT_W-1:0] out_count;
    logic out_pop;  // the head of the output buffer leaves
    logic [OUT_CNT_W-1:0] out_push;

    // WRITE PLACEMENT
    always_comb begin
      write_total = '0;
      for (int i = 0; i < WRITES; i++) begin
        write_offset[i] = write_total;
        write_pos[i] = write_ptr + write_total;
        write_total = write_total + PTR_W'(write_valid[i]);
      end
    end

    // An empty queue skips the RAM, which saves the write and the read cycle.
    // Every older entry is then in the output buffer, so order is kept.
    assign write_count = OUT_CNT_W'(write_total);
    assign bypass = stored == '0 && !inflight && (out_count + write_count) <= OUT_CNT_W'(OUT_DEPTH);

    always_comb begin
      for (int b = 0; b < BANKS; b++) begin
        bank_wen[b]   = 1'b0;
        bank_waddr[b] = '0;
        bank_wdata[b] = '0;
        for (int i = 0; i < WRITES; i++) begin
          if (!bypass && write_valid[i] && write_pos[i][BANK_W-1:0] == BANK_W'(b)) begin
            bank_wen[b]   = 1'b1;
            bank_waddr[b] = write_pos[i][BANK_W+:ROW_W];
            bank_wdata[b] = write_data[i];
          end
        end
      end
    end

    // READ ISSUE
    // Only entries written in earlier cycles are read, and the output buffer has
    // room for every read in flight, so the decision uses registers alone.
    assign stored = write_ptr - read_ptr;
    assign issue  = stored != '0 && (out_count + OUT_CNT_W'(inflight)) < OUT_CNT_W'(OUT_DEPTH);

    always_comb begin
      for (int b = 0; b < BANKS; b++) begin
        bank_ren[b] = issue && read_ptr[BANK_W-1:0] == BANK_W'(b);
      end
    end

    // BANKS
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      sfx_ram_1r1w #(
          .DEPTH(ROWS),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk  (clk),
          .wen  (bank_wen[b]),
          .waddr(bank_waddr[b]),
          .wdata(bank_wdata[b]),
          .ren  (bank_ren[b]),
          .raddr(read_ptr[BANK_W+:ROW_W]),
          .rdata(bank_rdata[b])
      );
    end

    // POINTERS
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_ptr     <= '0;
        read_ptr      <= '0;
        inflight      <= 1'b0;
        inflight_bank <= '0;
      end else begin
        if (!bypass) begin
          write_ptr <= write_ptr + write_total;
        end
        read_ptr      <= read_ptr + PTR_W'(issue);
        inflight      <= issue;
        inflight_bank <= read_ptr[BANK_W-1:0];
      end
    end

    // FORWARD
    // With the output buffer empty as well, the first write is offered at once
    // and is only written to the buffer when it is not taken.
    always_comb begin
      first_data = write_data[0];
      for (int i = WRITES - 1; i >= 0; i--) begin
        if (write_valid[i]) begin
          first_data = write_data[i];
        end
      end
    end

    assign forward       = bypass && out_count == '0 && write_total != '0;
    assign forward_taken = forward && out_ready;

    // OUTPUT BUFFER
    assign out_valid     = out_count != '0 || forward;
    assign out_data      = out_count != '0 ? out_buffer[out_read] : first_data;
    assign out_pop       = out_count != '0 && out_ready;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        out_write <= '0;
        out_read  <= '0;
        out_count <= '0;
      end else begin
        out_write <= out_write + OUT_PTR_W'(out_push);
        out_read  <= out_read + OUT_PTR_W'(out_pop);
        out_count <= out_count + out_push - OUT_CNT_W'(out_pop);
      end
    end

    assign out_push = bypass ? write_count - OUT_CNT_W'(forward_taken) : OUT_CNT_W'(inflight);

    always_ff @(posedge clk) begin
      if (inflight) begin
        out_buffer[out_write] <= bank_rdata[inflight_bank];
      end
      if (bypass) begin
        for (int i = 0; i < WRITES; i++) begin
          if (write_valid[i] && !(forward_taken && write_offset[i] == '0)) begin
            out_buffer[out_write+OUT_PTR_W'(write_offset[i])-OUT_PTR_W'(forward_taken)] <= write_data[i];
          end
        end
      end
    end

    assign occupancy = COUNT_W'(stored) + COUNT_W'(inflight) + COUNT_W'(out_count);

  end

endmodule
