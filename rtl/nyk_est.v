// Es/N0 estimator and rate recommender of the receive path.
`include "nyk_defs.vh"

module nyk_est #(
    parameter LIFT = `NYK_LIFT
) (
    input  wire                                    clk,
    input  wire                                    rst,
    input  wire [              `NYK_LLR_BUS_W-1:0] s_llr_data,
    input  wire                                    s_llr_valid,
    input  wire                                    frame_end,
    input  wire                                    rx_locked,
    input  wire [                 `NYK_LINE_W-1:0] cfg_lane_class,
    input  wire [`NYK_EXT_MAX*`NYK_ESTIMATE_W-1:0] cfg_threshold,
    input  wire [             `NYK_ESTIMATE_W-1:0] cfg_hysteresis,
    input  wire                                    cfg_shaped,
    input  wire [             `NYK_ESTIMATE_W-1:0] cfg_shape_offset,
    output wire [                 `NYK_RATE_W-1:0] our_request,
    output reg  [             `NYK_ESTIMATE_W-1:0] estimate,
    output wire                                    estimate_valid
);

  localparam RATES = `NYK_EXT_MAX;
  localparam RATE_W = `NYK_RATE_W;
  localparam VALUE_W = `NYK_ESTIMATE_W;
  localparam LIMIT_W = VALUE_W + 2;
  localparam [RATE_W-1:0] RATE_LOWEST = `NYK_RATE_RESET;

  // HISTOGRAM
  wire snapshot_valid;
  wire [`NYK_EST_BEAT_W-1:0] snapshot_beats;
  wire [`NYK_EST_BINS*`NYK_EST_BIN_W-1:0] snapshot_bins;

  nyk_est_hist u_hist (
      .clk           (clk),
      .rst           (rst),
      .s_llr_data    (s_llr_data),
      .s_llr_valid   (s_llr_valid),
      .frame_end     (frame_end),
      .rx_locked     (rx_locked),
      .cfg_lane_class(cfg_lane_class),
      .snapshot_valid(snapshot_valid),
      .snapshot_beats(snapshot_beats),
      .snapshot_bins (snapshot_bins)
  );

  // FRAME PROCESSING
  wire result_valid;
  wire [VALUE_W-1:0] result_snr;

  nyk_est_frame #(
      .LIFT(LIFT)
  ) u_frame (
      .clk           (clk),
      .rst           (rst),
      .snapshot_valid(snapshot_valid),
      .snapshot_beats(snapshot_beats),
      .snapshot_bins (snapshot_bins),
      .result_valid  (result_valid),
      .result_snr    (result_snr)
  );

  // SHAPED OFFSET
  wire [VALUE_W:0] shifted_snr = {result_snr[VALUE_W-1], result_snr} -
      {cfg_shape_offset[VALUE_W-1], cfg_shape_offset};
  wire shifted_over = (shifted_snr[VALUE_W] != shifted_snr[VALUE_W-1]);
  wire [VALUE_W-1:0] shifted_sat = shifted_over ?
      {shifted_snr[VALUE_W], {(VALUE_W - 1) {!shifted_snr[VALUE_W]}}} : shifted_snr[VALUE_W-1:0];
  wire [VALUE_W-1:0] result_value = cfg_shaped ? shifted_sat : result_snr;

  // ESTIMATE
  // An estimate counts as complete in its update cycle. Lock in that cycle
  // decides whether it sets VALID and moves the recommendation, and VALID and
  // the request read as unlocked in every cycle without lock.
  reg update_reg;
  reg valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      estimate   <= {VALUE_W{1'b0}};
      update_reg <= 1'b0;
      valid_reg  <= 1'b0;
    end else begin
      update_reg <= result_valid;
      if (result_valid) estimate <= result_value;
      valid_reg <= estimate_valid;
    end
  end

  assign estimate_valid = rx_locked && (valid_reg || update_reg);

  // RECOMMENDER
  // x - THRESHOLD[e] - hysteresis in 18 bits, never wrapping
  reg [RATE_W-1:0] request_reg;
  reg [RATE_W-1:0] choice;
  reg [LIMIT_W-1:0] margin;
  integer rate;

  always @(*) begin
    choice = RATE_LOWEST;
    for (rate = RATES - 1; rate >= 0; rate = rate - 1) begin
      margin = {{(LIMIT_W - VALUE_W) {estimate[VALUE_W-1]}}, estimate} -
          {{(LIMIT_W - VALUE_W) {cfg_threshold[rate*VALUE_W+VALUE_W-1]}},
           cfg_threshold[rate*VALUE_W+:VALUE_W]} -
          ((rate[RATE_W-1:0] < request_reg) ? {{(LIMIT_W - VALUE_W) {1'b0}}, cfg_hysteresis} :
                                             {LIMIT_W{1'b0}});
      if (!margin[LIMIT_W-1]) choice = rate[RATE_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (rst || !rx_locked) request_reg <= RATE_LOWEST;
    else if (update_reg) request_reg <= choice;
  end

  assign our_request = rx_locked ? request_reg : RATE_LOWEST;

endmodule
