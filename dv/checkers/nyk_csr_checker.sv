// Assertions bound into the register block.
`include "nyk_defs.vh"

module nyk_csr_checker (
    input wire                   clk,
    input wire                   rst,
    input wire [           11:0] s_axil_awaddr,
    input wire                   s_axil_awvalid,
    input wire                   s_axil_awready,
    input wire [           31:0] s_axil_wdata,
    input wire [            3:0] s_axil_wstrb,
    input wire                   s_axil_wvalid,
    input wire                   s_axil_wready,
    input wire [            1:0] s_axil_bresp,
    input wire                   s_axil_bvalid,
    input wire                   s_axil_bready,
    input wire [           11:0] s_axil_araddr,
    input wire                   s_axil_arvalid,
    input wire                   s_axil_arready,
    input wire [           31:0] s_axil_rdata,
    input wire [            1:0] s_axil_rresp,
    input wire                   s_axil_rvalid,
    input wire                   s_axil_rready,
    input wire                   irq,
    input wire                   irq_pending,
    input wire                   commit_tables,
    input wire [          127:0] cfg_threshold,
    input wire [           15:0] cfg_hysteresis,
    input wire [`NYK_RATE_W-1:0] cfg_forced_rate,
    input wire                   shape_written,
    input wire                   cfg_shaped,
    input wire [            4:0] cfg_prior,
    input wire [           15:0] cfg_shape_offset
);

  localparam logic [127:0] THRESHOLD_RESET = {
    16'h0B9E, 16'h0BCD, 16'h0C00, 16'h0C35, 16'h0C6F, 16'h0CAC, 16'h0D12, 16'h0D80
  };  // THRESHOLD[7] down to THRESHOLD[0]
  localparam logic [15:0] HYSTERESIS_RESET = 16'h0080;

  // RESET
  a_ready_reset :
  assert property (@(posedge clk) rst |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  a_valid_reset :
  assert property (@(posedge clk) rst |-> !s_axil_bvalid && !s_axil_rvalid && !irq);

  a_tables_reset :
  assert property (@(posedge clk)
      rst |=> cfg_threshold == THRESHOLD_RESET && cfg_hysteresis == HYSTERESIS_RESET);

  // Properties are disabled on the sampled rst, the value the design sees at
  // the edge. The current value is already low when a one-cycle reset ends, so
  // an attempt would otherwise start on the values from before the reset.

  // MASTER RULES
  a_aw_held :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));

  a_w_held :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));

  a_ar_held :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // SLAVE RULES
  a_b_held :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_held :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  a_resp_legal :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      (s_axil_bvalid |-> s_axil_bresp[0] == 1'b0 && s_axil_bresp != 2'b11) and
      (s_axil_rvalid |-> s_axil_rresp[0] == 1'b0 && s_axil_rresp != 2'b11));

  // One write and one read outstanding
  a_one_write :
  assert property (@(posedge clk) disable iff ($sampled(rst)) s_axil_bvalid |-> !s_axil_awready && !s_axil_wready);

  a_one_read :
  assert property (@(posedge clk) disable iff ($sampled(rst)) s_axil_rvalid |-> !s_axil_arready);

  // Each response follows its own request
  reg [1:0] writes_open;
  reg [1:0] addresses_open;
  reg [1:0] data_open;
  reg [1:0] reads_open;
  always @(posedge clk) begin
    if (rst) begin
      addresses_open <= 2'd0;
      data_open      <= 2'd0;
      reads_open     <= 2'd0;
    end else begin
      addresses_open <= addresses_open + (s_axil_awvalid && s_axil_awready) -
          (s_axil_bvalid && s_axil_bready);
      data_open <= data_open + (s_axil_wvalid && s_axil_wready) - (s_axil_bvalid && s_axil_bready);
      reads_open <= reads_open + (s_axil_arvalid && s_axil_arready) -
          (s_axil_rvalid && s_axil_rready);
    end
  end

  always @(*) writes_open = (addresses_open < data_open) ? addresses_open : data_open;

  a_b_after_request :
  assert property (@(posedge clk) disable iff ($sampled(rst)) s_axil_bvalid |-> writes_open == 2'd1);

  a_r_after_request :
  assert property (@(posedge clk) disable iff ($sampled(rst)) s_axil_rvalid |-> reads_open == 2'd1);

  a_outstanding_bound :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      addresses_open <= 2'd1 && data_open <= 2'd1 && reads_open <= 2'd1);

  // RESPONSE BOUND
  // A write is paired in the cycle of its later handshake and answered two
  // cycles later, as is an accepted read. An idle channel accepts at once.
  reg aw_unpaired;
  reg w_unpaired;
  wire aw_take = s_axil_awvalid && s_axil_awready;
  wire w_take = s_axil_wvalid && s_axil_wready;
  wire ar_take = s_axil_arvalid && s_axil_arready;
  wire write_paired = (aw_take || aw_unpaired) && (w_take || w_unpaired) && (aw_take || w_take);

  always @(posedge clk) begin
    if (rst) begin
      aw_unpaired <= 1'b0;
      w_unpaired  <= 1'b0;
    end else begin
      aw_unpaired <= write_paired ? 1'b0 : aw_unpaired || aw_take;
      w_unpaired  <= write_paired ? 1'b0 : w_unpaired || w_take;
    end
  end

  a_read_answer :
  assert property (@(posedge clk) disable iff ($sampled(rst)) ar_take |-> ##2 $rose(s_axil_rvalid));

  a_read_answer_cause :
  assert property (@(posedge clk) disable iff ($sampled(rst)) $rose(s_axil_rvalid) |-> $past(ar_take, 2));

  a_write_answer :
  assert property (@(posedge clk) disable iff ($sampled(rst)) write_paired |-> ##2 $rose(s_axil_bvalid));

  a_write_answer_cause :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      $rose(s_axil_bvalid) |-> $past(write_paired, 2));

  // Reset is also sampled here, because disable iff reads its current value
  // and the readies are low through reset.
  a_idle_accepts :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      (!rst && reads_open == 2'd0 |-> s_axil_arready) and
      (!rst && addresses_open == 2'd0 |-> s_axil_awready) and
      (!rst && data_open == 2'd0 |-> s_axil_wready))
  else
    $error(
        "idle channel not ready: open %0d %0d %0d, ready %b%b%b, rst %b",
        $sampled(reads_open),
        $sampled(addresses_open),
        $sampled(data_open),
        $sampled(s_axil_arready),
        $sampled(s_axil_awready),
        $sampled(s_axil_wready),
        $sampled(rst)
    );

  // INTERRUPT AND SHADOWS
  a_irq_follows :
  assert property (@(posedge clk) disable iff ($sampled(rst)) !$past(rst) |-> irq == $past(irq_pending));

  a_tables_on_commit :
  assert property (@(posedge clk) disable iff ($sampled(rst)) !commit_tables |=> $stable(
      cfg_threshold
  ) && $stable(
      cfg_hysteresis
  ));

  a_shape_reset :
  assert property (@(posedge clk)
      rst |=> !cfg_shaped && cfg_prior == 5'd0 && cfg_shape_offset == 16'd0);

  a_shape_on_write :
  assert property (@(posedge clk) disable iff ($sampled(rst)) !shape_written |=> $stable(
      {cfg_shaped, cfg_prior, cfg_shape_offset}
  ));

  a_forced_rate_legal :
  assert property (@(posedge clk) disable iff ($sampled(rst)) cfg_forced_rate <= `NYK_RATE_MAX);

  // COVER
  c_write_together :
  cover property (@(posedge clk) s_axil_awvalid && s_axil_awready &&
                                     s_axil_wvalid && s_axil_wready);
  c_address_first :
  cover property (@(posedge clk) s_axil_awvalid && s_axil_awready && !s_axil_wvalid);
  c_data_first :
  cover property (@(posedge clk) s_axil_wvalid && s_axil_wready && !s_axil_awvalid);
  c_slverr :
  cover property (@(posedge clk) s_axil_bvalid && s_axil_bresp == 2'b10);
  c_b_stall :
  cover property (@(posedge clk) s_axil_bvalid && !s_axil_bready);
  c_r_stall :
  cover property (@(posedge clk) s_axil_rvalid && !s_axil_rready);
  c_irq :
  cover property (@(posedge clk) irq);

endmodule

bind nyk_csr nyk_csr_checker csr_checker (
    .clk            (clk),
    .rst            (rst),
    .s_axil_awaddr  (s_axil_awaddr),
    .s_axil_awvalid (s_axil_awvalid),
    .s_axil_awready (s_axil_awready),
    .s_axil_wdata   (s_axil_wdata),
    .s_axil_wstrb   (s_axil_wstrb),
    .s_axil_wvalid  (s_axil_wvalid),
    .s_axil_wready  (s_axil_wready),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (s_axil_bready),
    .s_axil_araddr  (s_axil_araddr),
    .s_axil_arvalid (s_axil_arvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_rdata   (s_axil_rdata),
    .s_axil_rresp   (s_axil_rresp),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (s_axil_rready),
    .irq            (irq),
    .irq_pending    (|(irq_status_reg & irq_enable_reg)),
    .commit_tables  (commit_tables),
    .cfg_threshold  (cfg_threshold),
    .cfg_hysteresis (cfg_hysteresis),
    .cfg_forced_rate(cfg_forced_rate),
    .shape_written  (write_commit && (aw_word_reg == WORD_SHAPE || aw_word_reg == WORD_SHAPE_OFFSET)),
    .cfg_shaped     (cfg_shaped),
    .cfg_prior      (cfg_prior),
    .cfg_shape_offset(cfg_shape_offset)
);
