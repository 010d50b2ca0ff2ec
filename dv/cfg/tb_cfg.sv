// Testbench of the register block through its APB port.
module tb_cfg;
  import sfx_pkg::*;

  localparam int SOCKETS = 2;
  localparam int LINKS = SOCKETS - 1;
  localparam int WATCHDOG = 60000;
  localparam int MAX_WAIT_STATES = 1;

  // ---------------------------------------------------------------------------
  // REGISTER TABLE
  // ---------------------------------------------------------------------------
  // Offsets and reset values of the register table. VERSION, the BUILD and
  // CTRL layouts and the IRQ_ENABLE reset value are the register header's.
  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] VERSION = 12'h004;
  localparam logic [11:0] BUILD = 12'h008;
  localparam logic [11:0] SOCKET = 12'h00C;
  localparam logic [11:0] STATUS = 12'h010;
  localparam logic [11:0] CTRL = 12'h014;
  localparam logic [11:0] ROTATE_QUANTUM = 12'h020;
  localparam logic [11:0] REPLAY_LIMIT = 12'h024;
  localparam logic [11:0] BI_PACK_TIMEOUT = 12'h028;
  localparam logic [11:0] FILTER_WAKE_DELAY = 12'h02C;
  localparam logic [11:0] STANDBY_IDLE = 12'h030;
  localparam logic [11:0] SLEEP_IDLE = 12'h034;
  localparam logic [11:0] ERR_STATUS = 12'h040;
  localparam logic [11:0] ERR_FIRST = 12'h044;
  localparam logic [11:0] ERR_ADDR_LO = 12'h048;
  localparam logic [11:0] ERR_ADDR_HI = 12'h04C;
  localparam logic [11:0] ERR_COUNT = 12'h050;
  localparam logic [11:0] CRC_COUNT = 12'h054;
  localparam logic [11:0] IRQ_ENABLE = 12'h060;
  localparam logic [11:0] IRQ_STATUS = 12'h064;
  localparam logic [11:0] MAP_BASE = 12'h100;
  localparam logic [11:0] LINK_DATA_FIRST = 12'h200;
  localparam logic [11:0] LINK_SLOTS = 12'h204;
  localparam logic [11:0] LINK_REPLAYED = 12'h208;
  localparam logic [11:0] LINK_SLEEP = 12'h20C;
  localparam logic [11:0] LINK_STANDBY = 12'h210;
  localparam logic [11:0] GROUP_ON = 12'h280;
  localparam logic [11:0] CYCLES = 12'h284;

  localparam logic [31:0] ID_VALUE = 32'h5346_5842;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [31:0] BUILD_VALUE = {8'd16, 8'd64, 8'd64, 4'd1, 4'd2};
  localparam logic [31:0] CTRL_RESET = 32'h0000_0001;
  localparam logic [31:0] IRQ_ENABLE_RESET = 32'h0000_00F0;

  typedef struct {
    logic [11:0] offset;
    logic [31:0] reset_value;
    logic [31:0] mask;  // writable bits
  } rw_reg_t;

  localparam int RW_REGS = 8;
  rw_reg_t rw_regs[RW_REGS];

  initial begin
    rw_regs[0] = '{CTRL, CTRL_RESET, 32'h0000_FF01};
    rw_regs[1] = '{ROTATE_QUANTUM, 32'd1, 32'h0000_FFFF};
    rw_regs[2] = '{REPLAY_LIMIT, 32'd8, 32'h0000_00FF};
    rw_regs[3] = '{BI_PACK_TIMEOUT, 32'd16, 32'h0000_00FF};
    rw_regs[4] = '{FILTER_WAKE_DELAY, 32'd8, 32'h0000_00FF};
    rw_regs[5] = '{STANDBY_IDLE, 32'd64, 32'h0000_FFFF};
    rw_regs[6] = '{SLEEP_IDLE, 32'd1024, 32'h0000_FFFF};
    rw_regs[7] = '{IRQ_ENABLE, IRQ_ENABLE_RESET, 32'h0000_01FE};
  end

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  logic                  rst_platform = 1'b1;
  socket_t               socket_id = 2'd1;

  logic                  psel = 1'b0;
  logic                  penable = 1'b0;
  logic                  pwrite = 1'b0;
  logic      [     11:0] paddr = '0;
  logic      [     31:0] pwdata = '0;
  logic      [     31:0] prdata;
  logic                  pready;
  logic                  pslverr;

  logic                  filter_ready = 1'b0;
  logic      [LINKS-1:0] link_up = '0;
  logic      [LINKS-1:0] link_fatal = '0;
  logic      [LINKS-1:0] link_data_first = '0;
  logic      [LINKS-1:0] link_slot = '0;
  logic      [LINKS-1:0] link_replayed = '0;
  pm_state_e             link_pm              [LINKS];
  logic      [     31:0] link_sleep_cycles    [LINKS];
  logic      [     31:0] link_standby_cycles  [LINKS];
  logic      [     31:0] group_on_cycles = '0;
  logic      [     31:0] cycles = '0;
  logic                  irq;

  // ERROR EVENT PORTS
  // One slot per event port element of the duo bridge, in source order: the
  // fabric port's request decode and dropped beat, then the error conditions
  // of the outbound tracker, the inbound tracker, the export snoop engine,
  // the filter and link 0.
  localparam int FP_EVENTS = 2;
  localparam int OT_EVENTS = 6;
  localparam int IT_EVENTS = 6;
  localparam int XS_EVENTS = 5;
  localparam int FILTER_EVENTS = 3;
  localparam int LINK_EVENTS = 3;
  localparam int SLOT_FP_REQUEST = 0;
  localparam int SLOT_FP_BEAT = 1;
  localparam int SLOT_OT = FP_EVENTS;
  localparam int SLOT_IT = SLOT_OT + OT_EVENTS;
  localparam int SLOT_XS = SLOT_IT + IT_EVENTS;
  localparam int SLOT_FILTER = SLOT_XS + XS_EVENTS;
  localparam int SLOT_LINK0 = SLOT_FILTER + FILTER_EVENTS;
  localparam int EVENTS = SLOT_LINK0 + LINKS * LINK_EVENTS;

  // link error conditions, in the order of the link's event port
  localparam int LINK_EVENT_REPLAY_LIMIT = 0;
  localparam int LINK_EVENT_DOWN = 1;
  localparam int LINK_EVENT_CRC = 2;

  err_event_t events[EVENTS];
  err_event_t err_fp[FP_EVENTS];
  err_event_t err_ot[OT_EVENTS];
  err_event_t err_it[IT_EVENTS];
  err_event_t err_xs[XS_EVENTS];
  err_event_t err_filter[FILTER_EVENTS];
  err_event_t err_link[LINKS*LINK_EVENTS];

  initial begin
    for (int e = 0; e < EVENTS; e++) begin
      events[e] = '0;
    end
  end

  always_comb begin
    err_fp[0] = events[SLOT_FP_REQUEST];
    err_fp[1] = events[SLOT_FP_BEAT];
    for (int e = 0; e < OT_EVENTS; e++) err_ot[e] = events[SLOT_OT+e];
    for (int e = 0; e < IT_EVENTS; e++) err_it[e] = events[SLOT_IT+e];
    for (int e = 0; e < XS_EVENTS; e++) err_xs[e] = events[SLOT_XS+e];
    for (int e = 0; e < FILTER_EVENTS; e++) err_filter[e] = events[SLOT_FILTER+e];
    for (int e = 0; e < LINKS * LINK_EVENTS; e++) err_link[e] = events[SLOT_LINK0+e];
  end

  function automatic err_source_e slot_source(int slot);
    if (slot < SLOT_OT) return SRC_FABRIC_PORT;
    if (slot < SLOT_IT) return SRC_OUT_TRACKER;
    if (slot < SLOT_XS) return SRC_IN_TRACKER;
    if (slot < SLOT_FILTER) return SRC_EXPORT;
    if (slot < SLOT_LINK0) return SRC_FILTER;
    return err_source_e'(int'(SRC_LINK0) + (slot - SLOT_LINK0) / LINK_EVENTS);
  endfunction

  always #5 clk = !clk;

  sfx_cfg_if cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );

  sfx_cfg #(
      .SOCKETS      (SOCKETS),
      .FP_EVENTS    (FP_EVENTS),
      .OT_EVENTS    (OT_EVENTS),
      .IT_EVENTS    (IT_EVENTS),
      .XS_EVENTS    (XS_EVENTS),
      .FILTER_EVENTS(FILTER_EVENTS),
      .LINK_EVENTS  (LINK_EVENTS)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .rst_platform       (rst_platform),
      .socket_id          (socket_id),
      .apb_psel           (psel),
      .apb_penable        (penable),
      .apb_pwrite         (pwrite),
      .apb_paddr          (paddr),
      .apb_pwdata         (pwdata),
      .apb_prdata         (prdata),
      .apb_pready         (pready),
      .apb_pslverr        (pslverr),
      .cfg                (cfg.cfg),
      .filter_ready       (filter_ready),
      .link_up            (link_up),
      .link_fatal         (link_fatal),
      .link_data_first    (link_data_first),
      .link_slot          (link_slot),
      .link_replayed      (link_replayed),
      .link_pm            (link_pm),
      .link_sleep_cycles  (link_sleep_cycles),
      .link_standby_cycles(link_standby_cycles),
      .group_on_cycles    (group_on_cycles),
      .cycles             (cycles),
      .err_fp             (err_fp),
      .err_ot             (err_ot),
      .err_it             (err_it),
      .err_xs             (err_xs),
      .err_filter         (err_filter),
      .err_link           (err_link),
      .irq                (irq)
  );

  bind sfx_cfg sfx_cfg_chk #(
      .LINKS        (LINKS),
      .FP_EVENTS    (FP_EVENTS),
      .OT_EVENTS    (OT_EVENTS),
      .IT_EVENTS    (IT_EVENTS),
      .XS_EVENTS    (XS_EVENTS),
      .FILTER_EVENTS(FILTER_EVENTS),
      .LINK_EVENTS  (LINK_EVENTS)
  ) u_cfg_chk (
      .clk            (clk),
      .rst_n          (rst_n),
      .apb_psel       (apb_psel),
      .apb_penable    (apb_penable),
      .apb_pready     (apb_pready),
      .apb_pslverr    (apb_pslverr),
      .irq            (irq),
      .isolated       (isolated_q),
      .link_up        (link_up),
      .link_fatal     (link_fatal),
      .link_pm        (link_pm),
      .link_slot      (link_slot),
      .link_data_first(link_data_first),
      .link_replayed  (link_replayed),
      .err_fp         (err_fp),
      .err_ot         (err_ot),
      .err_it         (err_it),
      .err_xs         (err_xs),
      .err_filter     (err_filter),
      .err_link       (err_link)
  );

  // ---------------------------------------------------------------------------
  // WATCHDOG AND CHECKS
  // ---------------------------------------------------------------------------
  int unsigned cycle = 0;
  int unsigned errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog: test did not end within %0d cycles", WATCHDOG);
    end
  end

  task automatic check(string what, logic [63:0] got, logic [63:0] expected);
    if (got !== expected) begin
      errors++;
      $display("ERROR %s: got %h, expected %h", what, got, expected);
    end
  endtask

  // ---------------------------------------------------------------------------
  // APB DRIVER
  // ---------------------------------------------------------------------------
  // Called at a falling edge, returns at a falling edge.
  task automatic apb_access(input logic write, input logic [11:0] addr, input logic [31:0] data,
                            output logic [31:0] read_value, output logic error);
    int waits = 0;

    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    while (!pready) begin
      waits++;
      @(negedge clk);
    end
    if (waits > MAX_WAIT_STATES) begin
      errors++;
      $display("ERROR access to %h took %0d wait states", addr, waits);
    end
    read_value = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data);
    logic [31:0] unused;
    logic error;
    apb_access(1'b1, addr, data, unused, error);
    check($sformatf("PSLVERR on write to %h", addr), 64'(error), 64'(0));
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data);
    logic error;
    apb_access(1'b0, addr, '0, data, error);
    check($sformatf("PSLVERR on read of %h", addr), 64'(error), 64'(0));
  endtask

  task automatic expect_read(string what, logic [11:0] addr, logic [31:0] expected);
    logic [31:0] data;
    apb_read(addr, data);
    check(what, 64'(data), 64'(expected));
  endtask

  // ---------------------------------------------------------------------------
  // RESET AND ERROR EVENTS
  // ---------------------------------------------------------------------------
  task automatic apply_reset(logic platform);
    @(negedge clk);
    rst_n = 1'b0;
    rst_platform = platform;
    repeat (4) begin
      @(negedge clk);
      check("PREADY in reset", 64'(pready), 64'(0));
    end
    rst_n = 1'b1;
  endtask

  task automatic pulse_events(err_event_t fp, err_event_t ot, err_event_t it, err_event_t xs,
                              err_event_t filter, err_event_t link0);
    events[SLOT_FP_REQUEST] = fp;
    events[SLOT_OT] = ot;
    events[SLOT_IT] = it;
    events[SLOT_XS] = xs;
    events[SLOT_FILTER] = filter;
    events[SLOT_LINK0] = link0;
    @(negedge clk);
    for (int e = 0; e < EVENTS; e++) begin
      events[e] = '0;
    end
    repeat (3) @(negedge clk);
  endtask

  function automatic err_event_t make_event(err_code_e code, err_source_e source, line_addr_t addr);
    err_event_t event_out;
    event_out.valid  = 1'b1;
    event_out.code   = code;
    event_out.source = source;
    event_out.addr   = addr;
    return event_out;
  endfunction

  function automatic logic [31:0] err_bit(err_code_e code);
    return 32'(1) << code;
  endfunction

  function automatic logic [31:0] first_word(err_code_e code, err_source_e source);
    return 32'h8000_0000 | (32'(source) << 8) | 32'(code);
  endfunction

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  task automatic test_reset_values();
    expect_read("ID", ID, ID_VALUE);
    expect_read("VERSION", VERSION, VERSION_VALUE);
    expect_read("BUILD", BUILD, BUILD_VALUE);
    expect_read("SOCKET", SOCKET, 32'(socket_id));
    expect_read("STATUS", STATUS, 32'h0);
    for (int i = 0; i < RW_REGS; i++) begin
      expect_read($sformatf("reset value at %h", rw_regs[i].offset), rw_regs[i].offset,
                  rw_regs[i].reset_value);
    end
    expect_read("ERR_STATUS", ERR_STATUS, 32'h0);
    expect_read("ERR_FIRST", ERR_FIRST, 32'h0);
    expect_read("ERR_ADDR_LO", ERR_ADDR_LO, 32'h0);
    expect_read("ERR_ADDR_HI", ERR_ADDR_HI, 32'h0);
    expect_read("ERR_COUNT", ERR_COUNT, 32'h0);
    expect_read("CRC_COUNT", CRC_COUNT, 32'h0);
    expect_read("IRQ_STATUS", IRQ_STATUS, 32'h0);
    for (int r = 0; r < ADDR_RANGES; r++) begin
      expect_read($sformatf("range %0d BASE", r), MAP_BASE + 12'(16 * r), 32'h0);
      expect_read($sformatf("range %0d LIMIT", r), MAP_BASE + 12'(16 * r + 4), 32'h0);
      expect_read($sformatf("range %0d ATTR", r), MAP_BASE + 12'(16 * r + 8), 32'h0);
    end
    check("irq", 64'(irq), 64'(0));

    // status inputs
    filter_ready = 1'b1;
    link_up = '1;
    @(negedge clk);
    expect_read("STATUS ready and up", STATUS, 32'h0000_0011);
    link_fatal = '1;
    @(negedge clk);
    expect_read("STATUS fatal", STATUS, 32'h0000_0111);
  endtask

  task automatic test_rw_fields();
    logic [31:0] value;

    for (int i = 0; i < RW_REGS; i++) begin
      for (int pattern = 0; pattern < 4; pattern++) begin
        case (pattern)
          0: value = 32'hFFFF_FFFF;
          1: value = 32'h0000_0000;
          2: value = 32'hA5A5_A5A5;
          default: value = $urandom();
        endcase
        apb_write(rw_regs[i].offset, value);
        expect_read($sformatf("RW %h after writing %h", rw_regs[i].offset, value),
                    rw_regs[i].offset, value & rw_regs[i].mask);
      end
    end

    // fields seen by the units
    apb_write(CTRL, 32'h0000_5A01);
    apb_write(ROTATE_QUANTUM, 32'd1234);
    apb_write(REPLAY_LIMIT, 32'd3);
    apb_write(BI_PACK_TIMEOUT, 32'd77);
    apb_write(FILTER_WAKE_DELAY, 32'd5);
    apb_write(STANDBY_IDLE, 32'd300);
    apb_write(SLEEP_IDLE, 32'd40000);
    check("cfg.pm_enable", 64'(cfg.pm_enable), 64'(1));
    check("cfg.group_force_on", 64'(cfg.group_force_on), 64'(8'h5A));
    check("cfg.rotate_quantum", 64'(cfg.rotate_quantum), 64'(1234));
    check("cfg.replay_limit", 64'(cfg.replay_limit), 64'(3));
    check("cfg.bi_pack_timeout", 64'(cfg.bi_pack_timeout), 64'(77));
    check("cfg.filter_wake_delay", 64'(cfg.filter_wake_delay), 64'(5));
    check("cfg.standby_idle", 64'(cfg.standby_idle), 64'(300));
    check("cfg.sleep_idle", 64'(cfg.sleep_idle), 64'(40000));
    check("cfg.socket_id", 64'(cfg.socket_id), 64'(socket_id));
    check("cfg.isolated", 64'(cfg.isolated), 64'(0));

    // address map
    for (int r = 0; r < ADDR_RANGES; r++) begin
      logic [31:0] base = $urandom();
      logic [31:0] limit = $urandom();
      logic [31:0] attr = $urandom();
      apb_write(MAP_BASE + 12'(16 * r), base);
      apb_write(MAP_BASE + 12'(16 * r + 4), limit);
      apb_write(MAP_BASE + 12'(16 * r + 8), attr);
      expect_read($sformatf("range %0d BASE", r), MAP_BASE + 12'(16 * r), base & 32'h0FFF_FFFF);
      expect_read($sformatf("range %0d LIMIT", r), MAP_BASE + 12'(16 * r + 4),
                  limit & 32'h0FFF_FFFF);
      expect_read($sformatf("range %0d ATTR", r), MAP_BASE + 12'(16 * r + 8), attr & 32'h31);
      check($sformatf("cfg range %0d base", r), 64'(cfg.addr_map[r].base), 64'(base[27:0]));
      check($sformatf("cfg range %0d limit", r), 64'(cfg.addr_map[r].limit), 64'(limit[27:0]));
      check($sformatf("cfg range %0d valid", r), 64'(cfg.addr_map[r].valid), 64'(attr[0]));
      check($sformatf("cfg range %0d home", r), 64'(cfg.addr_map[r].home), 64'(attr[5:4]));
    end

    // read-only registers ignore writes without an error
    apb_write(ID, 32'h0);
    apb_write(BUILD, 32'h0);
    apb_write(ERR_FIRST, 32'hFFFF_FFFF);
    apb_write(ERR_COUNT, 32'hFFFF_FFFF);
    expect_read("ID after write", ID, ID_VALUE);
    expect_read("BUILD after write", BUILD, BUILD_VALUE);
    expect_read("ERR_FIRST after write", ERR_FIRST, 32'h0);
    expect_read("ERR_COUNT after write", ERR_COUNT, 32'h0);
  endtask

  task automatic test_unmapped();
    logic [11:0] offsets[$] = '{
        12'h018,
        12'h01C,
        12'h038,
        12'h03C,
        12'h058,
        12'h05C,
        12'h068,
        12'h0FC,
        12'h10C,
        12'h17C,
        12'h180,
        12'h214,
        12'h218,
        12'h21C,
        12'h220,
        12'h22C,
        12'h240,
        12'h27C,
        12'h288,
        12'hFFC,
        12'h001,
        12'h022,
        12'h102
    };
    logic [31:0] data;
    logic error;

    foreach (offsets[i]) begin
      apb_access(1'b0, offsets[i], '0, data, error);
      check($sformatf("PSLVERR on read of %h", offsets[i]), 64'(error), 64'(1));
      apb_access(1'b1, offsets[i], 32'hFFFF_FFFF, data, error);
      check($sformatf("PSLVERR on write to %h", offsets[i]), 64'(error), 64'(1));
    end

    // the failed writes changed nothing
    for (int i = 0; i < RW_REGS; i++) begin
      expect_read($sformatf("%h after unmapped writes", rw_regs[i].offset), rw_regs[i].offset,
                  rw_regs[i].reset_value);
    end
    expect_read("range 0 BASE after unmapped writes", MAP_BASE, 32'h0);
  endtask

  task automatic test_err_log();
    line_addr_t addr_a = 42'h2AB_CDEF_0123;
    line_addr_t addr_b = 42'h155_0000_4567;
    err_event_t none = '0;

    // one event
    pulse_events(none, make_event(ERR_NO_ENTRY, SRC_OUT_TRACKER, addr_a), none, none, none, none);
    expect_read("ERR_STATUS one", ERR_STATUS, err_bit(ERR_NO_ENTRY));
    expect_read("IRQ_STATUS one", IRQ_STATUS, err_bit(ERR_NO_ENTRY));
    expect_read("ERR_FIRST one", ERR_FIRST, first_word(ERR_NO_ENTRY, SRC_OUT_TRACKER));
    expect_read("ERR_ADDR_LO one", ERR_ADDR_LO, addr_a[31:0]);
    expect_read("ERR_ADDR_HI one", ERR_ADDR_HI, 32'(addr_a[41:32]));
    expect_read("ERR_COUNT one", ERR_COUNT, 32'd1);
    expect_read("CRC_COUNT one", CRC_COUNT, 32'd0);
    check("irq one", 64'(irq), 64'(1));

    // later events are counted and sticky, the first error stays
    pulse_events(make_event(ERR_UNMAPPED, SRC_FABRIC_PORT, addr_b), none, none, none, none,
                 make_event(ERR_CRC, SRC_LINK0, '0));
    expect_read("ERR_STATUS three", ERR_STATUS, err_bit(ERR_NO_ENTRY) | err_bit(ERR_UNMAPPED
                ) | err_bit(ERR_CRC));
    expect_read("ERR_FIRST kept", ERR_FIRST, first_word(ERR_NO_ENTRY, SRC_OUT_TRACKER));
    expect_read("ERR_ADDR_LO kept", ERR_ADDR_LO, addr_a[31:0]);
    expect_read("ERR_COUNT without CRC", ERR_COUNT, 32'd2);
    expect_read("CRC_COUNT three", CRC_COUNT, 32'd1);

    // clearing one bit keeps the first error
    apb_write(ERR_STATUS, err_bit(ERR_NO_ENTRY));
    expect_read("ERR_STATUS after W1C", ERR_STATUS, err_bit(ERR_UNMAPPED) | err_bit(ERR_CRC));
    expect_read("ERR_FIRST after W1C", ERR_FIRST, first_word(ERR_NO_ENTRY, SRC_OUT_TRACKER));
    apb_write(ERR_STATUS, 32'h0);
    expect_read("ERR_STATUS after zero write", ERR_STATUS, err_bit(ERR_UNMAPPED) | err_bit(ERR_CRC
                ));
    check("irq after W1C, remaining codes not enabled", 64'(irq), 64'(0));

    // clearing every bit re-arms the log
    apb_write(ERR_STATUS, 32'hFFFF_FFFF);
    expect_read("ERR_STATUS cleared", ERR_STATUS, 32'h0);
    expect_read("ERR_FIRST re-armed", ERR_FIRST, 32'h0);
    expect_read("ERR_COUNT kept", ERR_COUNT, 32'd2);
    check("irq cleared", 64'(irq), 64'(0));

    // a CRC error alone is counted and sticky, never the first error
    pulse_events(none, none, none, none, none, make_event(ERR_CRC, SRC_LINK0, addr_a));
    expect_read("ERR_FIRST after CRC only", ERR_FIRST, 32'h0);
    expect_read("ERR_STATUS after CRC only", ERR_STATUS, err_bit(ERR_CRC));
    expect_read("CRC_COUNT after CRC only", CRC_COUNT, 32'd2);
    expect_read("ERR_COUNT after CRC only", ERR_COUNT, 32'd2);

    // same cycle: the lowest source wins
    pulse_events(none, none, make_event(ERR_NOT_HOME, SRC_IN_TRACKER, addr_b), none, make_event(
                 ERR_NO_ENTRY, SRC_FILTER, addr_a), make_event(ERR_CRC, SRC_LINK0, addr_a));
    expect_read("ERR_FIRST same cycle", ERR_FIRST, first_word(ERR_NOT_HOME, SRC_IN_TRACKER));
    expect_read("ERR_ADDR_LO same cycle", ERR_ADDR_LO, addr_b[31:0]);
    expect_read("ERR_ADDR_HI same cycle", ERR_ADDR_HI, 32'(addr_b[41:32]));
    expect_read("ERR_COUNT four", ERR_COUNT, 32'd4);
    expect_read("CRC_COUNT three", CRC_COUNT, 32'd3);

    // two CRC errors in one cycle count twice
    pulse_events(none, none, none, make_event(ERR_CRC, SRC_EXPORT, '0), none, make_event(
                 ERR_CRC, SRC_LINK0, '0));
    expect_read("CRC_COUNT five", CRC_COUNT, 32'd5);
    expect_read("ERR_COUNT still four", ERR_COUNT, 32'd4);

    // an event without valid is ignored whatever its code
    pulse_events(none, none, none, none, none,
                 '{valid: 1'b0, code: ERR_CRC, source: SRC_LINK0, addr: addr_a});
    expect_read("CRC_COUNT after invalid event", CRC_COUNT, 32'd5);
    expect_read("ERR_COUNT after invalid event", ERR_COUNT, 32'd4);

    // interrupt enables
    apb_write(IRQ_ENABLE, 32'h0);
    check("irq masked", 64'(irq), 64'(0));
    apb_write(IRQ_ENABLE, err_bit(ERR_CRC));
    check("irq on CRC", 64'(irq), 64'(1));
    apb_write(IRQ_ENABLE, err_bit(ERR_REMOTE_ERROR));
    check("irq on remote error", 64'(irq), 64'(0));
    pulse_events(none, make_event(ERR_REMOTE_ERROR, SRC_OUT_TRACKER, addr_a), none, none, none,
                 none);
    check("irq after remote error", 64'(irq), 64'(1));
    expect_read("IRQ_STATUS enabled only", IRQ_STATUS, err_bit(ERR_REMOTE_ERROR));
  endtask

  task automatic expect_isolated(logic isolated, string what);
    logic [31:0] data;
    // the first cycle after reset has passed, the second has started
    @(negedge clk);
    check({what, ": irq"}, 64'(irq), 64'(isolated));
    check({what, ": cfg.isolated"}, 64'(cfg.isolated), 64'(isolated));
    apb_read(STATUS, data);
    check({what, ": STATUS.isolated"}, 64'(data[1]), 64'(isolated));
    expect_read({what, ": ERR_STATUS"}, ERR_STATUS, isolated ? err_bit(ERR_ISOLATED) : 32'h0);
    expect_read({what, ": ERR_FIRST"}, ERR_FIRST, isolated ? first_word(ERR_ISOLATED, SRC_POWER
                ) : 32'h0);
    expect_read({what, ": ERR_COUNT"}, ERR_COUNT, isolated ? 32'd1 : 32'd0);
  endtask

  task automatic test_isolation();
    expect_isolated(1'b0, "platform reset");

    apply_reset(1'b0);
    check("irq in the first cycle", 64'(irq), 64'(0));
    expect_isolated(1'b1, "bridge reset");

    // clearing the log leaves the bridge isolated
    apb_write(ERR_STATUS, 32'hFFFF_FFFF);
    expect_read("ERR_STATUS cleared", ERR_STATUS, 32'h0);
    expect_read("STATUS still isolated", STATUS, 32'h0000_0002);
    check("cfg.isolated still set", 64'(cfg.isolated), 64'(1));

    // configuration is reset with the bridge
    apb_write(ROTATE_QUANTUM, 32'd7);
    apply_reset(1'b0);
    expect_isolated(1'b1, "second bridge reset");
    expect_read("ROTATE_QUANTUM after bridge reset", ROTATE_QUANTUM, 32'd1);

    apply_reset(1'b1);
    expect_isolated(1'b0, "platform reset after isolation");
  endtask

  task automatic test_first_cycle();
    logic [31:0] data;
    logic error;
    int waits;

    // an access held through reset completes only after it
    @(negedge clk);
    rst_n = 1'b0;
    rst_platform = 1'b1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = ROTATE_QUANTUM;
    @(negedge clk);
    penable = 1'b1;
    repeat (5) begin
      @(negedge clk);
      check("PREADY in reset with an access pending", 64'(pready), 64'(0));
    end
    rst_n = 1'b1;
    waits = 0;
    @(negedge clk);
    while (!pready) begin
      waits++;
      @(negedge clk);
    end
    check("wait states after reset", 64'(waits <= MAX_WAIT_STATES), 64'(1));
    check("read held through reset", 64'(prdata), 64'(1));
    check("PSLVERR held through reset", 64'(pslverr), 64'(0));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;

    // reset arriving in the cycle that would answer an access
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = ID;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    check("PREADY before reset", 64'(pready), 64'(1));
    rst_n = 1'b0;
    #1;
    check("PREADY as reset asserts", 64'(pready), 64'(0));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    rst_n = 1'b1;

    // setup phase in the first cycle after reset
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    apb_write(REPLAY_LIMIT, 32'h21);
    expect_read("REPLAY_LIMIT written after reset", REPLAY_LIMIT, 32'h21);

    // unmapped access in the first cycle after reset
    apply_reset(1'b1);
    apb_access(1'b0, 12'h220, '0, data, error);
    check("PSLVERR in the first cycle after reset", 64'(error), 64'(1));
    expect_read("REPLAY_LIMIT reset", REPLAY_LIMIT, 32'd8);
  endtask

  typedef struct {
    string name;
    logic [11:0] offset;
    logic [31:0] reset_value;
    logic [31:0] writable;  // RW bits
  } reg_t;

  // Reference of the error log, written from the register table: every valid
  // event sets its sticky bit, CRC errors count only in CRC_COUNT, the others
  // in ERR_COUNT, and the first non-CRC error since the log was cleared is
  // captured from the lowest source of its cycle. Two errors of one source in
  // one cycle leave the choice between them free.
  logic [31:0] model_status;
  logic [31:0] model_count;
  logic [31:0] model_crc;
  logic model_first_valid;
  err_event_t model_first_options[$];

  task automatic model_clear_all();
    model_status = '0;
    model_first_valid = 1'b0;
    model_first_options.delete();
  endtask

  task automatic model_cycle(err_event_t cycle_events[EVENTS]);
    int lowest = 16;
    for (int e = 0; e < EVENTS; e++) begin
      if (!cycle_events[e].valid) continue;
      model_status |= err_bit(cycle_events[e].code);
      if (cycle_events[e].code == ERR_CRC) begin
        if (model_crc != '1) model_crc++;
      end else begin
        if (model_count != '1) model_count++;
        if (int'(cycle_events[e].source) < lowest) lowest = int'(cycle_events[e].source);
      end
    end
    if (!model_first_valid && lowest < 16) begin
      model_first_valid = 1'b1;
      for (int e = 0; e < EVENTS; e++) begin
        if (cycle_events[e].valid && cycle_events[e].code != ERR_CRC &&
            int'(cycle_events[e].source) == lowest) begin
          model_first_options.push_back(cycle_events[e]);
        end
      end
    end
  endtask

  task automatic check_log(string what);
    logic [31:0] first;
    logic [31:0] low;
    logic [31:0] high;
    logic matched;
    expect_read({what, ": ERR_STATUS"}, ERR_STATUS, model_status);
    expect_read({what, ": ERR_COUNT"}, ERR_COUNT, model_count);
    expect_read({what, ": CRC_COUNT"}, CRC_COUNT, model_crc);
    expect_read({what, ": IRQ_STATUS"}, IRQ_STATUS, model_status & IRQ_ENABLE_RESET);
    check({what, ": irq"}, 64'(irq), 64'((model_status & IRQ_ENABLE_RESET) != 0));
    apb_read(ERR_FIRST, first);
    apb_read(ERR_ADDR_LO, low);
    apb_read(ERR_ADDR_HI, high);
    if (!model_first_valid) begin
      check({what, ": ERR_FIRST empty"}, 64'(first), 64'(0));
      return;
    end
    matched = 1'b0;
    foreach (model_first_options[i]) begin
      if (first == first_word(
              model_first_options[i].code, model_first_options[i].source
          ) && low == model_first_options[i].addr[31:0] &&
              high == 32'(model_first_options[i].addr[LINE_W-1:32])) begin
        matched = 1'b1;
      end
    end
    if (!matched) begin
      errors++;
      $display("ERROR %s: ERR_FIRST %h, line %h not among the %0d errors of the lowest source",
               what, first, {high[9:0], low}, model_first_options.size());
    end
  endtask

  // Drives one set of events for one cycle and feeds it to the reference.
  task automatic drive_cycle(err_event_t cycle_events[EVENTS]);
    for (int e = 0; e < EVENTS; e++) begin
      events[e] = cycle_events[e];
    end
    model_cycle(cycle_events);
    @(negedge clk);
    for (int e = 0; e < EVENTS; e++) begin
      events[e] = '0;
    end
  endtask

  // Code of each event port element as the bridge's units raise it: the
  // outbound tracker's last two conditions are remote errors, the inbound
  // tracker's first a request for a line not homed here, and a link reports
  // the replay limit, the link going down and CRC errors in that order.
  function automatic err_code_e slot_code(int slot);
    if (slot == SLOT_FP_REQUEST) return ERR_UNMAPPED;
    if (slot >= SLOT_OT + OT_EVENTS - 2 && slot < SLOT_IT) return ERR_REMOTE_ERROR;
    if (slot == SLOT_IT) return ERR_NOT_HOME;
    if (slot >= SLOT_LINK0) begin
      case ((slot - SLOT_LINK0) % LINK_EVENTS)
        LINK_EVENT_REPLAY_LIMIT: return ERR_REPLAY_LIMIT;
        LINK_EVENT_DOWN: return ERR_LINK_DOWN;
        default: return ERR_CRC;
      endcase
    end
    return ERR_NO_ENTRY;
  endfunction

  function automatic err_event_t random_event(int slot);
    err_code_e code;
    code = slot_code(slot);
    if (slot == SLOT_FP_REQUEST && $urandom_range(1) != 0) code = ERR_NO_ENTRY;
    // a link event carries no line address
    return make_event(
        code, slot_source(slot), slot >= SLOT_LINK0 ? '0 : line_addr_t'({$urandom(), $urandom()})
    );
  endfunction

  function automatic err_event_t table_event(int slot, line_addr_t addr);
    return make_event(slot_code(slot), slot_source(slot), slot >= SLOT_LINK0 ? '0 : addr);
  endfunction

  task automatic clear_events(output err_event_t cycle_events[EVENTS]);
    for (int e = 0; e < EVENTS; e++) cycle_events[e] = '0;
  endtask

  task automatic test_simultaneous_errors();
    err_event_t cycle_events[EVENTS];
    line_addr_t addr[EVENTS];

    model_clear_all();
    model_count = '0;
    model_crc   = '0;
    for (int e = 0; e < EVENTS; e++) begin
      addr[e] = line_addr_t'({$urandom(), $urandom()});
    end

    // every event port element at once: 25 events, of which the link's CRC
    // error is the only one left out of ERR_COUNT
    for (int e = 0; e < EVENTS; e++) cycle_events[e] = table_event(e, addr[e]);
    drive_cycle(cycle_events);
    repeat (3) @(negedge clk);
    check_log("all ports in one cycle");
    check("all ports: ERR_COUNT from the table", 64'(model_count), 64'(24));
    check("all ports: CRC_COUNT from the table", 64'(model_crc), 64'(1));
    check("all ports: sticky bits from the table", 64'(model_status), 64'(32'h0000_017E));

    // the fabric port's two events, alone, twice in a row
    apb_write(ERR_STATUS, 32'hFFFF_FFFF);
    model_clear_all();
    clear_events(cycle_events);
    cycle_events[SLOT_FP_REQUEST] = make_event(ERR_NO_ENTRY, SRC_FABRIC_PORT, addr[6]);
    cycle_events[SLOT_FP_BEAT] = make_event(ERR_NO_ENTRY, SRC_FABRIC_PORT, addr[0]);
    drive_cycle(cycle_events);
    drive_cycle(cycle_events);
    repeat (3) @(negedge clk);
    check_log("fabric port request and beat");
    check("fabric port: ERR_COUNT from the table", 64'(model_count), 64'(28));

    // a link error in the cycle of a unit error, and a later lower source
    apb_write(ERR_STATUS, 32'hFFFF_FFFF);
    model_clear_all();
    clear_events(cycle_events);
    cycle_events[SLOT_FILTER] = make_event(ERR_NO_ENTRY, SRC_FILTER, addr[1]);
    cycle_events[SLOT_LINK0+LINK_EVENT_DOWN] = make_event(ERR_LINK_DOWN, SRC_LINK0, '0);
    drive_cycle(cycle_events);
    clear_events(cycle_events);
    cycle_events[SLOT_FP_REQUEST] = make_event(ERR_UNMAPPED, SRC_FABRIC_PORT, addr[2]);
    drive_cycle(cycle_events);
    repeat (3) @(negedge clk);
    check_log("filter and link, then fabric port");

    // random bursts, events in back-to-back cycles
    for (int burst = 0; burst < 40; burst++) begin
      apb_write(ERR_STATUS, 32'hFFFF_FFFF);
      model_clear_all();
      repeat ($urandom_range(
          1, 12
      )) begin
        for (int e = 0; e < EVENTS; e++) begin
          cycle_events[e] = ($urandom_range(99) < 40) ? random_event(e) : '0;
        end
        drive_cycle(cycle_events);
      end
      repeat (3) @(negedge clk);
      check_log($sformatf("burst %0d", burst));
    end
  endtask

  // Every unit alone raises all of its conditions in one cycle. The figures
  // per unit come from the error table: the number of its conditions, the
  // codes they carry, and ERR_CRC counted apart.
  task automatic test_one_source_errors();
    err_event_t cycle_events[EVENTS];
    int first_slot[6] = '{SLOT_FP_REQUEST, SLOT_OT, SLOT_IT, SLOT_XS, SLOT_FILTER, SLOT_LINK0};
    int slots[6] = '{FP_EVENTS, OT_EVENTS, IT_EVENTS, XS_EVENTS, FILTER_EVENTS, LINK_EVENTS};
    int table_count[6] = '{2, 6, 6, 5, 3, 2};
    int table_crc[6] = '{0, 0, 0, 0, 0, 1};
    logic [31:0] table_bits[6] = '{32'h042, 32'h140, 32'h044, 32'h040, 32'h040, 32'h038};
    logic [31:0] count_before;
    logic [31:0] crc_before;
    logic [31:0] first;

    model_clear_all();
    model_count = '0;
    model_crc   = '0;
    for (int u = 0; u < 6; u++) begin
      apb_write(ERR_STATUS, 32'hFFFF_FFFF);
      model_clear_all();
      count_before = model_count;
      crc_before   = model_crc;
      clear_events(cycle_events);
      for (int e = 0; e < slots[u]; e++) begin
        cycle_events[first_slot[u]+e] =
            table_event(first_slot[u] + e, line_addr_t'({$urandom(), $urandom()}));
      end
      drive_cycle(cycle_events);
      repeat (3) @(negedge clk);
      check_log($sformatf("source %0d alone", int'(slot_source(first_slot[u]))));
      check($sformatf("source %0d: ERR_COUNT step from the table", u),
            64'(model_count - count_before), 64'(table_count[u]));
      check($sformatf("source %0d: CRC_COUNT step from the table", u), 64'(model_crc - crc_before),
            64'(table_crc[u]));
      check($sformatf("source %0d: sticky bits from the table", u), 64'(model_status),
            64'(table_bits[u]));
      apb_read(ERR_FIRST, first);
      check($sformatf("source %0d: ERR_FIRST source", u), 64'(first[11:8]), 64'(slot_source(
            first_slot[u])));
    end

    // one source over two cycles, then a lower source that comes too late
    apb_write(ERR_STATUS, 32'hFFFF_FFFF);
    model_clear_all();
    clear_events(cycle_events);
    cycle_events[SLOT_IT+1] = table_event(SLOT_IT + 1, line_addr_t'({$urandom(), $urandom()}));
    cycle_events[SLOT_IT+4] = table_event(SLOT_IT + 4, line_addr_t'({$urandom(), $urandom()}));
    drive_cycle(cycle_events);
    clear_events(cycle_events);
    cycle_events[SLOT_IT]   = table_event(SLOT_IT, line_addr_t'({$urandom(), $urandom()}));
    cycle_events[SLOT_IT+2] = table_event(SLOT_IT + 2, line_addr_t'({$urandom(), $urandom()}));
    cycle_events[SLOT_IT+5] = table_event(SLOT_IT + 5, line_addr_t'({$urandom(), $urandom()}));
    drive_cycle(cycle_events);
    clear_events(cycle_events);
    cycle_events[SLOT_FP_BEAT] = table_event(SLOT_FP_BEAT, line_addr_t'({$urandom(), $urandom()}));
    drive_cycle(cycle_events);
    repeat (3) @(negedge clk);
    check_log("inbound tracker over two cycles, then the fabric port");
    check("two cycles: sticky bits from the table", 64'(model_status), 64'(32'h044));

    // two sources with several conditions each, the higher one fuller
    apb_write(ERR_STATUS, 32'hFFFF_FFFF);
    model_clear_all();
    count_before = model_count;
    clear_events(cycle_events);
    for (int e = 0; e < XS_EVENTS; e++) begin
      cycle_events[SLOT_XS+e] = table_event(SLOT_XS + e, line_addr_t'({$urandom(), $urandom()}));
    end
    cycle_events[SLOT_OT+1] = table_event(SLOT_OT + 1, line_addr_t'({$urandom(), $urandom()}));
    cycle_events[SLOT_OT+4] = table_event(SLOT_OT + 4, line_addr_t'({$urandom(), $urandom()}));
    drive_cycle(cycle_events);
    repeat (3) @(negedge clk);
    check_log("outbound tracker and export snoop engine");
    check("two sources: ERR_COUNT step from the table", 64'(model_count - count_before), 64'(7));
    apb_read(ERR_FIRST, first);
    check("two sources: ERR_FIRST source", 64'(first[11:8]), 64'(SRC_OUT_TRACKER));
  endtask

  // Counting to 2^32 takes too long, so the counters are preloaded near
  // their limit. The events of one cycle are added exactly below the limit
  // and the sum stops at all ones.
  task automatic test_count_saturation();
    err_event_t cycle_events[EVENTS];

    model_clear_all();
    @(negedge clk);
    force u_dut.u_err_log.total_count = 32'hFFFF_FFF0;
    force u_dut.u_err_log.crc_count = 32'hFFFF_FFFE;
    @(negedge clk);
    release u_dut.u_err_log.total_count;
    release u_dut.u_err_log.crc_count;
    model_count = 32'hFFFF_FFF0;
    model_crc   = 32'hFFFF_FFFE;
    check_log("preloaded");

    // eleven events below the limit
    clear_events(cycle_events);
    for (int e = 0; e < OT_EVENTS; e++) cycle_events[SLOT_OT+e] = table_event(SLOT_OT + e, '0);
    for (int e = 0; e < XS_EVENTS; e++) cycle_events[SLOT_XS+e] = table_event(SLOT_XS + e, '0);
    cycle_events[SLOT_LINK0+LINK_EVENT_CRC] = table_event(SLOT_LINK0 + LINK_EVENT_CRC, '0);
    drive_cycle(cycle_events);
    repeat (3) @(negedge clk);
    check_log("eleven events and a CRC error near the limit");
    check("near the limit: ERR_COUNT from the table", 64'(model_count), 64'(32'hFFFF_FFFB));
    check("near the limit: CRC_COUNT from the table", 64'(model_crc), 64'(32'hFFFF_FFFF));

    // every port across the limit, twice
    for (int e = 0; e < EVENTS; e++) cycle_events[e] = table_event(e, '0);
    drive_cycle(cycle_events);
    drive_cycle(cycle_events);
    repeat (3) @(negedge clk);
    check_log("every port across the limit");
    check("saturated: ERR_COUNT from the table", 64'(model_count), 64'(32'hFFFF_FFFF));
    check("saturated: CRC_COUNT from the table", 64'(model_crc), 64'(32'hFFFF_FFFF));
  endtask

  task automatic test_register_map();
    reg_t regs[$];
    logic [31:0] patterns[4] = '{32'hFFFF_FFFF, 32'h0000_0000, 32'hA5A5_A5A5, 32'h5A5A_5A5A};
    logic [31:0] value;

    // the register table, duo build, socket strap 1, status inputs low
    regs.push_back('{"ID", ID, 32'h5346_5842, 32'h0});
    regs.push_back('{"VERSION", VERSION, 32'h0001_0000, 32'h0});
    regs.push_back('{"BUILD", BUILD, 32'h1040_4012, 32'h0});
    regs.push_back('{"SOCKET", SOCKET, 32'h1, 32'h0});
    regs.push_back('{"STATUS", STATUS, 32'h0, 32'h0});
    regs.push_back('{"CTRL", CTRL, 32'h1, 32'h0000_FF01});
    regs.push_back('{"ROTATE_QUANTUM", ROTATE_QUANTUM, 32'd1, 32'h0000_FFFF});
    regs.push_back('{"REPLAY_LIMIT", REPLAY_LIMIT, 32'd8, 32'h0000_00FF});
    regs.push_back('{"BI_PACK_TIMEOUT", BI_PACK_TIMEOUT, 32'd16, 32'h0000_00FF});
    regs.push_back('{"FILTER_WAKE_DELAY", FILTER_WAKE_DELAY, 32'd8, 32'h0000_00FF});
    regs.push_back('{"STANDBY_IDLE", STANDBY_IDLE, 32'd64, 32'h0000_FFFF});
    regs.push_back('{"SLEEP_IDLE", SLEEP_IDLE, 32'd1024, 32'h0000_FFFF});
    regs.push_back('{"ERR_STATUS", ERR_STATUS, 32'h0, 32'h0});
    regs.push_back('{"ERR_FIRST", ERR_FIRST, 32'h0, 32'h0});
    regs.push_back('{"ERR_ADDR_LO", ERR_ADDR_LO, 32'h0, 32'h0});
    regs.push_back('{"ERR_ADDR_HI", ERR_ADDR_HI, 32'h0, 32'h0});
    regs.push_back('{"ERR_COUNT", ERR_COUNT, 32'h0, 32'h0});
    regs.push_back('{"CRC_COUNT", CRC_COUNT, 32'h0, 32'h0});
    regs.push_back('{"IRQ_ENABLE", IRQ_ENABLE, 32'h0F0, 32'h0000_01FE});
    regs.push_back('{"IRQ_STATUS", IRQ_STATUS, 32'h0, 32'h0});
    for (int r = 0; r < ADDR_RANGES; r++) begin
      regs.push_back('{$sformatf("ADDR_BASE %0d", r), MAP_BASE + 12'(16 * r), 32'h0, 32'h0FFF_FFFF
                     });
      regs.push_back('{$sformatf("ADDR_LIMIT %0d", r), MAP_BASE + 12'(16 * r + 4), 32'h0,
                     32'h0FFF_FFFF});
      regs.push_back('{$sformatf("ADDR_ATTR %0d", r), MAP_BASE + 12'(16 * r + 8), 32'h0, 32'h31});
    end
    regs.push_back('{"LINK_DATA_FIRST 0", LINK_DATA_FIRST, 32'h0, 32'h0});
    regs.push_back('{"LINK_SLOTS 0", LINK_SLOTS, 32'h0, 32'h0});
    regs.push_back('{"LINK_REPLAYED 0", LINK_REPLAYED, 32'h0, 32'h0});
    regs.push_back('{"LINK_SLEEP 0", LINK_SLEEP, 32'h0, 32'h0});
    regs.push_back('{"LINK_STANDBY 0", LINK_STANDBY, 32'h0, 32'h0});
    regs.push_back('{"GROUP_ON", GROUP_ON, 32'h0, 32'h0});
    regs.push_back('{"CYCLES", CYCLES, 32'h0, 32'h0});

    // reset values
    foreach (regs[i]) begin
      expect_read({regs[i].name, " after reset"}, regs[i].offset, regs[i].reset_value);
    end

    // every writable field takes each pattern, read-only registers keep their value
    foreach (patterns[p]) begin
      foreach (regs[i]) begin
        apb_write(regs[i].offset, patterns[p]);
        value = (regs[i].reset_value & ~regs[i].writable) | (patterns[p] & regs[i].writable);
        expect_read($sformatf("%s after writing %h", regs[i].name, patterns[p]), regs[i].offset,
                    value);
        apb_write(regs[i].offset, regs[i].reset_value);
      end
    end

    // counters of the power manager are read through
    link_sleep_cycles[0] = 32'hDEAD_0001;
    link_standby_cycles[0] = 32'hBEEF_0002;
    group_on_cycles = 32'h1234_5678;
    cycles = 32'h8765_4321;
    link_pm[0] = PM_SLEEP;
    @(negedge clk);
    expect_read("LINK_SLEEP 0 input", LINK_SLEEP, 32'hDEAD_0001);
    expect_read("LINK_STANDBY 0 input", LINK_STANDBY, 32'hBEEF_0002);
    expect_read("GROUP_ON input", GROUP_ON, 32'h1234_5678);
    expect_read("CYCLES input", CYCLES, 32'h8765_4321);
    expect_read("STATUS link_pm sleep", STATUS, 32'h0002_0000);

    // link counters count their strobes, which come in flit slots of an
    // active link that is up
    link_pm[0] = PM_ACTIVE;
    link_up = '1;
    @(negedge clk);
    for (int c = 0; c < 20; c++) begin
      link_data_first[0] = c % 4 == 0;
      link_slot[0] = c % 2 == 0 || c == 7 || c >= 17;
      link_replayed[0] = c >= 17;
      @(negedge clk);
    end
    link_data_first = '0;
    link_slot = '0;
    link_replayed = '0;
    @(negedge clk);
    expect_read("LINK_DATA_FIRST 0 count", LINK_DATA_FIRST, 32'd5);
    expect_read("LINK_SLOTS 0 count", LINK_SLOTS, 32'd13);
    expect_read("LINK_REPLAYED 0 count", LINK_REPLAYED, 32'd3);
    apb_write(LINK_SLOTS, 32'h0);
    expect_read("LINK_SLOTS 0 after a write", LINK_SLOTS, 32'd13);

    // a reset restarts them
    apply_reset(1'b1);
    expect_read("LINK_DATA_FIRST 0 after reset", LINK_DATA_FIRST, 32'd0);
    expect_read("LINK_SLOTS 0 after reset", LINK_SLOTS, 32'd0);
    expect_read("LINK_REPLAYED 0 after reset", LINK_REPLAYED, 32'd0);
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    string name;

    for (int l = 0; l < LINKS; l++) begin
      link_pm[l] = PM_ACTIVE;
      link_sleep_cycles[l] = '0;
      link_standby_cycles[l] = '0;
    end
    if (!$value$plusargs("test=%s", name)) begin
      name = "reset_values";
    end
    void'($urandom(32'd2707));

    apply_reset(1'b1);

    case (name)
      "reset_values": test_reset_values();
      "rw_fields": test_rw_fields();
      "unmapped": test_unmapped();
      "err_log": test_err_log();
      "isolation": test_isolation();
      "first_cycle": test_first_cycle();
      "simultaneous_errors": test_simultaneous_errors();
      "one_source_errors": test_one_source_errors();
      "count_saturation": test_count_saturation();
      "register_map": test_register_map();
      default: $fatal(1, "unknown test %s", name);
    endcase

    repeat (4) @(negedge clk);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
