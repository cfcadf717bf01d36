// Numerically controlled oscillator that turns each symbol pair back by its phase.
`include "nyk_defs.vh"

module nyk_cpr_nco (
    input  wire                           clk,
    input  wire                           rst,
    input  wire [    `NYK_CPR_BEAT_W-1:0] s_sym_data,
    input  wire                           s_sym_valid,
    input  wire                           enable,
    input  wire [    `NYK_CPR_FREQ_W-1:0] frequency,
    output wire [`NYK_CPR_NCO_BEAT_W-1:0] nco_data,
    output wire                           nco_valid,
    output wire                           nco_enable
);

  localparam SLOTS = `NYK_CPR_SLOTS;
  localparam SYM_W = `NYK_CPR_SYM_W;
  localparam SLOT_W = `NYK_CPR_SLOT_W;
  localparam BEAT_W = `NYK_CPR_BEAT_W;
  localparam ACC_W = `NYK_CPR_ACC_W;
  localparam INDEX_W = `NYK_CPR_SINE_INDEX_W;
  localparam ADDR_W = `NYK_CPR_SINE_ADDR_W;
  localparam SINE_W = `NYK_CPR_SINE_W;
  localparam OUT_W = `NYK_CPR_NCO_W;
  localparam TURNED_W = SYM_W + 1;  // a quarter turn can make 128 of -128
  localparam PRODUCT_W = TURNED_W + SINE_W;
  localparam SUM_W = PRODUCT_W + 1;
  localparam FRACTION_W = SINE_W - 1;  // the table's 511 stands for one
  localparam FINE_W = ADDR_W - 1;
  localparam [ADDR_W-1:0] QUARTER = 1 << FINE_W;
  localparam [SUM_W-1:0] ROUNDING = 1 << (FRACTION_W - 1);

  // INPUT REGISTER
  reg [BEAT_W-1:0] input_data_reg;
  reg input_valid_reg;

  always @(posedge clk) begin
    if (rst) input_valid_reg <= 1'b0;
    else input_valid_reg <= s_sym_valid;
    input_data_reg <= s_sym_data;
  end

  // SETTINGS OF THE BEAT AND THE ACCUMULATOR
  reg [BEAT_W-1:0] setting_data_reg;
  reg setting_valid_reg;
  reg setting_enable_reg;
  reg [ACC_W-1:0] setting_frequency_reg;
  reg [ACC_W-1:0] theta_reg;

  always @(posedge clk) begin
    if (rst) begin
      setting_valid_reg <= 1'b0;
      theta_reg <= {ACC_W{1'b0}};
    end else begin
      setting_valid_reg <= input_valid_reg;
      if (setting_valid_reg) theta_reg <= theta_reg + {setting_frequency_reg[ACC_W-2:0], 1'b0};
    end
    setting_data_reg <= input_data_reg;
    setting_enable_reg <= enable;
    setting_frequency_reg <= frequency;
  end

  // PAIR ANGLES
  // Only the top bits of an angle address the table.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ACC_W-1:0] theta_odd = theta_reg + setting_frequency_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [BEAT_W-1:0] angle_data_reg;
  reg angle_valid_reg;
  reg angle_enable_reg;
  reg [INDEX_W-1:0] angle_even_reg;
  reg [INDEX_W-1:0] angle_odd_reg;

  always @(posedge clk) begin
    if (rst) angle_valid_reg <= 1'b0;
    else angle_valid_reg <= setting_valid_reg;
    angle_data_reg   <= setting_data_reg;
    angle_enable_reg <= setting_enable_reg;
    if (setting_enable_reg) begin
      angle_even_reg <= theta_reg[ACC_W-1-:INDEX_W];
      angle_odd_reg  <= theta_odd[ACC_W-1-:INDEX_W];
    end else begin
      angle_even_reg <= {INDEX_W{1'b0}};
      angle_odd_reg  <= {INDEX_W{1'b0}};
    end
  end

  // TABLE LOOKUP
  // Both reads of an angle give T[k] and T[256 - k]. The symbol is turned back
  // by the angle's quadrant here, so the products need only the two entries.
  wire [FINE_W-1:0] fine_even = angle_even_reg[FINE_W-1:0];
  wire [FINE_W-1:0] fine_odd = angle_odd_reg[FINE_W-1:0];
  wire [SINE_W-1:0] sine_even;
  wire [SINE_W-1:0] cosine_even;
  wire [SINE_W-1:0] sine_odd;
  wire [SINE_W-1:0] cosine_odd;

  nyk_cpr_sine_table sine_even_table (
      .clk  (clk),
      .index({1'b0, fine_even}),
      .value(sine_even)
  );

  nyk_cpr_sine_table cosine_even_table (
      .clk  (clk),
      .index(QUARTER - {1'b0, fine_even}),
      .value(cosine_even)
  );

  nyk_cpr_sine_table sine_odd_table (
      .clk  (clk),
      .index({1'b0, fine_odd}),
      .value(sine_odd)
  );

  nyk_cpr_sine_table cosine_odd_table (
      .clk  (clk),
      .index(QUARTER - {1'b0, fine_odd}),
      .value(cosine_odd)
  );

  // CONTROL ALONG THE ARITHMETIC
  reg lookup_valid_reg;
  reg lookup_enable_reg;
  reg product_valid_reg;
  reg product_enable_reg;
  reg output_valid_reg;
  reg output_enable_reg;

  always @(posedge clk) begin
    if (rst) begin
      lookup_valid_reg  <= 1'b0;
      product_valid_reg <= 1'b0;
      output_valid_reg  <= 1'b0;
    end else begin
      lookup_valid_reg  <= angle_valid_reg;
      product_valid_reg <= lookup_valid_reg;
      output_valid_reg  <= product_valid_reg;
    end
    lookup_enable_reg  <= angle_enable_reg;
    product_enable_reg <= lookup_enable_reg;
    output_enable_reg  <= product_enable_reg;
  end

  // DEROTATION OF EACH SLOT
  wire [`NYK_CPR_NCO_BEAT_W-1:0] output_data;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire [1:0] quadrant = (slot < 2) ? angle_even_reg[INDEX_W-1-:2] : angle_odd_reg[INDEX_W-1-:2];
      wire signed [SYM_W-1:0] symbol_i = angle_data_reg[slot*SLOT_W+:SYM_W];
      wire signed [SYM_W-1:0] symbol_q = angle_data_reg[slot*SLOT_W+SYM_W+:SYM_W];
      wire signed [TURNED_W-1:0] wide_i = {symbol_i[SYM_W-1], symbol_i};
      wire signed [TURNED_W-1:0] wide_q = {symbol_q[SYM_W-1], symbol_q};

      // Quadrant turn
      reg signed [TURNED_W-1:0] turned_i_reg;
      reg signed [TURNED_W-1:0] turned_q_reg;

      always @(posedge clk) begin
        case (quadrant)
          2'd0: begin
            turned_i_reg <= wide_i;
            turned_q_reg <= wide_q;
          end
          2'd1: begin
            turned_i_reg <= wide_q;
            turned_q_reg <= -wide_i;
          end
          2'd2: begin
            turned_i_reg <= -wide_i;
            turned_q_reg <= -wide_q;
          end
          default: begin
            turned_i_reg <= -wide_q;
            turned_q_reg <= wide_i;
          end
        endcase
      end

      // Products
      wire signed [SINE_W-1:0] cosine = (slot < 2) ? cosine_even : cosine_odd;
      wire signed [SINE_W-1:0] sine = (slot < 2) ? sine_even : sine_odd;
      reg signed [PRODUCT_W-1:0] product_ic_reg;
      reg signed [PRODUCT_W-1:0] product_qs_reg;
      reg signed [PRODUCT_W-1:0] product_qc_reg;
      reg signed [PRODUCT_W-1:0] product_is_reg;

      always @(posedge clk) begin
        product_ic_reg <= turned_i_reg * cosine;
        product_qs_reg <= turned_q_reg * sine;
        product_qc_reg <= turned_q_reg * cosine;
        product_is_reg <= turned_i_reg * sine;
      end

      // Sums and rounding
      // The sums are within the output width, so their top bits are only sign.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [SUM_W-1:0] sum_x = product_ic_reg + product_qs_reg + $signed(ROUNDING);
      wire signed [SUM_W-1:0] sum_y = product_qc_reg - product_is_reg + $signed(ROUNDING);
      /* verilator lint_on UNUSEDSIGNAL */
      reg [2*OUT_W-1:0] symbol_reg;

      always @(posedge clk) begin
        symbol_reg <= {sum_y[FRACTION_W+:OUT_W], sum_x[FRACTION_W+:OUT_W]};
      end

      assign output_data[slot*2*OUT_W+:2*OUT_W] = symbol_reg;
    end
  endgenerate

  assign nco_data   = output_data;
  assign nco_valid  = output_valid_reg;
  assign nco_enable = output_enable_reg;

endmodule
