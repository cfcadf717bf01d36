// Original and mutated CSR block side by side, from reset, on the same inputs.
`include "nyk_defs.vh"

module nyk_csr_miter (
    input wire                   clk,
    input wire                   rst,
    input wire [           11:0] s_axil_awaddr,
    input wire [            2:0] s_axil_awprot,
    input wire                   s_axil_awvalid,
    input wire [           31:0] s_axil_wdata,
    input wire [            3:0] s_axil_wstrb,
    input wire                   s_axil_wvalid,
    input wire                   s_axil_bready,
    input wire [           11:0] s_axil_araddr,
    input wire [            2:0] s_axil_arprot,
    input wire                   s_axil_arvalid,
    input wire                   s_axil_rready,
    input wire                   rx_locked,
    input wire [`NYK_RATE_W-1:0] rx_rate,
    input wire [`NYK_RATE_W-1:0] tx_rate,
    input wire [`NYK_RATE_W-1:0] tx_next,
    input wire                   tx_pending,
    input wire [`NYK_RATE_W-1:0] peer_request,
    input wire [`NYK_RATE_W-1:0] our_request,
    input wire [           15:0] estimate,
    input wire                   estimate_valid,
    input wire [           12:0] events,
    input wire                   check_done,
    input wire [           13:0] check_corrected,
    input wire [           13:0] check_bits,
    input wire [`NYK_ITER_W-1:0] check_iterations
);

  localparam OUTPUTS_W = 1 + 1 + 2 + 1 + 1 + 32 + 2 + 1 + 1 + 1 + `NYK_RATE_W + 1 + 5 + 16 +
      `NYK_EXT_MAX * 16 + 16 + 1 + `NYK_SHAPE_PRIOR_W + 16;

  wire [OUTPUTS_W-1:0] gold_outputs;
  wire [OUTPUTS_W-1:0] gate_outputs;

  // Both copies take the same port list
  `define NYK_CSR_PORTS(outputs) \
      .clk                   (clk), \
      .rst                   (rst), \
      .s_axil_awaddr         (s_axil_awaddr), \
      .s_axil_awprot         (s_axil_awprot), \
      .s_axil_awvalid        (s_axil_awvalid), \
      .s_axil_awready        (outputs[0]), \
      .s_axil_wdata          (s_axil_wdata), \
      .s_axil_wstrb          (s_axil_wstrb), \
      .s_axil_wvalid         (s_axil_wvalid), \
      .s_axil_wready         (outputs[1]), \
      .s_axil_bresp          (outputs[3:2]), \
      .s_axil_bvalid         (outputs[4]), \
      .s_axil_bready         (s_axil_bready), \
      .s_axil_araddr         (s_axil_araddr), \
      .s_axil_arprot         (s_axil_arprot), \
      .s_axil_arvalid        (s_axil_arvalid), \
      .s_axil_arready        (outputs[5]), \
      .s_axil_rdata          (outputs[37:6]), \
      .s_axil_rresp          (outputs[39:38]), \
      .s_axil_rvalid         (outputs[40]), \
      .s_axil_rready         (s_axil_rready), \
      .irq                   (outputs[41]), \
      .cfg_forced            (outputs[42]), \
      .cfg_forced_rate       (outputs[46:43]), \
      .cfg_early_stop        (outputs[47]), \
      .cfg_hunt_threshold    (outputs[52:48]), \
      .cfg_lane_class        (outputs[68:53]), \
      .cfg_threshold         (outputs[196:69]), \
      .cfg_hysteresis        (outputs[212:197]), \
      .cfg_shaped            (outputs[213]), \
      .cfg_prior             (outputs[214+:`NYK_SHAPE_PRIOR_W]), \
      .cfg_shape_offset      (outputs[214+`NYK_SHAPE_PRIOR_W+:16]), \
      .rx_locked             (rx_locked), \
      .rx_rate               (rx_rate), \
      .tx_rate               (tx_rate), \
      .tx_next               (tx_next), \
      .tx_pending            (tx_pending), \
      .peer_request          (peer_request), \
      .our_request           (our_request), \
      .estimate              (estimate), \
      .estimate_valid        (estimate_valid), \
      .ev_frame_sent         (events[0]), \
      .ev_fill_sent          (events[1]), \
      .ev_framing_error      (events[2]), \
      .ev_cw_failed          (events[3]), \
      .ev_header_missed      (events[4]), \
      .ev_lock_lost          (events[5]), \
      .ev_rx_rate_change     (events[6]), \
      .ev_frame_received     (events[7]), \
      .ev_fill_received      (events[8]), \
      .ev_frame_dropped      (events[9]), \
      .ev_frame_stopped      (events[10]), \
      .ev_frame_delivered    (events[11]), \
      .ev_frame_uncorrectable(events[12]), \
      .check_done            (check_done), \
      .check_corrected       (check_corrected), \
      .check_bits            (check_bits), \
      .check_iterations      (check_iterations)

  nyk_csr gold (`NYK_CSR_PORTS(gold_outputs));
  nyk_csr_mutant gate (`NYK_CSR_PORTS(gate_outputs));

  // RESET FIRST
  reg reset_seen = 1'b0;
  always @(posedge clk) if (rst) reset_seen <= 1'b1;
  always @(*) if (!reset_seen) assume (rst);

  // OUTPUTS AGREE
  always @(*) if (reset_seen) assert (gold_outputs == gate_outputs);

  // STATE AGREES
  // Every register but clear_reg matches, and clear_reg differs only while
  // the counters and their increments are zero, where a clear changes nothing.
  always @(*) begin
    if (reset_seen) begin
      assert (gold.forced_reg == gate.forced_reg);
      assert (gold.forced_rate_reg == gate.forced_rate_reg);
      assert (gold.early_stop_reg == gate.early_stop_reg);
      assert (gold.hunt_threshold_reg == gate.hunt_threshold_reg);
      assert (gold.lane_class_reg == gate.lane_class_reg);
      assert (gold.hysteresis_shadow_reg == gate.hysteresis_shadow_reg);
      assert (gold.hysteresis_reg == gate.hysteresis_reg);
      assert (gold.shaped_reg == gate.shaped_reg);
      assert (gold.prior_reg == gate.prior_reg);
      assert (gold.shape_offset_reg == gate.shape_offset_reg);
      assert (gold.irq_status_reg == gate.irq_status_reg);
      assert (gold.irq_enable_reg == gate.irq_enable_reg);
      assert (gold.irq_reg == gate.irq_reg);
      assert (gold.status_reg == gate.status_reg);
      assert (gold.estimate_reg == gate.estimate_reg);
      assert (gold.aw_held_reg == gate.aw_held_reg);
      assert (gold.aw_word_reg == gate.aw_word_reg);
      assert (gold.w_held_reg == gate.w_held_reg);
      assert (gold.w_data_reg == gate.w_data_reg);
      assert (gold.w_strb_reg == gate.w_strb_reg);
      assert (gold.bvalid_reg == gate.bvalid_reg);
      assert (gold.bresp_reg == gate.bresp_reg);
      assert (gold.ar_held_reg == gate.ar_held_reg);
      assert (gold.ar_word_reg == gate.ar_word_reg);
      assert (gold.rvalid_reg == gate.rvalid_reg);
      assert (gold.rdata_reg == gate.rdata_reg);
      assert (gold.rresp_reg == gate.rresp_reg);
    end
  end

  genvar word;
  generate
    for (word = 0; word < `NYK_EXT_MAX; word = word + 1) begin : g_threshold
      always @(*) begin
        if (reset_seen) begin
          assert (gold.threshold_shadow_reg[word] == gate.threshold_shadow_reg[word]);
          assert (gold.threshold_reg[word] == gate.threshold_reg[word]);
        end
      end
    end
  endgenerate

  genvar counter;
  generate
    for (counter = 0; counter < 15; counter = counter + 1) begin : g_counter
      always @(*) begin
        if (reset_seen) begin
          assert (gold.increment_reg[counter] == gate.increment_reg[counter]);
          assert (gold.g_counter[counter].event_counter.count_reg ==
                  gate.g_counter[counter].event_counter.count_reg);
          assert (gold.g_counter[counter].event_counter.snapshot_value ==
                  gate.g_counter[counter].event_counter.snapshot_value);
          if (gold.clear_reg != gate.clear_reg) begin
            assert (gold.increment_reg[counter] == 0);
            assert (gold.g_counter[counter].event_counter.count_reg == 0);
          end
        end
      end
    end
  endgenerate

endmodule
