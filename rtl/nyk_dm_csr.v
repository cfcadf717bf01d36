// AXI4-Lite registers, counters and interrupt of the distribution matcher.
`include "nyk_defs.vh"

module nyk_dm_csr #(
    parameter LIFT = `NYK_LIFT
) (
    input  wire                        clk,
    input  wire                        rst,
    // AXI4-Lite
    input  wire [                11:0] s_axil_awaddr,
    input  wire [                 2:0] s_axil_awprot,
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    input  wire [                31:0] s_axil_wdata,
    input  wire [                 3:0] s_axil_wstrb,
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    output wire [                 1:0] s_axil_bresp,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    input  wire [                11:0] s_axil_araddr,
    input  wire [                 2:0] s_axil_arprot,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    output wire [                31:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp,
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,
    output wire                        irq,
    // Settings
    output wire                        tx_enable,
    output wire [`NYK_DM_WEIGHT_W-1:0] tx_weight,
    output wire                        rx_enable,
    output wire [`NYK_DM_WEIGHT_W-1:0] rx_weight,
    output wire [ `NYK_DM_GUARD_W-1:0] rx_guard,
    // Transmit events
    input  wire                        tx_frame_sent,
    input  wire                        tx_frame_shaped,
    input  wire                        tx_underrun,
    // Receive events and status
    input  wire                        rx_packet_done,
    input  wire                        rx_packet_shaped,
    input  wire                        rx_packet_bad,
    input  wire [ `NYK_DM_BLOCK_W-1:0] rx_packet_weight_errors,
    input  wire                        rx_framing_error,
    input  wire                        rx_frame_begin,
    input  wire [`NYK_DM_WEIGHT_W-1:0] rx_begin_weight,
    input  wire                        rx_busy
);

  // REGISTER MAP
  localparam [9:0] WORD_ID = 10'h000;
  localparam [9:0] WORD_CONTROL = 10'h001;
  localparam [9:0] WORD_TX_COMPOSITION = 10'h002;
  localparam [9:0] WORD_RX_COMPOSITION = 10'h003;
  localparam [9:0] WORD_STATUS = 10'h004;
  localparam [9:0] WORD_IRQ_STATUS = 10'h005;
  localparam [9:0] WORD_IRQ_ENABLE = 10'h006;
  localparam [9:0] WORD_COUNTER_CONTROL = 10'h007;
  localparam [9:0] WORD_COUNTERS = 10'h040;  // 0x100, eight words

  localparam WEIGHT_W = `NYK_DM_WEIGHT_W;
  localparam GUARD_W = `NYK_DM_GUARD_W;
  localparam EVENTS = `NYK_DM_EVENTS;
  localparam COUNTERS = `NYK_DM_COUNTERS;
  localparam BLOCK_COUNT_W = `NYK_DM_BLOCK_W;
  localparam [31:0] WEIGHT_MAX_VALUE = LIFT / 4;  // N/2
  localparam [WEIGHT_W-1:0] WEIGHT_MAX = WEIGHT_MAX_VALUE[WEIGHT_W-1:0];
  localparam [BLOCK_COUNT_W-1:0] FRAME_BLOCKS = `NYK_DM_BLOCKS;
  localparam GUARD_LSB = 8;

  // Event bits
  localparam EVENT_WEIGHT_ERROR = 0;
  localparam EVENT_FLAGGED = 1;
  localparam EVENT_UNDERRUN = 2;
  localparam EVENT_FRAMING_ERROR = 3;

  // Counter order, as in the register map
  localparam COUNT_TX_FRAMES = 0;
  localparam COUNT_TX_BLOCKS = 1;
  localparam COUNT_TX_UNDERRUNS = 2;
  localparam COUNT_RX_FRAMES = 3;
  localparam COUNT_RX_BLOCKS = 4;
  localparam COUNT_RX_WEIGHT_ERRORS = 5;
  localparam COUNT_RX_FLAGGED = 6;
  localparam COUNT_RX_FRAMING_ERRORS = 7;

  // HANDSHAKE
  wire        write_execute;
  wire [ 9:0] write_word;
  wire [31:0] write_data;
  wire [ 3:0] write_strobe;
  wire        write_error;
  wire        read_execute;
  wire [ 9:0] read_word;
  reg  [31:0] read_value;
  reg         read_mapped;

  nyk_dm_axil u_nyk_dm_axil (
      .clk           (clk),
      .rst           (rst),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .write_execute (write_execute),
      .write_word    (write_word),
      .write_data    (write_data),
      .write_strobe  (write_strobe),
      .write_error   (write_error),
      .read_execute  (read_execute),
      .read_word     (read_word),
      .read_value    (read_value),
      .read_error    (!read_mapped)
  );

  // Protection is ignored, and no field sits at bit 7 or above bit 11.
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *)
  wire unused_inputs = &{1'b0, s_axil_awprot, s_axil_arprot, write_data[31:12], write_data[7], write_strobe[3:2], read_execute};
  /* verilator lint_on UNUSEDSIGNAL */

  // SETTINGS
  reg tx_enable_reg;
  reg rx_enable_reg;
  reg [WEIGHT_W-1:0] tx_weight_reg;
  reg [WEIGHT_W-1:0] rx_weight_reg;
  reg [GUARD_W-1:0] rx_guard_reg;
  reg [EVENTS-1:0] irq_status_reg;
  reg [EVENTS-1:0] irq_enable_reg;
  reg irq_reg;
  reg [WEIGHT_W-1:0] status_weight_reg;

  // WRITE DECODE
  wire [WEIGHT_W-1:0] tx_weight_merged = write_strobe[0] ? write_data[WEIGHT_W-1:0] : tx_weight_reg;
  wire [WEIGHT_W-1:0] rx_weight_merged = write_strobe[0] ? write_data[WEIGHT_W-1:0] : rx_weight_reg;
  wire [GUARD_W-1:0] rx_guard_merged = write_strobe[1] ?
      write_data[GUARD_LSB+:GUARD_W] : rx_guard_reg;
  wire [EVENTS-1:0] written_bits = write_data[EVENTS-1:0] & {EVENTS{write_strobe[0]}};
  wire counter_word = write_word[9:3] == WORD_COUNTERS[9:3];

  reg write_mapped;
  reg write_read_only;
  always @(*) begin
    write_mapped    = 1'b1;
    write_read_only = 1'b0;
    case (write_word)
      WORD_ID, WORD_STATUS: write_read_only = 1'b1;
      WORD_CONTROL, WORD_TX_COMPOSITION, WORD_RX_COMPOSITION: write_mapped = 1'b1;
      WORD_IRQ_STATUS, WORD_IRQ_ENABLE, WORD_COUNTER_CONTROL: write_mapped = 1'b1;
      default: begin
        write_mapped    = counter_word;
        write_read_only = counter_word;
      end
    endcase
  end

  // Range checks on the values after the strobes are merged
  reg write_refused;
  always @(*) begin
    case (write_word)
      WORD_TX_COMPOSITION: write_refused = tx_weight_merged > WEIGHT_MAX;
      WORD_RX_COMPOSITION: write_refused = rx_weight_merged > WEIGHT_MAX;
      default: write_refused = 1'b0;
    endcase
  end

  assign write_error = !write_mapped || write_read_only || write_refused;
  wire write_commit = write_execute && !write_error;

  wire counter_command = write_commit && (write_word == WORD_COUNTER_CONTROL);
  wire take_snapshot = counter_command && written_bits[0];
  wire clear_counters = counter_command && written_bits[1];
  wire [EVENTS-1:0] irq_clear = (write_commit && (write_word == WORD_IRQ_STATUS)) ?
      written_bits : {EVENTS{1'b0}};

  // SETTING REGISTERS
  always @(posedge clk) begin
    if (rst) begin
      tx_enable_reg  <= 1'b1;
      rx_enable_reg  <= 1'b1;
      tx_weight_reg  <= {WEIGHT_W{1'b0}};
      rx_weight_reg  <= {WEIGHT_W{1'b0}};
      rx_guard_reg   <= `NYK_DM_GUARD_RESET;
      irq_enable_reg <= {EVENTS{1'b0}};
    end else if (write_commit) begin
      case (write_word)
        WORD_CONTROL: begin
          if (write_strobe[0]) begin
            tx_enable_reg <= write_data[0];
            rx_enable_reg <= write_data[1];
          end
        end
        WORD_TX_COMPOSITION: tx_weight_reg <= tx_weight_merged;
        WORD_RX_COMPOSITION: begin
          rx_weight_reg <= rx_weight_merged;
          rx_guard_reg  <= rx_guard_merged;
        end
        WORD_IRQ_ENABLE: begin
          if (write_strobe[0]) irq_enable_reg <= write_data[EVENTS-1:0];
        end
        default: ;
      endcase
    end
  end

  assign tx_enable = tx_enable_reg;
  assign tx_weight = tx_weight_reg;
  assign rx_enable = rx_enable_reg;
  assign rx_weight = rx_weight_reg;
  assign rx_guard  = rx_guard_reg;

  // STATUS AND INTERRUPT
  wire [EVENTS-1:0] events;
  assign events[EVENT_WEIGHT_ERROR] = rx_packet_done && (rx_packet_weight_errors != {BLOCK_COUNT_W{1'b0}});
  assign events[EVENT_FLAGGED] = rx_packet_done && rx_packet_bad;
  assign events[EVENT_UNDERRUN] = tx_underrun;
  assign events[EVENT_FRAMING_ERROR] = rx_framing_error;

  always @(posedge clk) begin
    if (rst) begin
      irq_status_reg    <= {EVENTS{1'b0}};
      irq_reg           <= 1'b0;
      status_weight_reg <= {WEIGHT_W{1'b0}};
    end else begin
      irq_status_reg <= (irq_status_reg & ~irq_clear) | events;
      irq_reg        <= |(irq_status_reg & irq_enable_reg);
      if (rx_frame_begin) status_weight_reg <= rx_begin_weight;
    end
  end

  assign irq = irq_reg && !rst;

  // COUNTERS
  // Increments are registered, so a snapshot holds the events up to the
  // cycle before its own and a clear keeps the event of its own cycle.
  reg                      tx_frames_reg;
  reg  [BLOCK_COUNT_W-1:0] tx_blocks_reg;
  reg                      tx_underruns_reg;
  reg                      rx_frames_reg;
  reg  [BLOCK_COUNT_W-1:0] rx_blocks_reg;
  reg  [BLOCK_COUNT_W-1:0] rx_weight_errors_reg;
  reg                      rx_flagged_reg;
  reg                      rx_framing_errors_reg;
  reg                      clear_reg;
  wire [             31:0] counter_value         [0:COUNTERS-1];

  always @(posedge clk) begin
    if (rst) begin
      tx_frames_reg         <= 1'b0;
      tx_blocks_reg         <= {BLOCK_COUNT_W{1'b0}};
      tx_underruns_reg      <= 1'b0;
      rx_frames_reg         <= 1'b0;
      rx_blocks_reg         <= {BLOCK_COUNT_W{1'b0}};
      rx_weight_errors_reg  <= {BLOCK_COUNT_W{1'b0}};
      rx_flagged_reg        <= 1'b0;
      rx_framing_errors_reg <= 1'b0;
      clear_reg             <= 1'b0;
    end else begin
      tx_frames_reg <= tx_frame_sent;
      tx_blocks_reg <= (tx_frame_sent && tx_frame_shaped) ? FRAME_BLOCKS : {BLOCK_COUNT_W{1'b0}};
      tx_underruns_reg <= tx_underrun;
      rx_frames_reg <= rx_packet_done;
      rx_blocks_reg <= (rx_packet_done && rx_packet_shaped) ? FRAME_BLOCKS : {BLOCK_COUNT_W{1'b0}};
      rx_weight_errors_reg <= rx_packet_done ? rx_packet_weight_errors : {BLOCK_COUNT_W{1'b0}};
      rx_flagged_reg <= rx_packet_done && rx_packet_bad;
      rx_framing_errors_reg <= rx_framing_error;
      clear_reg <= clear_counters;
    end
  end

  nyk_csr_counter #(
      .INCREMENT_W(1)
  ) u_tx_frames (
      .clk           (clk),
      .rst           (rst),
      .increment     (tx_frames_reg),
      .snapshot      (take_snapshot),
      .clear         (clear_reg),
      .snapshot_value(counter_value[COUNT_TX_FRAMES])
  );

  nyk_csr_counter #(
      .INCREMENT_W(BLOCK_COUNT_W)
  ) u_tx_blocks (
      .clk           (clk),
      .rst           (rst),
      .increment     (tx_blocks_reg),
      .snapshot      (take_snapshot),
      .clear         (clear_reg),
      .snapshot_value(counter_value[COUNT_TX_BLOCKS])
  );

  nyk_csr_counter #(
      .INCREMENT_W(1)
  ) u_tx_underruns (
      .clk           (clk),
      .rst           (rst),
      .increment     (tx_underruns_reg),
      .snapshot      (take_snapshot),
      .clear         (clear_reg),
      .snapshot_value(counter_value[COUNT_TX_UNDERRUNS])
  );

  nyk_csr_counter #(
      .INCREMENT_W(1)
  ) u_rx_frames (
      .clk           (clk),
      .rst           (rst),
      .increment     (rx_frames_reg),
      .snapshot      (take_snapshot),
      .clear         (clear_reg),
      .snapshot_value(counter_value[COUNT_RX_FRAMES])
  );

  nyk_csr_counter #(
      .INCREMENT_W(BLOCK_COUNT_W)
  ) u_rx_blocks (
      .clk           (clk),
      .rst           (rst),
      .increment     (rx_blocks_reg),
      .snapshot      (take_snapshot),
      .clear         (clear_reg),
      .snapshot_value(counter_value[COUNT_RX_BLOCKS])
  );

  nyk_csr_counter #(
      .INCREMENT_W(BLOCK_COUNT_W)
  ) u_rx_weight_errors (
      .clk           (clk),
      .rst           (rst),
      .increment     (rx_weight_errors_reg),
      .snapshot      (take_snapshot),
      .clear         (clear_reg),
      .snapshot_value(counter_value[COUNT_RX_WEIGHT_ERRORS])
  );

  nyk_csr_counter #(
      .INCREMENT_W(1)
  ) u_rx_flagged (
      .clk           (clk),
      .rst           (rst),
      .increment     (rx_flagged_reg),
      .snapshot      (take_snapshot),
      .clear         (clear_reg),
      .snapshot_value(counter_value[COUNT_RX_FLAGGED])
  );

  nyk_csr_counter #(
      .INCREMENT_W(1)
  ) u_rx_framing_errors (
      .clk           (clk),
      .rst           (rst),
      .increment     (rx_framing_errors_reg),
      .snapshot      (take_snapshot),
      .clear         (clear_reg),
      .snapshot_value(counter_value[COUNT_RX_FRAMING_ERRORS])
  );

  // READ DECODE
  wire read_counter = read_word[9:3] == WORD_COUNTERS[9:3];
  wire [31:0] control_value = {30'd0, rx_enable_reg, tx_enable_reg};
  wire [31:0] rx_composition_value = {20'd0, rx_guard_reg, 1'b0, rx_weight_reg};
  wire [31:0] status_value = {23'd0, rx_busy, 1'b0, status_weight_reg};

  always @(*) begin
    read_mapped = 1'b1;
    read_value  = 32'd0;
    case (read_word)
      WORD_ID: read_value = `NYK_DM_ID_VALUE;
      WORD_CONTROL: read_value = control_value;
      WORD_TX_COMPOSITION: read_value = {{(32 - WEIGHT_W) {1'b0}}, tx_weight_reg};
      WORD_RX_COMPOSITION: read_value = rx_composition_value;
      WORD_STATUS: read_value = status_value;
      WORD_IRQ_STATUS: read_value = {{(32 - EVENTS) {1'b0}}, irq_status_reg};
      WORD_IRQ_ENABLE: read_value = {{(32 - EVENTS) {1'b0}}, irq_enable_reg};
      WORD_COUNTER_CONTROL: read_value = 32'd0;
      default: begin
        read_mapped = read_counter;
        if (read_counter) read_value = counter_value[read_word[2:0]];
      end
    endcase
  end

endmodule
