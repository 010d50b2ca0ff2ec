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
    localparam int SLOT_W = $clog2(WRITES + 1),
    // A queue above the flop limit of the RAM wrapper keeps a flit's headers
    // in one row of a single RAM, which the wrapper maps to a macro. A smaller
    // queue spreads them over four banks that stay in flops.
    localparam int FLOP_LIMIT = 4096,
    localparam bit ROW_RAM = DEPTH * WIDTH > FLOP_LIMIT && (DEPTH == 64 || DEPTH == 128),
    // A row is unloaded whole, so the row queue's buffer takes a row while
    // the previous one drains.
    localparam int OUT_DEPTH = ROW_RAM ? 8 : 4,
    localparam int OUT_PTR_W = $clog2(OUT_DEPTH),
    localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1)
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

  logic [SLOT_W-1:0] write_total;
  logic [SLOT_W-1:0] write_offset[WRITES];  // among this cycle's writes
  logic [WIDTH-1:0] first_data;

  logic store_idle;  // nothing in the RAM and no read in flight
  logic [PTR_W-1:0] ram_used;  // rows or entries in the RAM, read by the checker
  logic [COUNT_W-1:0] stored;  // headers in the RAM
  logic [SLOT_W-1:0] fill_count;  // headers read from the RAM this cycle
  logic [WRITES-1:0][WIDTH-1:0] fill_data;

  logic bypass;  // writes go straight to the output buffer
  logic forward;  // the first write is offered in its own cycle
  logic forward_taken;
  logic [WIDTH-1:0] out_buffer[OUT_DEPTH];
  logic [OUT_PTR_W-1:0] out_write;
  logic [OUT_PTR_W-1:0] out_read;
  logic [OUT_CNT_W-1:0] out_count;
  logic out_pop;  // the head of the output buffer leaves
  logic [OUT_CNT_W-1:0] out_push;

  // ---------------------------------------------------------------------------
  // WRITE PLACEMENT
  // ---------------------------------------------------------------------------
  always_comb begin
    write_total = '0;
    first_data  = write_data[0];
    for (int i = 0; i < WRITES; i++) begin
      write_offset[i] = write_total;
      write_total = write_total + SLOT_W'(write_valid[i]);
    end
    for (int i = WRITES - 1; i >= 0; i--) begin
      if (write_valid[i]) begin
        first_data = write_data[i];
      end
    end
  end

  // An empty queue skips the RAM, which saves the write and the read cycle.
  // Every older entry is then in the output buffer, so order is kept.
  assign bypass = store_idle && (out_count + OUT_CNT_W'(write_total)) <= OUT_CNT_W'(OUT_DEPTH);

  if (ROW_RAM) begin : g_rows

    // ---------------------------------------------------------------------------
    // ROW RAM
    // ---------------------------------------------------------------------------
    // A flit writes all its headers of this VC as one row, so one write port
    // takes up to three headers a cycle.
    localparam int ROW_ADDR_W = $clog2(DEPTH);

    logic [PTR_W-1:0] write_ptr;
    logic [PTR_W-1:0] read_ptr;
    logic [SLOT_W-1:0] row_used[DEPTH];
    logic [WRITES-1:0][WIDTH-1:0] row_wdata;
    logic ram_wen;
    logic issue;
    logic [SLOT_W-1:0] issue_used;
    logic [SLOT_W-1:0] inflight;  // headers of the row being read

    always_comb begin
      row_wdata = '0;
      for (int i = 0; i < WRITES; i++) begin
        if (write_valid[i]) begin
          row_wdata[write_offset[i]] = write_data[i];
        end
      end
    end

    assign ram_wen = !bypass && write_total != '0;

    // Only rows written in earlier cycles are read, and the output buffer has
    // room for every header in flight, so the decision uses registers alone.
    assign ram_used = write_ptr - read_ptr;
    assign issue_used = row_used[read_ptr[ROW_ADDR_W-1:0]];
    assign issue = ram_used != '0 &&
        (out_count + OUT_CNT_W'(inflight) + OUT_CNT_W'(issue_used)) <= OUT_CNT_W'(OUT_DEPTH);

    sfx_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WRITES * WIDTH)
    ) u_ram (
        .clk  (clk),
        .wen  (ram_wen),
        .waddr(write_ptr[ROW_ADDR_W-1:0]),
        .wdata(row_wdata),
        .ren  (issue),
        .raddr(read_ptr[ROW_ADDR_W-1:0]),
        .rdata(fill_data)
    );

    // Row sizes are not reset: a size is read only for a row that has been
    // written.
    always_ff @(posedge clk) begin
      if (ram_wen) begin
        row_used[write_ptr[ROW_ADDR_W-1:0]] <= write_total;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_ptr <= '0;
        read_ptr  <= '0;
        stored    <= '0;
        inflight  <= '0;
      end else begin
        if (ram_wen) begin
          write_ptr <= write_ptr + 1'b1;
        end
        if (issue) begin
          read_ptr <= read_ptr + 1'b1;
        end
        stored <= stored + (ram_wen ? COUNT_W'(write_total) : '0) -
            (issue ? COUNT_W'(issue_used) : '0);
        inflight <= issue ? issue_used : '0;
      end
    end

    assign store_idle = ram_used == '0 && inflight == '0;
    assign fill_count = inflight;

  end else begin : g_banks

    // ---------------------------------------------------------------------------
    // BANKS
    // ---------------------------------------------------------------------------
    // Consecutive entries sit in consecutive banks, so the three writes of one
    // flit always land in different banks. Each bank is small enough that the
    // wrapper keeps it in flops.
    logic [PTR_W-1:0] write_ptr;
    logic [PTR_W-1:0] read_ptr;
    logic [PTR_W-1:0] write_pos[WRITES];
    logic [BANKS-1:0] bank_wen;
    logic [ROW_W-1:0] bank_waddr[BANKS];
    logic [WIDTH-1:0] bank_wdata[BANKS];
    logic [BANKS-1:0] bank_ren;
    logic [WIDTH-1:0] bank_rdata[BANKS];
    logic issue;
    logic inflight;
    logic [BANK_W-1:0] inflight_bank;

    always_comb begin
      for (int i = 0; i < WRITES; i++) begin
        write_pos[i] = write_ptr + PTR_W'(write_offset[i]);
      end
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

    // Only entries written in earlier cycles are read, and the output buffer
    // has room for every read in flight, so the decision uses registers alone.
    assign ram_used = write_ptr - read_ptr;
    assign issue = ram_used != '0 && (out_count + OUT_CNT_W'(inflight)) < OUT_CNT_W'(OUT_DEPTH);

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      assign bank_ren[b] = issue && read_ptr[BANK_W-1:0] == BANK_W'(b);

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

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_ptr     <= '0;
        read_ptr      <= '0;
        inflight      <= 1'b0;
        inflight_bank <= '0;
      end else begin
        if (!bypass) begin
          write_ptr <= write_ptr + PTR_W'(write_total);
        end
        read_ptr      <= read_ptr + PTR_W'(issue);
        inflight      <= issue;
        inflight_bank <= read_ptr[BANK_W-1:0];
      end
    end

    always_comb begin
      fill_data    = '0;
      fill_data[0] = bank_rdata[inflight_bank];
    end

    assign stored     = COUNT_W'(ram_used);
    assign store_idle = ram_used == '0 && !inflight;
    assign fill_count = SLOT_W'(inflight);

  end

  // ---------------------------------------------------------------------------
  // FORWARD
  // ---------------------------------------------------------------------------
  // With the output buffer empty as well, the first write is offered at once
  // and is only written to the buffer when it is not taken.
  assign forward = bypass && out_count == '0 && write_total != '0;
  assign forward_taken = forward && out_ready;

  // ---------------------------------------------------------------------------
  // OUTPUT BUFFER
  // ---------------------------------------------------------------------------
  assign out_valid = out_count != '0 || forward;
  assign out_data = out_count != '0 ? out_buffer[out_read] : first_data;
  assign out_pop = out_count != '0 && out_ready;
  assign out_push      = bypass ? OUT_CNT_W'(write_total) - OUT_CNT_W'(forward_taken) :
      OUT_CNT_W'(fill_count);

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

  // A read in flight and a bypass never meet, because the bypass needs the
  // queue empty with nothing in flight.
  always_ff @(posedge clk) begin
    for (int s = 0; s < WRITES; s++) begin
      if (SLOT_W'(s) < fill_count) begin
        out_buffer[out_write+OUT_PTR_W'(s)] <= fill_data[s];
      end
    end
    if (bypass) begin
      for (int i = 0; i < WRITES; i++) begin
        if (write_valid[i] && !(forward_taken && write_offset[i] == '0)) begin
          out_buffer[out_write+OUT_PTR_W'(write_offset[i])-OUT_PTR_W'(forward_taken)] <=
              write_data[i];
        end
      end
    end
  end

  assign occupancy = stored + COUNT_W'(fill_count) + COUNT_W'(out_count);

endmodule
