// AXI4-Lite registers, counters and interrupt of the carrier-phase recovery.
`include "nyk_defs.vh"

module nyk_cpr_csr (
    input  wire                            clk,
    input  wire                            rst,
    // AXI4-Lite
    input  wire [                    11:0] s_axil_awaddr,
    input  wire [                     2:0] s_axil_awprot,
    input  wire                            s_axil_awvalid,
    output wire                            s_axil_awready,
    input  wire [                    31:0] s_axil_wdata,
    input  wire [                     3:0] s_axil_wstrb,
    input  wire                            s_axil_wvalid,
    output wire                            s_axil_wready,
    output wire [                     1:0] s_axil_bresp,
    output wire                            s_axil_bvalid,
    input  wire                            s_axil_bready,
    input  wire [                    11:0] s_axil_araddr,
    input  wire [                     2:0] s_axil_arprot,
    input  wire                            s_axil_arvalid,
    output wire                            s_axil_arready,
    output wire [                    31:0] s_axil_rdata,
    output wire [                     1:0] s_axil_rresp,
    output wire                            s_axil_rvalid,
    input  wire                            s_axil_rready,
    output wire                            irq,
    // Settings
    output wire                            enable,
    output wire                            loop_enable,
    output wire                            hunt_enable,
    output wire                            correct_enable,
    output wire [    `NYK_CPR_LEVEL_W-1:0] level,
    output wire [   `NYK_CPR_WINDOW_W-1:0] window,
    output wire [     `NYK_CPR_GAIN_W-1:0] loop_gain,
    output wire [`NYK_CPR_THRESHOLD_W-1:0] threshold,
    output wire [`NYK_CPR_THRESHOLD_W-1:0] slip_threshold,
    output wire                            frequency_write,
    output wire [     `NYK_CPR_FREQ_W-1:0] frequency_write_data,
    // Live values
    input  wire [     `NYK_CPR_FREQ_W-1:0] frequency,
    input  wire [    `NYK_CPR_PHASE_W-1:0] phase_x,
    input  wire [    `NYK_CPR_PHASE_W-1:0] phase_y,
    input  wire [     `NYK_CPR_QUAD_W-1:0] quadrant_x,
    input  wire [     `NYK_CPR_QUAD_W-1:0] quadrant_y,
    // Tracker
    input  wire [    `NYK_CPR_STATE_W-1:0] state,
    input  wire [     `NYK_CPR_MISS_W-1:0] misses,
    input  wire [         `NYK_RATE_W-1:0] rate,
    input  wire                            event_candidate,
    input  wire                            event_acquired,
    input  wire                            event_found,
    input  wire                            event_missed,
    input  wire                            event_word_failed,
    input  wire                            event_slip_x,
    input  wire                            event_slip_y,
    input  wire                            event_lock_lost
);

  // REGISTER MAP
  localparam ADDR_W = `NYK_CPR_ADDR_W;
  localparam WORD_W = ADDR_W - 2;
  localparam [ADDR_W-1:0] COUNTER_BASE = `NYK_CPR_REG_COUNTER_BASE;

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam COUNTERS = `NYK_CPR_COUNTERS;
  localparam COUNTER_INDEX_W = 3;
  localparam EVENTS = `NYK_CPR_EVENTS;
  localparam DATA_W = 22;  // no field above bit 21
  localparam STROBE_W = 3;
  localparam [3:0] CONTROL_RESET = `NYK_CPR_CONTROL_RESET;
  localparam FREQ_W = `NYK_CPR_FREQ_W;
  localparam THRESHOLD_W = `NYK_CPR_THRESHOLD_W;
  localparam SLIP_SHIFT = 8;  // HEADER_CONFIG.SLIP_THRESHOLD

  // Counter order, as in the register map
  localparam COUNT_CANDIDATES = 0;
  localparam COUNT_ACQUISITIONS = 1;
  localparam COUNT_HEADERS_FOUND = 2;
  localparam COUNT_HEADERS_MISSED = 3;
  localparam COUNT_CONTROL_WORDS_FAILED = 4;
  localparam COUNT_SLIPS_X = 5;
  localparam COUNT_SLIPS_Y = 6;
  localparam COUNT_LOCKS_LOST = 7;

  // Protection and the byte address bits are ignored, and no field sits
  // above bit 21.
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)
  wire unused_inputs = &{
    1'b0,
    s_axil_awprot,
    s_axil_arprot,
    s_axil_awaddr[1:0],
    s_axil_araddr[1:0],
    s_axil_wdata[31:DATA_W],
    s_axil_wstrb[3:STROBE_W]
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // SETTINGS
  reg enable_reg;
  reg loop_enable_reg;
  reg hunt_enable_reg;
  reg correct_enable_reg;
  reg [`NYK_CPR_LEVEL_W-1:0] level_reg;
  reg [`NYK_CPR_WINDOW_W-1:0] window_reg;
  reg [`NYK_CPR_GAIN_W-1:0] loop_gain_reg;
  reg [THRESHOLD_W-1:0] threshold_reg;
  reg [THRESHOLD_W-1:0] slip_threshold_reg;
  reg [EVENTS-1:0] irq_status_reg;
  reg [EVENTS-1:0] irq_enable_reg;
  reg irq_reg;
  reg [`NYK_CPR_STATE_W-1:0] state_reg;
  reg [`NYK_CPR_MISS_W-1:0] misses_reg;
  reg [`NYK_RATE_W-1:0] rate_reg;

  // WRITE CHANNEL
  reg aw_held_reg;
  reg [WORD_W-1:0] aw_word_reg;
  reg w_held_reg;
  reg [DATA_W-1:0] w_data_reg;
  reg [STROBE_W-1:0] w_strb_reg;
  reg bvalid_reg;
  reg [1:0] bresp_reg;

  // WRITE DECODE
  wire write_execute = aw_held_reg && w_held_reg;
  wire [DATA_W-1:0] strobe_mask = {{6{w_strb_reg[2]}}, {8{w_strb_reg[1]}}, {8{w_strb_reg[0]}}};
  wire [EVENTS-1:0] written_bits = w_data_reg[EVENTS-1:0] & strobe_mask[EVENTS-1:0];

  wire [`NYK_CPR_WINDOW_W-1:0] window_merged = w_strb_reg[0] ?
      w_data_reg[`NYK_CPR_WINDOW_W-1:0] : window_reg;
  wire [THRESHOLD_W-1:0] threshold_merged = w_strb_reg[0] ?
      w_data_reg[THRESHOLD_W-1:0] : threshold_reg;
  wire [THRESHOLD_W-1:0] slip_threshold_merged = w_strb_reg[1] ?
      w_data_reg[SLIP_SHIFT+:THRESHOLD_W] : slip_threshold_reg;
  wire [FREQ_W-1:0] frequency_merged = (frequency & ~strobe_mask[FREQ_W-1:0]) |
      (w_data_reg[FREQ_W-1:0] & strobe_mask[FREQ_W-1:0]);

  wire [ADDR_W-1:0] write_address = {aw_word_reg, 2'b00};
  wire counter_word = (write_address[ADDR_W-1:COUNTER_INDEX_W+2] ==
      COUNTER_BASE[ADDR_W-1:COUNTER_INDEX_W+2]);

  reg write_mapped;
  reg write_read_only;
  always @(*) begin
    write_mapped    = 1'b1;
    write_read_only = 1'b0;
    case (write_address)
      `NYK_CPR_REG_ID, `NYK_CPR_REG_STATUS, `NYK_CPR_REG_PHASE: write_read_only = 1'b1;
      `NYK_CPR_REG_CONTROL, `NYK_CPR_REG_LEVEL, `NYK_CPR_REG_WINDOW, `NYK_CPR_REG_LOOP_GAIN:
      write_mapped = 1'b1;
      `NYK_CPR_REG_HEADER_CONFIG, `NYK_CPR_REG_FREQUENCY, `NYK_CPR_REG_IRQ_STATUS:
      write_mapped = 1'b1;
      `NYK_CPR_REG_IRQ_ENABLE, `NYK_CPR_REG_COUNTER_CONTROL: write_mapped = 1'b1;
      default: begin
        write_mapped    = counter_word;
        write_read_only = counter_word;
      end
    endcase
  end

  // Range checks on the values after the strobes are merged
  reg write_refused;
  always @(*) begin
    case (write_address)
      `NYK_CPR_REG_WINDOW: write_refused = window_merged > `NYK_CPR_WINDOW_MAX;
      `NYK_CPR_REG_HEADER_CONFIG:
      write_refused = (threshold_merged > `NYK_CPR_THRESHOLD_MAX) ||
          (slip_threshold_merged > `NYK_CPR_SLIP_THRESHOLD_MAX);
      default: write_refused = 1'b0;
    endcase
  end

  wire write_error = !write_mapped || write_read_only || write_refused;
  wire write_commit = write_execute && !write_error;

  wire counter_command = write_commit && (write_address == `NYK_CPR_REG_COUNTER_CONTROL);
  wire take_snapshot = counter_command && written_bits[0];
  wire clear_counters = counter_command && written_bits[1];
  wire irq_write = write_commit && (write_address == `NYK_CPR_REG_IRQ_STATUS);
  wire [EVENTS-1:0] irq_clear = irq_write ? written_bits : {EVENTS{1'b0}};

  // A write whose strobes miss bits 21:0 changes nothing, so it leaves the
  // loop's update of the same cycle in place.
  assign frequency_write = write_commit && (write_address == `NYK_CPR_REG_FREQUENCY) &&
      (|w_strb_reg);
  assign frequency_write_data = frequency_merged;

  assign s_axil_awready = !rst && !aw_held_reg && !bvalid_reg;
  assign s_axil_wready = !rst && !w_held_reg && !bvalid_reg;
  assign s_axil_bvalid = bvalid_reg && !rst;
  assign s_axil_bresp = bresp_reg;

  always @(posedge clk) begin
    if (rst) begin
      aw_held_reg <= 1'b0;
      aw_word_reg <= {WORD_W{1'b0}};
      w_held_reg  <= 1'b0;
      w_data_reg  <= {DATA_W{1'b0}};
      w_strb_reg  <= {STROBE_W{1'b0}};
      bvalid_reg  <= 1'b0;
      bresp_reg   <= RESP_OKAY;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held_reg <= 1'b1;
        aw_word_reg <= s_axil_awaddr[11:2];
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held_reg <= 1'b1;
        w_data_reg <= s_axil_wdata[DATA_W-1:0];
        w_strb_reg <= s_axil_wstrb[STROBE_W-1:0];
      end
      if (write_execute) begin
        aw_held_reg <= 1'b0;
        w_held_reg  <= 1'b0;
        bvalid_reg  <= 1'b1;
        bresp_reg   <= write_error ? RESP_SLVERR : RESP_OKAY;
      end else if (bvalid_reg && s_axil_bready) begin
        bvalid_reg <= 1'b0;
      end
    end
  end

  // SETTING REGISTERS
  always @(posedge clk) begin
    if (rst) begin
      enable_reg         <= CONTROL_RESET[0];
      loop_enable_reg    <= CONTROL_RESET[1];
      hunt_enable_reg    <= CONTROL_RESET[2];
      correct_enable_reg <= CONTROL_RESET[3];
      level_reg          <= `NYK_CPR_LEVEL_RESET;
      window_reg         <= `NYK_CPR_WINDOW_RESET;
      loop_gain_reg      <= `NYK_CPR_GAIN_RESET;
      threshold_reg      <= `NYK_CPR_THRESHOLD_RESET;
      slip_threshold_reg <= `NYK_CPR_SLIP_THRESHOLD_RESET;
      irq_enable_reg     <= {EVENTS{1'b0}};
    end else if (write_commit) begin
      case (write_address)
        `NYK_CPR_REG_CONTROL: begin
          if (w_strb_reg[0]) begin
            enable_reg         <= w_data_reg[0];
            loop_enable_reg    <= w_data_reg[1];
            hunt_enable_reg    <= w_data_reg[2];
            correct_enable_reg <= w_data_reg[3];
          end
        end
        `NYK_CPR_REG_LEVEL: begin
          if (w_strb_reg[0]) level_reg <= w_data_reg[`NYK_CPR_LEVEL_W-1:0];
        end
        `NYK_CPR_REG_WINDOW: window_reg <= window_merged;
        `NYK_CPR_REG_LOOP_GAIN: begin
          if (w_strb_reg[0]) loop_gain_reg <= w_data_reg[`NYK_CPR_GAIN_W-1:0];
        end
        `NYK_CPR_REG_HEADER_CONFIG: begin
          threshold_reg      <= threshold_merged;
          slip_threshold_reg <= slip_threshold_merged;
        end
        `NYK_CPR_REG_IRQ_ENABLE: begin
          if (w_strb_reg[0]) irq_enable_reg <= w_data_reg[EVENTS-1:0];
        end
        default:             ;
      endcase
    end
  end

  assign enable         = enable_reg;
  assign loop_enable    = loop_enable_reg;
  assign hunt_enable    = hunt_enable_reg;
  assign correct_enable = correct_enable_reg;
  assign level          = level_reg;
  assign window         = window_reg;
  assign loop_gain      = loop_gain_reg;
  assign threshold      = threshold_reg;
  assign slip_threshold = slip_threshold_reg;

  // STATUS AND INTERRUPT
  // Tracker pulses and state are held in d-1, so one register shows them
  // from cycle d.
  wire [EVENTS-1:0] events;
  assign events[`NYK_CPR_EVENT_ACQUIRED]      = event_acquired;
  assign events[`NYK_CPR_EVENT_LOCK_LOST]     = event_lock_lost;
  assign events[`NYK_CPR_EVENT_SLIP]          = event_slip_x || event_slip_y;
  assign events[`NYK_CPR_EVENT_HEADER_MISSED] = event_missed;

  always @(posedge clk) begin
    if (rst) begin
      irq_status_reg <= {EVENTS{1'b0}};
      irq_reg        <= 1'b0;
      state_reg      <= `NYK_CPR_STATE_HUNT;
      misses_reg     <= {`NYK_CPR_MISS_W{1'b0}};
      rate_reg       <= `NYK_RATE_RESET;
    end else begin
      irq_status_reg <= (irq_status_reg & ~irq_clear) | events;
      irq_reg        <= |(irq_status_reg & irq_enable_reg);
      state_reg      <= state;
      misses_reg     <= misses;
      rate_reg       <= rate;
    end
  end

  assign irq = irq_reg && !rst;

  // COUNTERS
  // Increments are registered, as in the codec's registers, so a snapshot
  // holds the pulses up to the cycle before its own and a clear keeps the
  // pulse of its own cycle.
  reg  [COUNTERS-1:0] increment_reg;
  reg                 clear_reg;
  wire [COUNTERS-1:0] increment;
  wire [        31:0] counter_value [0:COUNTERS-1];

  assign increment[COUNT_CANDIDATES]           = event_candidate;
  assign increment[COUNT_ACQUISITIONS]         = event_acquired;
  assign increment[COUNT_HEADERS_FOUND]        = event_found;
  assign increment[COUNT_HEADERS_MISSED]       = event_missed;
  assign increment[COUNT_CONTROL_WORDS_FAILED] = event_word_failed;
  assign increment[COUNT_SLIPS_X]              = event_slip_x;
  assign increment[COUNT_SLIPS_Y]              = event_slip_y;
  assign increment[COUNT_LOCKS_LOST]           = event_lock_lost;

  always @(posedge clk) begin
    if (rst) begin
      clear_reg     <= 1'b0;
      increment_reg <= {COUNTERS{1'b0}};
    end else begin
      clear_reg     <= clear_counters;
      increment_reg <= increment;
    end
  end

  genvar counter;
  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_counter
      nyk_csr_counter #(
          .INCREMENT_W(1)
      ) event_counter (
          .clk           (clk),
          .rst           (rst),
          .increment     (increment_reg[counter]),
          .snapshot      (take_snapshot),
          .clear         (clear_reg),
          .snapshot_value(counter_value[counter])
      );
    end
  endgenerate

  // READ CHANNEL
  reg              ar_held_reg;
  reg [WORD_W-1:0] ar_word_reg;
  reg              rvalid_reg;
  reg [      31:0] rdata_reg;
  reg [       1:0] rresp_reg;

  assign s_axil_arready = !rst && !ar_held_reg && !rvalid_reg;
  assign s_axil_rvalid  = rvalid_reg && !rst;
  assign s_axil_rdata   = rdata_reg;
  assign s_axil_rresp   = rresp_reg;

  wire [ADDR_W-1:0] read_address = {ar_word_reg, 2'b00};
  wire read_counter = (read_address[ADDR_W-1:COUNTER_INDEX_W+2] ==
      COUNTER_BASE[ADDR_W-1:COUNTER_INDEX_W+2]);
  wire [COUNTER_INDEX_W-1:0] counter_index = ar_word_reg[COUNTER_INDEX_W-1:0];

  wire [31:0] control_value = {
    28'd0, correct_enable_reg, hunt_enable_reg, loop_enable_reg, enable_reg
  };
  wire [31:0] header_config_value = {21'd0, slip_threshold_reg, 5'd0, threshold_reg};
  wire [31:0] status_value = {
    16'd0, rate_reg, quadrant_y, quadrant_x, 1'b0, misses_reg, 2'd0, state_reg
  };

  reg [31:0] read_value;
  reg read_mapped;
  always @(*) begin
    read_mapped = 1'b1;
    read_value  = 32'd0;
    case (read_address)
      `NYK_CPR_REG_ID: read_value = `NYK_CPR_ID;
      `NYK_CPR_REG_CONTROL: read_value = control_value;
      `NYK_CPR_REG_LEVEL: read_value = {{(32 - `NYK_CPR_LEVEL_W) {1'b0}}, level_reg};
      `NYK_CPR_REG_WINDOW: read_value = {{(32 - `NYK_CPR_WINDOW_W) {1'b0}}, window_reg};
      `NYK_CPR_REG_LOOP_GAIN: read_value = {{(32 - `NYK_CPR_GAIN_W) {1'b0}}, loop_gain_reg};
      `NYK_CPR_REG_HEADER_CONFIG: read_value = header_config_value;
      `NYK_CPR_REG_FREQUENCY: read_value = {{(32 - FREQ_W) {frequency[FREQ_W-1]}}, frequency};
      `NYK_CPR_REG_STATUS: read_value = status_value;
      `NYK_CPR_REG_PHASE: read_value = {phase_y, phase_x};
      `NYK_CPR_REG_IRQ_STATUS: read_value = {{(32 - EVENTS) {1'b0}}, irq_status_reg};
      `NYK_CPR_REG_IRQ_ENABLE: read_value = {{(32 - EVENTS) {1'b0}}, irq_enable_reg};
      `NYK_CPR_REG_COUNTER_CONTROL: read_value = 32'd0;
      default: begin
        read_mapped = read_counter;
        if (read_counter) read_value = counter_value[counter_index];
      end
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      ar_held_reg <= 1'b0;
      ar_word_reg <= {WORD_W{1'b0}};
      rvalid_reg  <= 1'b0;
      rdata_reg   <= 32'd0;
      rresp_reg   <= RESP_OKAY;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        ar_held_reg <= 1'b1;
        ar_word_reg <= s_axil_araddr[11:2];
      end
      if (ar_held_reg) begin
        ar_held_reg <= 1'b0;
        rvalid_reg  <= 1'b1;
        rdata_reg   <= read_value;
        rresp_reg   <= read_mapped ? RESP_OKAY : RESP_SLVERR;
      end else if (rvalid_reg && s_axil_rready) begin
        rvalid_reg <= 1'b0;
      end
    end
  end

endmodule
