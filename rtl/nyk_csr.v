// AXI4-Lite registers, event counters and interrupt.
`include "nyk_defs.vh"

module nyk_csr #(
    parameter LIFT = `NYK_LIFT
) (
    input  wire                          clk,
    input  wire                          rst,
    // AXI4-Lite
    input  wire [                  11:0] s_axil_awaddr,
    input  wire [                   2:0] s_axil_awprot,
    input  wire                          s_axil_awvalid,
    output wire                          s_axil_awready,
    input  wire [                  31:0] s_axil_wdata,
    input  wire [                   3:0] s_axil_wstrb,
    input  wire                          s_axil_wvalid,
    output wire                          s_axil_wready,
    output wire [                   1:0] s_axil_bresp,
    output wire                          s_axil_bvalid,
    input  wire                          s_axil_bready,
    input  wire [                  11:0] s_axil_araddr,
    input  wire [                   2:0] s_axil_arprot,
    input  wire                          s_axil_arvalid,
    output wire                          s_axil_arready,
    output wire [                  31:0] s_axil_rdata,
    output wire [                   1:0] s_axil_rresp,
    output wire                          s_axil_rvalid,
    input  wire                          s_axil_rready,
    output wire                          irq,
    // Configuration
    output wire                          cfg_forced,
    output wire [       `NYK_RATE_W-1:0] cfg_forced_rate,
    output wire                          cfg_early_stop,
    output wire [                   4:0] cfg_hunt_threshold,
    output wire [                  15:0] cfg_lane_class,
    output wire [   `NYK_EXT_MAX*16-1:0] cfg_threshold,
    output wire [                  15:0] cfg_hysteresis,
    output wire                          cfg_shaped,
    output wire [`NYK_SHAPE_PRIOR_W-1:0] cfg_prior,
    output wire [                  15:0] cfg_shape_offset,
    // Status
    input  wire                          rx_locked,
    input  wire [       `NYK_RATE_W-1:0] rx_rate,
    input  wire [       `NYK_RATE_W-1:0] tx_rate,
    input  wire [       `NYK_RATE_W-1:0] tx_next,
    input  wire                          tx_pending,
    input  wire [       `NYK_RATE_W-1:0] peer_request,
    input  wire [       `NYK_RATE_W-1:0] our_request,
    input  wire [                  15:0] estimate,
    input  wire                          estimate_valid,
    // Events
    input  wire                          ev_frame_sent,
    input  wire                          ev_fill_sent,
    input  wire                          ev_framing_error,
    input  wire                          ev_cw_failed,
    input  wire                          ev_header_missed,
    input  wire                          ev_lock_lost,
    input  wire                          ev_rx_rate_change,
    input  wire                          ev_frame_received,
    input  wire                          ev_fill_received,
    input  wire                          ev_frame_dropped,
    input  wire                          ev_frame_stopped,
    input  wire                          ev_frame_delivered,
    input  wire                          ev_frame_uncorrectable,
    input  wire                          check_done,
    input  wire [                  13:0] check_corrected,
    input  wire [                  13:0] check_bits,
    input  wire [       `NYK_ITER_W-1:0] check_iterations
);

  // REGISTER MAP (word addresses)
  localparam WORD_W = 10;
  localparam [WORD_W-1:0] WORD_ID = 10'h000;
  localparam [WORD_W-1:0] WORD_CONFIG = 10'h001;
  localparam [WORD_W-1:0] WORD_SYNC_CONFIG = 10'h002;
  localparam [WORD_W-1:0] WORD_EST_CONFIG = 10'h003;
  localparam [WORD_W-1:0] WORD_STATUS = 10'h004;
  localparam [WORD_W-1:0] WORD_ESTIMATE = 10'h005;
  localparam [WORD_W-1:0] WORD_THRESHOLD = 10'h008;  // eight words
  localparam [WORD_W-1:0] WORD_HYSTERESIS = 10'h010;
  localparam [WORD_W-1:0] WORD_TABLE_COMMIT = 10'h011;
  localparam [WORD_W-1:0] WORD_IRQ_STATUS = 10'h012;
  localparam [WORD_W-1:0] WORD_IRQ_ENABLE = 10'h013;
  localparam [WORD_W-1:0] WORD_COUNTER_CONTROL = 10'h014;
  localparam [WORD_W-1:0] WORD_SHAPE = 10'h015;
  localparam [WORD_W-1:0] WORD_SHAPE_OFFSET = 10'h016;
  localparam [WORD_W-1:0] WORD_COUNTERS = 10'h040;
  localparam [WORD_W-1:0] WORD_COUNTERS_END = 10'h04F;

  localparam [31:0] ID_VALUE = 32'h4E59_4B01;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam COUNTERS = 15;
  localparam EVENTS = 6;
  localparam THRESHOLDS = `NYK_EXT_MAX;
  localparam [THRESHOLDS*16-1:0] THRESHOLD_RESET = {
    16'h0B9E, 16'h0BCD, 16'h0C00, 16'h0C35, 16'h0C6F, 16'h0CAC, 16'h0D12, 16'h0D80
  };  // THRESHOLD[7] down to THRESHOLD[0]

  // Counter order, as in the register map
  localparam COUNT_FRAMES_RECEIVED = 0;
  localparam COUNT_FRAMES_DELIVERED = 1;
  localparam COUNT_FRAMES_UNCORRECTABLE = 2;
  localparam COUNT_FILL_FRAMES_IN = 3;
  localparam COUNT_FRAMES_SENT = 4;
  localparam COUNT_FILL_FRAMES_SENT = 5;
  localparam COUNT_CORRECTED_BITS = 6;
  localparam COUNT_CHECKED_BITS = 7;
  localparam COUNT_ITERATIONS = 8;
  localparam COUNT_CONTROL_WORDS_FAILED = 9;
  localparam COUNT_HEADERS_MISSED = 10;
  localparam COUNT_LOCKS_LOST = 11;
  localparam COUNT_FRAMES_DROPPED = 12;
  localparam COUNT_FRAMES_STOPPED = 13;
  localparam COUNT_FRAMING_ERRORS = 14;
  localparam INCREMENT_W = 14;

  // Protection and the byte address bits are ignored, and no register has a
  // field above bit 15. LIFT is common to every unit and has no use here.
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *) wire [31:0] unused_lift = LIFT;
  (* unused *) wire unused_inputs = &{
    1'b0,
    s_axil_awprot,
    s_axil_arprot,
    s_axil_awaddr[1:0],
    s_axil_araddr[1:0],
    s_axil_wdata[31:16],
    s_axil_wstrb[3:2]
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // REGISTERS
  reg forced_reg;
  reg [`NYK_RATE_W-1:0] forced_rate_reg;
  reg early_stop_reg;
  reg [4:0] hunt_threshold_reg;
  reg [15:0] lane_class_reg;
  reg [15:0] threshold_shadow_reg[0:THRESHOLDS-1];
  reg [15:0] threshold_reg[0:THRESHOLDS-1];
  reg [15:0] hysteresis_shadow_reg;
  reg [15:0] hysteresis_reg;
  reg shaped_reg;
  reg [`NYK_SHAPE_PRIOR_W-1:0] prior_reg;
  reg [15:0] shape_offset_reg;
  reg [EVENTS-1:0] irq_status_reg;
  reg [EVENTS-1:0] irq_enable_reg;
  reg irq_reg;
  reg [31:0] status_reg;
  reg [31:0] estimate_reg;

  // WRITE CHANNEL
  reg aw_held_reg;
  reg [WORD_W-1:0] aw_word_reg;
  reg w_held_reg;
  reg [15:0] w_data_reg;
  reg [1:0] w_strb_reg;
  reg bvalid_reg;
  reg [1:0] bresp_reg;

  // WRITE DECODE
  wire write_execute = aw_held_reg && w_held_reg;
  wire [15:0] strobe_mask = {{8{w_strb_reg[1]}}, {8{w_strb_reg[0]}}};
  wire [31:0] config_value = {23'd0, early_stop_reg, forced_rate_reg, 3'd0, forced_reg};
  wire [15:0] config_merged = (config_value[15:0] & ~strobe_mask) | (w_data_reg & strobe_mask);

  // CONFIG bits 3:1 and 15:9 are reserved.
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *) wire unused_config = &{1'b0, config_merged[15:9], config_merged[3:1]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [EVENTS-1:0] written_bits = w_data_reg[EVENTS-1:0] & strobe_mask[EVENTS-1:0];
  wire threshold_word = (aw_word_reg[WORD_W-1:3] == WORD_THRESHOLD[WORD_W-1:3]);
  wire counter_word = (aw_word_reg >= WORD_COUNTERS) && (aw_word_reg < WORD_COUNTERS_END);

  reg write_mapped;
  reg write_read_only;
  always @(*) begin
    write_mapped    = 1'b1;
    write_read_only = 1'b0;
    case (aw_word_reg)
      WORD_ID, WORD_STATUS, WORD_ESTIMATE: write_read_only = 1'b1;
      WORD_CONFIG, WORD_SYNC_CONFIG, WORD_EST_CONFIG, WORD_HYSTERESIS, WORD_TABLE_COMMIT,
      WORD_IRQ_STATUS, WORD_IRQ_ENABLE, WORD_COUNTER_CONTROL, WORD_SHAPE, WORD_SHAPE_OFFSET:
      write_mapped = 1'b1;
      default: begin
        write_mapped    = threshold_word || counter_word;
        write_read_only = counter_word;
      end
    endcase
  end

  wire rate_refused = (aw_word_reg == WORD_CONFIG) && (config_merged[7:4] > `NYK_RATE_MAX);
  wire write_error = !write_mapped || write_read_only || rate_refused;
  wire write_commit = write_execute && !write_error;

  wire commit_tables = write_commit && (aw_word_reg == WORD_TABLE_COMMIT) && written_bits[0];
  wire take_snapshot = write_commit && (aw_word_reg == WORD_COUNTER_CONTROL) && written_bits[0];
  wire clear_counters = write_commit && (aw_word_reg == WORD_COUNTER_CONTROL) && written_bits[1];
  wire [EVENTS-1:0] irq_clear = (write_commit && aw_word_reg == WORD_IRQ_STATUS) ?
      written_bits[EVENTS-1:0] : {EVENTS{1'b0}};

  assign s_axil_awready = !rst && !aw_held_reg && !bvalid_reg;
  assign s_axil_wready  = !rst && !w_held_reg && !bvalid_reg;
  assign s_axil_bvalid  = bvalid_reg && !rst;
  assign s_axil_bresp   = bresp_reg;


  always @(posedge clk) begin
    if (rst) begin
      aw_held_reg <= 1'b0;
      aw_word_reg <= {WORD_W{1'b0}};
      w_held_reg  <= 1'b0;
      w_data_reg  <= 16'd0;
      w_strb_reg  <= 2'd0;
      bvalid_reg  <= 1'b0;
      bresp_reg   <= RESP_OKAY;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held_reg <= 1'b1;
        aw_word_reg <= s_axil_awaddr[11:2];
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held_reg <= 1'b1;
        w_data_reg <= s_axil_wdata[15:0];
        w_strb_reg <= s_axil_wstrb[1:0];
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

  // CONFIGURATION REGISTERS
  integer index;
  always @(posedge clk) begin
    if (rst) begin
      forced_reg            <= 1'b0;
      forced_rate_reg       <= `NYK_RATE_RESET;
      early_stop_reg        <= 1'b1;
      hunt_threshold_reg    <= `NYK_HUNT_THRESHOLD_RESET;
      lane_class_reg        <= 16'hAAAA;
      hysteresis_shadow_reg <= 16'h0080;
      hysteresis_reg        <= 16'h0080;
      irq_enable_reg        <= {EVENTS{1'b0}};
      shaped_reg            <= 1'b0;
      prior_reg             <= {`NYK_SHAPE_PRIOR_W{1'b0}};
      shape_offset_reg      <= 16'd0;
      for (index = 0; index < THRESHOLDS; index = index + 1) begin
        threshold_shadow_reg[index] <= THRESHOLD_RESET[index*16+:16];
        threshold_reg[index]        <= THRESHOLD_RESET[index*16+:16];
      end
    end else begin
      if (write_commit) begin
        case (aw_word_reg)
          WORD_CONFIG: begin
            forced_reg      <= config_merged[0];
            forced_rate_reg <= config_merged[7:4];
            early_stop_reg  <= config_merged[8];
          end
          WORD_SYNC_CONFIG: begin
            if (w_strb_reg[0]) hunt_threshold_reg <= w_data_reg[4:0];
          end
          WORD_EST_CONFIG: begin
            if (w_strb_reg[0]) lane_class_reg[7:0] <= w_data_reg[7:0];
            if (w_strb_reg[1]) lane_class_reg[15:8] <= w_data_reg[15:8];
          end
          WORD_HYSTERESIS: begin
            if (w_strb_reg[0]) hysteresis_shadow_reg[7:0] <= w_data_reg[7:0];
            if (w_strb_reg[1]) hysteresis_shadow_reg[15:8] <= w_data_reg[15:8];
          end
          WORD_IRQ_ENABLE: begin
            if (w_strb_reg[0]) irq_enable_reg <= w_data_reg[EVENTS-1:0];
          end
          WORD_SHAPE: begin
            if (w_strb_reg[0]) shaped_reg <= w_data_reg[0];
            if (w_strb_reg[1]) prior_reg <= w_data_reg[8+:`NYK_SHAPE_PRIOR_W];
          end
          WORD_SHAPE_OFFSET: begin
            if (w_strb_reg[0]) shape_offset_reg[7:0] <= w_data_reg[7:0];
            if (w_strb_reg[1]) shape_offset_reg[15:8] <= w_data_reg[15:8];
          end
          default: begin
            if (threshold_word) begin
              if (w_strb_reg[0]) threshold_shadow_reg[aw_word_reg[2:0]][7:0] <= w_data_reg[7:0];
              if (w_strb_reg[1]) threshold_shadow_reg[aw_word_reg[2:0]][15:8] <= w_data_reg[15:8];
            end
          end
        endcase
      end
      if (commit_tables) begin
        hysteresis_reg <= hysteresis_shadow_reg;
        for (index = 0; index < THRESHOLDS; index = index + 1) begin
          threshold_reg[index] <= threshold_shadow_reg[index];
        end
      end
    end
  end

  assign cfg_forced         = forced_reg;
  assign cfg_forced_rate    = forced_rate_reg;
  assign cfg_early_stop     = early_stop_reg;
  assign cfg_hunt_threshold = hunt_threshold_reg;
  assign cfg_lane_class     = lane_class_reg;
  assign cfg_hysteresis     = hysteresis_reg;
  assign cfg_shaped         = shaped_reg;
  assign cfg_prior          = prior_reg;
  assign cfg_shape_offset   = shape_offset_reg;

  genvar rate;
  generate
    for (rate = 0; rate < THRESHOLDS; rate = rate + 1) begin : g_threshold
      assign cfg_threshold[rate*16+:16] = threshold_reg[rate];
    end
  endgenerate

  // STATUS AND INTERRUPT
  wire [EVENTS-1:0] events = {
    ev_rx_rate_change,
    ev_frame_stopped,
    ev_framing_error,
    ev_frame_uncorrectable,
    ev_frame_dropped,
    ev_lock_lost
  };

  always @(posedge clk) begin
    if (rst) begin
      irq_status_reg <= {EVENTS{1'b0}};
      irq_reg        <= 1'b0;
      status_reg     <= 32'd0;
      estimate_reg   <= 32'd0;
    end else begin
      irq_status_reg <= (irq_status_reg & ~irq_clear) | events;
      irq_reg <= |(irq_status_reg & irq_enable_reg);
      status_reg <= {
        8'd0, our_request, peer_request, tx_next, tx_rate, rx_rate, 2'd0, tx_pending, rx_locked
      };
      estimate_reg <= {estimate_valid, 15'd0, estimate};
    end
  end

  assign irq = irq_reg && !rst;

  // COUNTERS
  // Increments are registered. The snapshot is taken in the cycle its write
  // executes, so a read in the next cycle already sees it, and it holds the
  // events up to the cycle before. The clear is registered with the
  // increments, so the events of its own cycle are kept.
  reg  [INCREMENT_W-1:0] increment_reg[0:COUNTERS-1];
  reg                    clear_reg;
  wire [INCREMENT_W-1:0] increment    [0:COUNTERS-1];
  wire [           31:0] counter_value[        0:15];  // the last entry reads as zero

  assign increment[COUNT_FRAMES_RECEIVED] = {13'd0, ev_frame_received};
  assign increment[COUNT_FRAMES_DELIVERED] = {13'd0, ev_frame_delivered};
  assign increment[COUNT_FRAMES_UNCORRECTABLE] = {13'd0, ev_frame_uncorrectable};
  assign increment[COUNT_FILL_FRAMES_IN] = {13'd0, ev_fill_received};
  assign increment[COUNT_FRAMES_SENT] = {13'd0, ev_frame_sent};
  assign increment[COUNT_FILL_FRAMES_SENT] = {13'd0, ev_fill_sent};
  assign increment[COUNT_CORRECTED_BITS] = check_done ? check_corrected : 14'd0;
  assign increment[COUNT_CHECKED_BITS] = check_done ? check_bits : 14'd0;
  assign increment[COUNT_ITERATIONS] = check_done ? {10'd0, check_iterations} : 14'd0;
  assign increment[COUNT_CONTROL_WORDS_FAILED] = {13'd0, ev_cw_failed};
  assign increment[COUNT_HEADERS_MISSED] = {13'd0, ev_header_missed};
  assign increment[COUNT_LOCKS_LOST] = {13'd0, ev_lock_lost};
  assign increment[COUNT_FRAMES_DROPPED] = {13'd0, ev_frame_dropped};
  assign increment[COUNT_FRAMES_STOPPED] = {13'd0, ev_frame_stopped};
  assign increment[COUNT_FRAMING_ERRORS] = {13'd0, ev_framing_error};

  always @(posedge clk) begin
    if (rst) begin
      clear_reg <= 1'b0;
      for (index = 0; index < COUNTERS; index = index + 1) begin
        increment_reg[index] <= {INCREMENT_W{1'b0}};
      end
    end else begin
      clear_reg <= clear_counters;
      for (index = 0; index < COUNTERS; index = index + 1) begin
        increment_reg[index] <= increment[index];
      end
    end
  end

  assign counter_value[15] = 32'd0;

  genvar counter;
  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_counter
      nyk_csr_counter #(
          .INCREMENT_W(INCREMENT_W)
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

  wire        read_threshold = (ar_word_reg[WORD_W-1:3] == WORD_THRESHOLD[WORD_W-1:3]);
  wire        read_counter = (ar_word_reg >= WORD_COUNTERS) && (ar_word_reg < WORD_COUNTERS_END);
  wire [ 3:0] counter_index = ar_word_reg[3:0];  // counters start at a multiple of 16 words

  reg  [31:0] read_value;
  reg         read_mapped;
  always @(*) begin
    read_mapped = 1'b1;
    read_value  = 32'd0;
    case (ar_word_reg)
      WORD_ID: read_value = ID_VALUE;
      WORD_CONFIG: read_value = config_value;
      WORD_SYNC_CONFIG: read_value = {27'd0, hunt_threshold_reg};
      WORD_EST_CONFIG: read_value = {16'd0, lane_class_reg};
      WORD_STATUS: read_value = status_reg;
      WORD_ESTIMATE: read_value = estimate_reg;
      WORD_HYSTERESIS: read_value = {16'd0, hysteresis_shadow_reg};
      WORD_TABLE_COMMIT, WORD_COUNTER_CONTROL: read_value = 32'd0;
      WORD_IRQ_STATUS: read_value = {{(32 - EVENTS) {1'b0}}, irq_status_reg};
      WORD_IRQ_ENABLE: read_value = {{(32 - EVENTS) {1'b0}}, irq_enable_reg};
      WORD_SHAPE: read_value = {19'd0, prior_reg, 7'd0, shaped_reg};
      WORD_SHAPE_OFFSET: read_value = {16'd0, shape_offset_reg};
      default: begin
        read_mapped = read_threshold || read_counter;
        if (read_threshold) read_value = {16'd0, threshold_shadow_reg[ar_word_reg[2:0]]};
        else if (read_counter) read_value = counter_value[counter_index];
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
