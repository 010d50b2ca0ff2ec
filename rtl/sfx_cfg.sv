// APB register block: configuration, address map, status, error log and interrupt.
module sfx_cfg
  import sfx_pkg::*;
#(
    parameter  int SOCKETS       = 2,
    parameter  int FP_EVENTS     = 2,           // error events per unit and cycle
    parameter  int OT_EVENTS     = 1,
    parameter  int IT_EVENTS     = 1,
    parameter  int XS_EVENTS     = 1,
    parameter  int FILTER_EVENTS = 1,
    parameter  int LINK_EVENTS   = 1,           // per link
    localparam int LINKS         = SOCKETS - 1
) (
    input logic    clk,
    input logic    rst_n,
    input logic    rst_platform,  // sampled in reset: 1 platform reset, 0 bridge alone
    input socket_t socket_id,

    // APB
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [11:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    output logic [31:0] apb_prdata,
    output logic        apb_pready,
    output logic        apb_pslverr,

    sfx_cfg_if.cfg cfg,

    // STATUS
    input logic             filter_ready,
    input logic [LINKS-1:0] link_up,
    input logic [LINKS-1:0] link_fatal,

    // LINK COUNTER STROBES
    input logic [LINKS-1:0] link_data_first,  // data flit sent for the first time
    input logic [LINKS-1:0] link_slot,  // flit slot while up and active
    input logic [LINKS-1:0] link_replayed,  // flit resent

    // POWER
    input pm_state_e        link_pm            [LINKS],
    input logic      [31:0] link_sleep_cycles  [LINKS],
    input logic      [31:0] link_standby_cycles[LINKS],
    input logic      [31:0] group_on_cycles,
    input logic      [31:0] cycles,

    // ERROR EVENTS
    input err_event_t err_fp    [        FP_EVENTS],
    input err_event_t err_ot    [        OT_EVENTS],
    input err_event_t err_it    [        IT_EVENTS],
    input err_event_t err_xs    [        XS_EVENTS],
    input err_event_t err_filter[    FILTER_EVENTS],
    input err_event_t err_link  [LINKS*LINK_EVENTS],  // link l at l * LINK_EVENTS

    output logic irq
);

  // ---------------------------------------------------------------------------
  // REGISTER MAP
  // ---------------------------------------------------------------------------
  localparam int ADDR_W = 12;

  localparam logic [ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [ADDR_W-1:0] REG_BUILD = 12'h008;
  localparam logic [ADDR_W-1:0] REG_SOCKET = 12'h00C;
  localparam logic [ADDR_W-1:0] REG_STATUS = 12'h010;
  localparam logic [ADDR_W-1:0] REG_CTRL = 12'h014;
  localparam logic [ADDR_W-1:0] REG_ROTATE_QUANTUM = 12'h020;
  localparam logic [ADDR_W-1:0] REG_REPLAY_LIMIT = 12'h024;
  localparam logic [ADDR_W-1:0] REG_BI_PACK_TIMEOUT = 12'h028;
  localparam logic [ADDR_W-1:0] REG_FILTER_WAKE_DELAY = 12'h02C;
  localparam logic [ADDR_W-1:0] REG_STANDBY_IDLE = 12'h030;
  localparam logic [ADDR_W-1:0] REG_SLEEP_IDLE = 12'h034;
  localparam logic [ADDR_W-1:0] REG_ERR_STATUS = 12'h040;
  localparam logic [ADDR_W-1:0] REG_ERR_FIRST = 12'h044;
  localparam logic [ADDR_W-1:0] REG_ERR_ADDR_LO = 12'h048;
  localparam logic [ADDR_W-1:0] REG_ERR_ADDR_HI = 12'h04C;
  localparam logic [ADDR_W-1:0] REG_ERR_COUNT = 12'h050;
  localparam logic [ADDR_W-1:0] REG_CRC_COUNT = 12'h054;
  localparam logic [ADDR_W-1:0] REG_IRQ_ENABLE = 12'h060;
  localparam logic [ADDR_W-1:0] REG_IRQ_STATUS = 12'h064;
  localparam logic [ADDR_W-1:0] REG_GROUP_ON = 12'h280;
  localparam logic [ADDR_W-1:0] REG_CYCLES = 12'h284;

  // link counters: 32 bytes per link
  localparam logic [ADDR_W-1:0] LINK_BASE = 12'h200;
  localparam int LINK_STRIDE_W = 5;
  localparam int LINK_INDEX_W = 2;
  localparam int LINK_SPAN_W = LINK_INDEX_W + LINK_STRIDE_W;
  localparam logic [LINK_STRIDE_W-1:0] LINK_FIELD_DATA_FIRST = 5'h00;
  localparam logic [LINK_STRIDE_W-1:0] LINK_FIELD_SLOTS = 5'h04;
  localparam logic [LINK_STRIDE_W-1:0] LINK_FIELD_REPLAYED = 5'h08;
  localparam logic [LINK_STRIDE_W-1:0] LINK_FIELD_SLEEP = 5'h0C;
  localparam logic [LINK_STRIDE_W-1:0] LINK_FIELD_STANDBY = 5'h10;

  // address map: 16 bytes per range, BASE, LIMIT and ATTR
  localparam logic [ADDR_W-1:0] MAP_BASE = 12'h100;
  localparam int MAP_STRIDE_W = 4;
  localparam int MAP_INDEX_W = $clog2(ADDR_RANGES);
  localparam logic [1:0] MAP_FIELD_BASE = 2'd0;
  localparam logic [1:0] MAP_FIELD_LIMIT = 2'd1;
  localparam logic [1:0] MAP_FIELD_ATTR = 2'd2;
  localparam logic [1:0] MAP_FIELD_UNUSED = 2'd3;
  localparam int MAP_SPAN_W = MAP_INDEX_W + MAP_STRIDE_W;

  // fixed values
  localparam logic [31:0] ID_VALUE = 32'h5346_5842;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // reset values
  localparam logic [15:0] ROTATE_QUANTUM_RESET = 16'd1;
  localparam logic [7:0] REPLAY_LIMIT_RESET = 8'd8;
  localparam logic [7:0] BI_PACK_TIMEOUT_RESET = 8'd16;
  localparam logic [7:0] FILTER_WAKE_DELAY_RESET = 8'd8;
  localparam logic [15:0] STANDBY_IDLE_RESET = 16'd64;
  localparam logic [15:0] SLEEP_IDLE_RESET = 16'd1024;
  localparam logic PM_ENABLE_RESET = 1'b1;

  // error bits: one per err_code_e value, ERR_NONE never set
  localparam int ERR_BITS = 2 ** $bits(err_code_e);
  // fatal link errors, unmatched messages and isolation interrupt by default
  localparam logic [ERR_BITS-1:0] IRQ_ENABLE_RESET = ERR_BITS'(32'h0000_00F0);
  localparam logic [ERR_BITS-1:0] ERR_DEFINED = ERR_BITS'(16'h01FE);  // codes 1 to 8

  // field positions
  localparam int CTRL_PM_ENABLE = 0;
  localparam int CTRL_FORCE_ON_LSB = 8;
  localparam int STATUS_FILTER_READY = 0;
  localparam int STATUS_ISOLATED = 1;
  localparam int STATUS_LINK_UP_LSB = 4;
  localparam int STATUS_LINK_FATAL_LSB = 8;
  localparam int STATUS_LINK_PM_LSB = 16;
  localparam int PM_STATE_W = $bits(pm_state_e);
  localparam int ATTR_VALID = 0;
  localparam int ATTR_HOME_LSB = 4;
  localparam int FIRST_SOURCE_LSB = 8;
  localparam int FIRST_VALID = 31;
  localparam int LINE_HI_W = LINE_W - 32;

  // error events in err_source_e order, so a lower index is a lower source
  localparam int OT_BASE = FP_EVENTS;
  localparam int IT_BASE = OT_BASE + OT_EVENTS;
  localparam int XS_BASE = IT_BASE + IT_EVENTS;
  localparam int FILTER_BASE = XS_BASE + XS_EVENTS;
  localparam int LINK_BASE_EVENT = FILTER_BASE + FILTER_EVENTS;
  localparam int EVENTS = LINK_BASE_EVENT + LINKS * LINK_EVENTS;

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  logic pready_q;
  logic pslverr_q;
  logic [31:0] prdata_q;

  socket_t socket_q;  // strap, sampled every cycle
  logic pm_enable_q;
  logic [GROUPS-1:0] group_force_on_q;
  logic [15:0] rotate_quantum_q;
  logic [7:0] replay_limit_q;
  logic [7:0] bi_pack_timeout_q;
  logic [7:0] filter_wake_delay_q;
  logic [15:0] standby_idle_q;
  logic [15:0] sleep_idle_q;
  addr_range_t map_q[ADDR_RANGES];
  logic [ERR_BITS-1:0] irq_enable_q;

  logic isolated_q;  // cleared only by a platform reset
  err_event_t isolation_event;

  err_event_t unit_events[EVENTS];
  err_event_t unit_events_q[EVENTS];
  logic [ERR_BITS-1:0] err_status;
  logic [ERR_BITS-1:0] err_clear;
  err_event_t err_first;
  logic [31:0] err_count;
  logic [31:0] crc_count;
  logic irq_q;

  logic [31:0] data_first_count[LINKS];
  logic [31:0] slot_count[LINKS];
  logic [31:0] replayed_count[LINKS];

  // ---------------------------------------------------------------------------
  // APB DECODE
  // ---------------------------------------------------------------------------
  logic access;  // first cycle of the access phase
  logic mapped;
  logic write;
  logic [ADDR_W-1:0] offset;
  logic map_hit;
  logic [MAP_INDEX_W-1:0] map_index;
  logic [1:0] map_field;
  logic link_hit;
  logic [LINK_INDEX_W-1:0] link_index;
  logic [LINK_STRIDE_W-1:0] link_field;
  logic [31:0] read_data;

  assign access = apb_psel && apb_penable && !pready_q;
  assign offset = apb_paddr;
  assign write = access && apb_pwrite && mapped;

  assign map_hit = offset[ADDR_W-1:MAP_SPAN_W] == MAP_BASE[ADDR_W-1:MAP_SPAN_W]
      && offset[1:0] == 2'b00
      && map_field != MAP_FIELD_UNUSED;
  assign map_index = offset[MAP_STRIDE_W+:MAP_INDEX_W];
  assign map_field = offset[3:2];

  // Each link has a 32-byte block of five counters.
  assign link_index = offset[LINK_STRIDE_W+:LINK_INDEX_W];
  assign link_field = offset[LINK_STRIDE_W-1:0];
  assign link_hit = offset[ADDR_W-1:LINK_SPAN_W] == LINK_BASE[ADDR_W-1:LINK_SPAN_W]
      && int'(link_index) < LINKS
      && (link_field == LINK_FIELD_DATA_FIRST || link_field == LINK_FIELD_SLOTS
      || link_field == LINK_FIELD_REPLAYED || link_field == LINK_FIELD_SLEEP
      || link_field == LINK_FIELD_STANDBY);

  always_comb begin
    case (offset)
      REG_ID, REG_VERSION, REG_BUILD, REG_SOCKET, REG_STATUS, REG_CTRL, REG_ROTATE_QUANTUM,
          REG_REPLAY_LIMIT, REG_BI_PACK_TIMEOUT, REG_FILTER_WAKE_DELAY, REG_STANDBY_IDLE,
          REG_SLEEP_IDLE, REG_ERR_STATUS, REG_ERR_FIRST, REG_ERR_ADDR_LO, REG_ERR_ADDR_HI,
          REG_ERR_COUNT, REG_CRC_COUNT, REG_IRQ_ENABLE, REG_IRQ_STATUS, REG_GROUP_ON, REG_CYCLES:
      mapped = 1'b1;
      default: mapped = map_hit || link_hit;
    endcase
  end

  // ---------------------------------------------------------------------------
  // READ DATA
  // ---------------------------------------------------------------------------
  always_comb begin
    read_data = '0;
    case (offset)
      REG_ID: read_data = ID_VALUE;
      REG_VERSION: read_data = VERSION_VALUE;
      REG_BUILD: begin
        read_data[3:0]   = 4'(SOCKETS);
        read_data[7:4]   = 4'(LINKS);
        read_data[15:8]  = 8'(OUT_ENTRIES);
        read_data[23:16] = 8'(IN_ENTRIES);
        read_data[31:24] = 8'(FILTER_WAYS);
      end
      REG_SOCKET: read_data[SOCKET_W-1:0] = socket_q;
      REG_STATUS: begin
        read_data[STATUS_FILTER_READY] = filter_ready;
        read_data[STATUS_ISOLATED] = isolated_q;
        read_data[STATUS_LINK_UP_LSB+:LINKS] = link_up;
        read_data[STATUS_LINK_FATAL_LSB+:LINKS] = link_fatal;
        for (int l = 0; l < LINKS; l++) begin
          read_data[STATUS_LINK_PM_LSB+PM_STATE_W*l+:PM_STATE_W] = link_pm[l];
        end
      end
      REG_CTRL: begin
        read_data[CTRL_PM_ENABLE] = pm_enable_q;
        read_data[CTRL_FORCE_ON_LSB+:GROUPS] = group_force_on_q;
      end
      REG_ROTATE_QUANTUM: read_data[15:0] = rotate_quantum_q;
      REG_REPLAY_LIMIT: read_data[7:0] = replay_limit_q;
      REG_BI_PACK_TIMEOUT: read_data[7:0] = bi_pack_timeout_q;
      REG_FILTER_WAKE_DELAY: read_data[7:0] = filter_wake_delay_q;
      REG_STANDBY_IDLE: read_data[15:0] = standby_idle_q;
      REG_SLEEP_IDLE: read_data[15:0] = sleep_idle_q;
      REG_ERR_STATUS: read_data[ERR_BITS-1:0] = err_status;
      REG_ERR_FIRST: begin
        read_data[3:0] = err_first.code;
        read_data[FIRST_SOURCE_LSB+:4] = err_first.source;
        read_data[FIRST_VALID] = err_first.valid;
      end
      REG_ERR_ADDR_LO: read_data = err_first.addr[31:0];
      REG_ERR_ADDR_HI: read_data[LINE_HI_W-1:0] = err_first.addr[LINE_W-1:32];
      REG_ERR_COUNT: read_data = err_count;
      REG_CRC_COUNT: read_data = crc_count;
      REG_IRQ_ENABLE: read_data[ERR_BITS-1:0] = irq_enable_q;
      REG_IRQ_STATUS: read_data[ERR_BITS-1:0] = err_status & irq_enable_q;
      REG_GROUP_ON: read_data = group_on_cycles;
      REG_CYCLES: read_data = cycles;
      default: begin
        if (link_hit) begin
          for (int l = 0; l < LINKS; l++) begin
            if (int'(link_index) == l) begin
              case (link_field)
                LINK_FIELD_DATA_FIRST: read_data = data_first_count[l];
                LINK_FIELD_SLOTS: read_data = slot_count[l];
                LINK_FIELD_REPLAYED: read_data = replayed_count[l];
                LINK_FIELD_SLEEP: read_data = link_sleep_cycles[l];
                default: read_data = link_standby_cycles[l];
              endcase
            end
          end
        end else if (map_hit) begin
          case (map_field)
            MAP_FIELD_BASE: read_data[RANGE_ADDR_W-1:0] = map_q[map_index].base;
            MAP_FIELD_LIMIT: read_data[RANGE_ADDR_W-1:0] = map_q[map_index].limit;
            MAP_FIELD_ATTR: begin
              read_data[ATTR_VALID] = map_q[map_index].valid;
              read_data[ATTR_HOME_LSB+:SOCKET_W] = map_q[map_index].home;
            end
            default: read_data = '0;
          endcase
        end
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // APB RESPONSE
  // ---------------------------------------------------------------------------
  // One wait state: the access is decoded in its first cycle and answered
  // from flops in the second, so no APB input reaches an output in one cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= access;
      pslverr_q <= access && !mapped;
      prdata_q  <= (access && !apb_pwrite && mapped) ? read_data : '0;
    end
  end

  // An access that reaches its answer in the first reset cycle is not
  // acknowledged, so PREADY is masked by rst_n as well.
  assign apb_pready  = pready_q && rst_n;
  assign apb_pslverr = pslverr_q && rst_n;
  assign apb_prdata  = prdata_q;

  // ---------------------------------------------------------------------------
  // CONFIGURATION REGISTERS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pm_enable_q         <= PM_ENABLE_RESET;
      group_force_on_q    <= '0;
      rotate_quantum_q    <= ROTATE_QUANTUM_RESET;
      replay_limit_q      <= REPLAY_LIMIT_RESET;
      bi_pack_timeout_q   <= BI_PACK_TIMEOUT_RESET;
      filter_wake_delay_q <= FILTER_WAKE_DELAY_RESET;
      standby_idle_q      <= STANDBY_IDLE_RESET;
      sleep_idle_q        <= SLEEP_IDLE_RESET;
      irq_enable_q        <= IRQ_ENABLE_RESET;
    end else if (write) begin
      case (offset)
        REG_CTRL: begin
          pm_enable_q      <= apb_pwdata[CTRL_PM_ENABLE];
          group_force_on_q <= apb_pwdata[CTRL_FORCE_ON_LSB+:GROUPS];
        end
        REG_ROTATE_QUANTUM: rotate_quantum_q <= apb_pwdata[15:0];
        REG_REPLAY_LIMIT: replay_limit_q <= apb_pwdata[7:0];
        REG_BI_PACK_TIMEOUT: bi_pack_timeout_q <= apb_pwdata[7:0];
        REG_FILTER_WAKE_DELAY: filter_wake_delay_q <= apb_pwdata[7:0];
        REG_STANDBY_IDLE: standby_idle_q <= apb_pwdata[15:0];
        REG_SLEEP_IDLE: sleep_idle_q <= apb_pwdata[15:0];
        REG_IRQ_ENABLE: irq_enable_q <= apb_pwdata[ERR_BITS-1:0] & ERR_DEFINED;
        default: ;
      endcase
    end
  end

  // ADDRESS MAP
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < ADDR_RANGES; r++) begin
        map_q[r] <= '0;
      end
    end else if (write && map_hit) begin
      case (map_field)
        MAP_FIELD_BASE: map_q[map_index].base <= apb_pwdata[RANGE_ADDR_W-1:0];
        MAP_FIELD_LIMIT: map_q[map_index].limit <= apb_pwdata[RANGE_ADDR_W-1:0];
        MAP_FIELD_ATTR: begin
          map_q[map_index].valid <= apb_pwdata[ATTR_VALID];
          map_q[map_index].home  <= apb_pwdata[ATTR_HOME_LSB+:SOCKET_W];
        end
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // ISOLATION
  // ---------------------------------------------------------------------------
  // The flop is loaded in every reset cycle and held otherwise, so a bridge
  // reset alone sets it and only a platform reset clears it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      isolated_q <= !rst_platform;
    end
  end

  // ---------------------------------------------------------------------------
  // ERROR LOG
  // ---------------------------------------------------------------------------
  // Every event port of every unit has its own slot, so events that meet in
  // one cycle are all counted. Isolation has no unit of its own and is logged
  // by the reset under the power source.
  always_comb begin
    for (int e = 0; e < FP_EVENTS; e++) begin
      unit_events[e] = err_fp[e];
    end
    for (int e = 0; e < OT_EVENTS; e++) begin
      unit_events[OT_BASE+e] = err_ot[e];
    end
    for (int e = 0; e < IT_EVENTS; e++) begin
      unit_events[IT_BASE+e] = err_it[e];
    end
    for (int e = 0; e < XS_EVENTS; e++) begin
      unit_events[XS_BASE+e] = err_xs[e];
    end
    for (int e = 0; e < FILTER_EVENTS; e++) begin
      unit_events[FILTER_BASE+e] = err_filter[e];
    end
    for (int e = 0; e < LINKS * LINK_EVENTS; e++) begin
      unit_events[LINK_BASE_EVENT+e] = err_link[e];
    end
  end

  // Unit events are registered once before the log to keep the units' paths
  // short.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < EVENTS; e++) begin
        unit_events_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < EVENTS; e++) begin
        unit_events_q[e] <= unit_events[e];
      end
    end
  end

  always_comb begin
    isolation_event        = '0;
    isolation_event.valid  = !rst_platform;
    isolation_event.code   = ERR_ISOLATED;
    isolation_event.source = SRC_POWER;
  end

  assign err_clear = (write && offset == REG_ERR_STATUS) ? apb_pwdata[ERR_BITS-1:0] : '0;

  sfx_cfg_err_log #(
      .SOURCES(EVENTS)
  ) u_err_log (
      .clk        (clk),
      .rst_n      (rst_n),
      .events     (unit_events_q),
      .reset_event(isolation_event),
      .clear      (err_clear),
      .status     (err_status),
      .first      (err_first),
      .total_count(err_count),
      .crc_count  (crc_count)
  );

  // INTERRUPT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(err_status & irq_enable_q);
    end
  end

  assign irq = irq_q;

  // ---------------------------------------------------------------------------
  // LINK COUNTERS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < LINKS; l++) begin
        data_first_count[l] <= '0;
        slot_count[l]       <= '0;
        replayed_count[l]   <= '0;
      end
    end else begin
      for (int l = 0; l < LINKS; l++) begin
        data_first_count[l] <= data_first_count[l] + 32'(link_data_first[l]);
        slot_count[l]       <= slot_count[l] + 32'(link_slot[l]);
        replayed_count[l]   <= replayed_count[l] + 32'(link_replayed[l]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // FIELDS TO THE UNITS
  // ---------------------------------------------------------------------------
  // The strap is sampled into a flop so that no path starts at the port. It is
  // loaded every cycle, which is safe because the strap is stable from the last
  // reset cycle on.
  always_ff @(posedge clk) begin
    socket_q <= socket_id;
  end

  assign cfg.socket_id = socket_q;
  assign cfg.rotate_quantum = rotate_quantum_q;
  assign cfg.replay_limit = replay_limit_q;
  assign cfg.bi_pack_timeout = bi_pack_timeout_q;
  assign cfg.filter_wake_delay = filter_wake_delay_q;
  assign cfg.standby_idle = standby_idle_q;
  assign cfg.sleep_idle = sleep_idle_q;
  assign cfg.pm_enable = pm_enable_q;
  assign cfg.group_force_on = group_force_on_q;
  assign cfg.isolated = isolated_q;

  for (genvar r = 0; r < ADDR_RANGES; r++) begin : g_map
    assign cfg.addr_map[r] = map_q[r];
  end

endmodule
