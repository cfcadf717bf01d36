// LLR magnitude histogram of the open window, copied to a snapshot at every honoured frame end.
`include "nyk_defs.vh"

module nyk_est_hist (
    input  wire                                    clk,
    input  wire                                    rst,
    input  wire [              `NYK_LLR_BUS_W-1:0] s_llr_data,
    input  wire                                    s_llr_valid,
    input  wire                                    frame_end,
    input  wire                                    rx_locked,
    input  wire [                 `NYK_LINE_W-1:0] cfg_lane_class,
    output reg                                     snapshot_valid,
    output reg  [             `NYK_EST_BEAT_W-1:0] snapshot_beats,
    output reg  [`NYK_EST_BINS*`NYK_EST_BIN_W-1:0] snapshot_bins    // bin b at bits 16b+15..16b
);

  localparam LANES = `NYK_LINE_W;
  localparam LLR_W = `NYK_LLR_W;
  localparam MAG_W = 4;
  localparam BIN_INDEX_W = MAG_W + 1;  // class above magnitude
  localparam BINS = `NYK_EST_BINS;
  localparam BIN_W = `NYK_EST_BIN_W;
  localparam HALF_LANES = LANES / 2;
  localparam HALF_W = 4;
  localparam COUNT_W = 5;
  localparam BEAT_W = `NYK_EST_BEAT_W;
  localparam [BEAT_W-1:0] BEAT_LIMIT = {BEAT_W{1'b1}};

  integer lane;
  integer bin;
  integer half;

  // LANE DECODE
  reg [BIN_INDEX_W-1:0] lane_bin_reg[0:LANES-1];
  reg beat_1_reg;
  reg close_1_reg;
  reg hold_1_reg;
  reg [LLR_W-1:0] llr;
  reg [LLR_W-1:0] negated;
  reg [MAG_W-1:0] magnitude[0:LANES-1];

  // -16 has no positive twin and reads as 15
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      llr = s_llr_data[lane*LLR_W+:LLR_W];
      negated = ~llr + 1'b1;
      if (!llr[LLR_W-1]) magnitude[lane] = llr[MAG_W-1:0];
      else if (negated[LLR_W-1]) magnitude[lane] = {MAG_W{1'b1}};
      else magnitude[lane] = negated[MAG_W-1:0];
    end
  end

  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_bin_reg[lane] <= {cfg_lane_class[lane], magnitude[lane]};
    end
  end

  // PULSE SPACING
  // A pulse within 128 cycles of the last honoured one is ignored, because a
  // frame of undecided length can close late and its successor soon after.
  localparam GAP_W = 7;
  localparam [GAP_W-1:0] GAP_OPEN = {GAP_W{1'b1}};
  reg  [GAP_W-1:0] gap_reg;
  wire             honoured = frame_end && rx_locked && (gap_reg == GAP_OPEN);

  always @(posedge clk) begin
    if (rst) gap_reg <= GAP_OPEN;
    else if (honoured) gap_reg <= {GAP_W{1'b0}};
    else if (gap_reg != GAP_OPEN) gap_reg <= gap_reg + 1'b1;
  end

  always @(posedge clk) begin
    if (rst) begin
      beat_1_reg  <= 1'b0;
      close_1_reg <= 1'b0;
      hold_1_reg  <= 1'b0;
    end else begin
      beat_1_reg  <= s_llr_valid && rx_locked;
      close_1_reg <= honoured;
      hold_1_reg  <= !rx_locked;
    end
  end

  // HALF-BEAT COUNTS
  reg [HALF_W-1:0] half_count[0:2*BINS-1];
  reg [HALF_W-1:0] half_count_reg[0:2*BINS-1];
  reg beat_2_reg;
  reg close_2_reg;
  reg hold_2_reg;

  always @(*) begin
    for (bin = 0; bin < BINS; bin = bin + 1) begin
      for (half = 0; half < 2; half = half + 1) begin
        half_count[2*bin+half] = {HALF_W{1'b0}};
        for (lane = 0; lane < HALF_LANES; lane = lane + 1) begin
          if (lane_bin_reg[half*HALF_LANES+lane] == bin[BIN_INDEX_W-1:0]) begin
            half_count[2*bin+half] = half_count[2*bin+half] + 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (bin = 0; bin < 2 * BINS; bin = bin + 1) begin
      half_count_reg[bin] <= half_count[bin];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      beat_2_reg  <= 1'b0;
      close_2_reg <= 1'b0;
      hold_2_reg  <= 1'b0;
    end else begin
      beat_2_reg  <= beat_1_reg;
      close_2_reg <= close_1_reg;
      hold_2_reg  <= hold_1_reg;
    end
  end

  // BEAT COUNTS PER BIN
  reg [COUNT_W-1:0] bin_count_reg[0:BINS-1];
  reg beat_3_reg;
  reg close_3_reg;
  reg hold_3_reg;

  always @(posedge clk) begin
    for (bin = 0; bin < BINS; bin = bin + 1) begin
      bin_count_reg[bin] <= {1'b0, half_count_reg[2*bin]} + {1'b0, half_count_reg[2*bin+1]};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      beat_3_reg  <= 1'b0;
      close_3_reg <= 1'b0;
      hold_3_reg  <= 1'b0;
    end else begin
      beat_3_reg  <= beat_2_reg;
      close_3_reg <= close_2_reg;
      hold_3_reg  <= hold_2_reg;
    end
  end

  // BINS AND BEAT COUNTER
  // Bins wrap by design. A window long enough to wrap one also saturates the
  // beat counter, and such a window is skipped.
  reg [BIN_W-1:0] bin_reg[0:BINS-1];
  reg [BIN_W-1:0] bin_sum[0:BINS-1];
  reg [BEAT_W-1:0] beats_reg;
  wire [BEAT_W-1:0] beats_sum = (beat_3_reg && (beats_reg != BEAT_LIMIT)) ?
      beats_reg + 1'b1 : beats_reg;

  // The counts are qualified only here, so that beats in flight at a reset
  // never reach the bins.
  always @(*) begin
    for (bin = 0; bin < BINS; bin = bin + 1) begin
      bin_sum[bin] = bin_reg[bin];
      if (beat_3_reg) begin
        bin_sum[bin] = bin_reg[bin] + {{(BIN_W - COUNT_W) {1'b0}}, bin_count_reg[bin]};
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      for (bin = 0; bin < BINS; bin = bin + 1) bin_reg[bin] <= {BIN_W{1'b0}};
      beats_reg <= {BEAT_W{1'b0}};
    end else if (hold_3_reg || close_3_reg) begin
      for (bin = 0; bin < BINS; bin = bin + 1) bin_reg[bin] <= {BIN_W{1'b0}};
      beats_reg <= {BEAT_W{1'b0}};
    end else begin
      for (bin = 0; bin < BINS; bin = bin + 1) bin_reg[bin] <= bin_sum[bin];
      beats_reg <= beats_sum;
    end
  end

  // SNAPSHOT
  // The beat of the pulse cycle still belongs to the closing window.
  always @(posedge clk) begin
    if (rst) begin
      snapshot_valid <= 1'b0;
      snapshot_beats <= {BEAT_W{1'b0}};
      snapshot_bins  <= {BINS * BIN_W{1'b0}};
    end else begin
      snapshot_valid <= close_3_reg;
      if (close_3_reg) begin
        snapshot_beats <= beats_sum;
        for (bin = 0; bin < BINS; bin = bin + 1) begin
          snapshot_bins[bin*BIN_W+:BIN_W] <= bin_sum[bin];
        end
      end
    end
  end

endmodule
