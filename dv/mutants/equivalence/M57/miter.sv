// Original and mutated register block side by side, from reset, on the same inputs.
`include "nyk_defs.vh"

module nyk_cpr_csr_miter (
    input wire                         clk,
    input wire                         rst,
    input wire [                 11:0] s_axil_awaddr,
    input wire [                  2:0] s_axil_awprot,
    input wire                         s_axil_awvalid,
    input wire [                 31:0] s_axil_wdata,
    input wire [                  3:0] s_axil_wstrb,
    input wire                         s_axil_wvalid,
    input wire                         s_axil_bready,
    input wire [                 11:0] s_axil_araddr,
    input wire [                  2:0] s_axil_arprot,
    input wire                         s_axil_arvalid,
    input wire                         s_axil_rready,
    input wire [  `NYK_CPR_FREQ_W-1:0] frequency,
    input wire [ `NYK_CPR_PHASE_W-1:0] phase_x,
    input wire [ `NYK_CPR_PHASE_W-1:0] phase_y,
    input wire [  `NYK_CPR_QUAD_W-1:0] quadrant_x,
    input wire [  `NYK_CPR_QUAD_W-1:0] quadrant_y,
    input wire [ `NYK_CPR_STATE_W-1:0] state,
    input wire [  `NYK_CPR_MISS_W-1:0] misses,
    input wire [      `NYK_RATE_W-1:0] rate,
    input wire [                  7:0] events
);

  localparam OUTPUTS_W = 1 + 1 + 2 + 1 + 1 + 32 + 2 + 1 + 1 + 4 + `NYK_CPR_LEVEL_W +
      `NYK_CPR_WINDOW_W + `NYK_CPR_GAIN_W + 2 * `NYK_CPR_THRESHOLD_W + 1;

  wire [        OUTPUTS_W-1:0] gold_outputs;
  wire [        OUTPUTS_W-1:0] gate_outputs;
  wire [`NYK_CPR_FREQ_W-1:0] gold_frequency_write_data;
  wire [`NYK_CPR_FREQ_W-1:0] gate_frequency_write_data;

  // Both copies take the same port list
  `define NYK_CPR_CSR_PORTS(outputs, write_data) \
      .clk                 (clk), \
      .rst                 (rst), \
      .s_axil_awaddr       (s_axil_awaddr), \
      .s_axil_awprot       (s_axil_awprot), \
      .s_axil_awvalid      (s_axil_awvalid), \
      .s_axil_awready      (outputs[0]), \
      .s_axil_wdata        (s_axil_wdata), \
      .s_axil_wstrb        (s_axil_wstrb), \
      .s_axil_wvalid       (s_axil_wvalid), \
      .s_axil_wready       (outputs[1]), \
      .s_axil_bresp        (outputs[3:2]), \
      .s_axil_bvalid       (outputs[4]), \
      .s_axil_bready       (s_axil_bready), \
      .s_axil_araddr       (s_axil_araddr), \
      .s_axil_arprot       (s_axil_arprot), \
      .s_axil_arvalid      (s_axil_arvalid), \
      .s_axil_arready      (outputs[5]), \
      .s_axil_rdata        (outputs[37:6]), \
      .s_axil_rresp        (outputs[39:38]), \
      .s_axil_rvalid       (outputs[40]), \
      .s_axil_rready       (s_axil_rready), \
      .irq                 (outputs[41]), \
      .enable              (outputs[42]), \
      .loop_enable         (outputs[43]), \
      .hunt_enable         (outputs[44]), \
      .correct_enable      (outputs[45]), \
      .level               (outputs[46+:`NYK_CPR_LEVEL_W]), \
      .window              (outputs[46+`NYK_CPR_LEVEL_W+:`NYK_CPR_WINDOW_W]), \
      .loop_gain           (outputs[46+`NYK_CPR_LEVEL_W+`NYK_CPR_WINDOW_W+:`NYK_CPR_GAIN_W]), \
      .threshold           (outputs[OUTPUTS_W-1-2*`NYK_CPR_THRESHOLD_W+:`NYK_CPR_THRESHOLD_W]), \
      .slip_threshold      (outputs[OUTPUTS_W-1-`NYK_CPR_THRESHOLD_W+:`NYK_CPR_THRESHOLD_W]), \
      .frequency_write     (outputs[OUTPUTS_W-1]), \
      .frequency_write_data(write_data), \
      .frequency           (frequency), \
      .phase_x             (phase_x), \
      .phase_y             (phase_y), \
      .quadrant_x          (quadrant_x), \
      .quadrant_y          (quadrant_y), \
      .state               (state), \
      .misses              (misses), \
      .rate                (rate), \
      .event_candidate     (events[0]), \
      .event_acquired      (events[1]), \
      .event_found         (events[2]), \
      .event_missed        (events[3]), \
      .event_word_failed   (events[4]), \
      .event_slip_x        (events[5]), \
      .event_slip_y        (events[6]), \
      .event_lock_lost     (events[7])

  nyk_cpr_csr gold (`NYK_CPR_CSR_PORTS(gold_outputs, gold_frequency_write_data));
  nyk_cpr_csr_mutant gate (`NYK_CPR_CSR_PORTS(gate_outputs, gate_frequency_write_data));

  // RESET FIRST
  reg reset_seen = 1'b0;
  always @(posedge clk) if (rst) reset_seen <= 1'b1;
  always @(*) if (!reset_seen) assume (rst);

  // The strobes differ until the first write data is taken
  reg strobes_taken = 1'b0;
  always @(posedge clk) begin
    if (rst) strobes_taken <= 1'b0;
    else if (s_axil_wvalid && gold_outputs[1]) strobes_taken <= 1'b1;
  end

  // OUTPUTS AGREE
  // The phase unit reads frequency_write_data only with frequency_write.
  always @(*) begin
    if (reset_seen) begin
      assert (gold_outputs == gate_outputs);
      if (gold_outputs[OUTPUTS_W-1]) assert (gold_frequency_write_data == gate_frequency_write_data);
    end
  end

  // STATE AGREES
  always @(*) begin
    if (reset_seen) begin
      assert (gold.enable_reg == gate.enable_reg);
      assert (gold.loop_enable_reg == gate.loop_enable_reg);
      assert (gold.hunt_enable_reg == gate.hunt_enable_reg);
      assert (gold.correct_enable_reg == gate.correct_enable_reg);
      assert (gold.level_reg == gate.level_reg);
      assert (gold.window_reg == gate.window_reg);
      assert (gold.loop_gain_reg == gate.loop_gain_reg);
      assert (gold.threshold_reg == gate.threshold_reg);
      assert (gold.slip_threshold_reg == gate.slip_threshold_reg);
      assert (gold.irq_status_reg == gate.irq_status_reg);
      assert (gold.irq_enable_reg == gate.irq_enable_reg);
      assert (gold.irq_reg == gate.irq_reg);
      assert (gold.state_reg == gate.state_reg);
      assert (gold.misses_reg == gate.misses_reg);
      assert (gold.rate_reg == gate.rate_reg);
      assert (gold.aw_held_reg == gate.aw_held_reg);
      assert (gold.aw_word_reg == gate.aw_word_reg);
      assert (gold.w_held_reg == gate.w_held_reg);
      assert (gold.w_data_reg == gate.w_data_reg);
      assert (gold.bvalid_reg == gate.bvalid_reg);
      assert (gold.bresp_reg == gate.bresp_reg);
      assert (gold.increment_reg == gate.increment_reg);
      assert (gold.clear_reg == gate.clear_reg);
      assert (gold.ar_held_reg == gate.ar_held_reg);
      assert (gold.ar_word_reg == gate.ar_word_reg);
      assert (gold.rvalid_reg == gate.rvalid_reg);
      assert (gold.rdata_reg == gate.rdata_reg);
      assert (gold.rresp_reg == gate.rresp_reg);
      if (strobes_taken) assert (gold.w_strb_reg == gate.w_strb_reg);
      else assert (!gold.w_held_reg);
    end
  end

  genvar counter;
  generate
    for (counter = 0; counter < `NYK_CPR_COUNTERS; counter = counter + 1) begin : g_counter
      always @(*) begin
        if (reset_seen) begin
          assert (gold.g_counter[counter].event_counter.count_reg ==
                  gate.g_counter[counter].event_counter.count_reg);
          assert (gold.g_counter[counter].event_counter.snapshot_value ==
                  gate.g_counter[counter].event_counter.snapshot_value);
        end
      end
    end
  endgenerate

endmodule
