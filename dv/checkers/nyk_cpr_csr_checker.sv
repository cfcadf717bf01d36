// AXI4-Lite handshakes, settings and interrupt of the carrier-phase recovery registers.
`include "nyk_defs.vh"

module nyk_cpr_csr_checker (
    input logic                            clk,
    input logic                            rst,
    input logic [                    11:0] s_axil_awaddr,
    input logic [                     2:0] s_axil_awprot,
    input logic                            s_axil_awvalid,
    input logic                            s_axil_awready,
    input logic [                    31:0] s_axil_wdata,
    input logic [                     3:0] s_axil_wstrb,
    input logic                            s_axil_wvalid,
    input logic                            s_axil_wready,
    input logic [                     1:0] s_axil_bresp,
    input logic                            s_axil_bvalid,
    input logic                            s_axil_bready,
    input logic [                    11:0] s_axil_araddr,
    input logic [                     2:0] s_axil_arprot,
    input logic                            s_axil_arvalid,
    input logic                            s_axil_arready,
    input logic [                    31:0] s_axil_rdata,
    input logic [                     1:0] s_axil_rresp,
    input logic                            s_axil_rvalid,
    input logic                            s_axil_rready,
    input logic                            irq,
    input logic [    `NYK_CPR_LEVEL_W-1:0] level,
    input logic [   `NYK_CPR_WINDOW_W-1:0] window,
    input logic [     `NYK_CPR_GAIN_W-1:0] loop_gain,
    input logic [`NYK_CPR_THRESHOLD_W-1:0] threshold,
    input logic [`NYK_CPR_THRESHOLD_W-1:0] slip_threshold,
    input logic                            enable,
    input logic                            loop_enable,
    input logic                            hunt_enable,
    input logic                            correct_enable,
    input logic                            frequency_write,
    input logic                            event_candidate,
    input logic                            event_acquired,
    input logic                            event_found,
    input logic                            event_missed,
    input logic                            event_word_failed,
    input logic                            event_slip_x,
    input logic                            event_slip_y,
    input logic                            event_lock_lost,

    // Internal state
    input logic                       write_commit,
    input logic [`NYK_CPR_ADDR_W-1:0] write_address,
    input logic [`NYK_CPR_EVENTS-1:0] irq_status_reg,
    input logic [`NYK_CPR_EVENTS-1:0] irq_enable_reg
);

  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // RESET
  a_ready_reset :
  assert property (@(posedge clk) rst |-> !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("a ready is high in reset");

  a_valid_reset :
  assert property (@(posedge clk) rst |-> !s_axil_bvalid && !s_axil_rvalid && !irq)
  else $error("bvalid, rvalid or irq high in reset");

  a_settings_reset :
  assert property (@(posedge clk) rst |=> {
      correct_enable, hunt_enable, loop_enable, enable
  } == `NYK_CPR_CONTROL_RESET && level == `NYK_CPR_LEVEL_RESET && window == `NYK_CPR_WINDOW_RESET &&
      loop_gain == `NYK_CPR_GAIN_RESET && threshold == `NYK_CPR_THRESHOLD_RESET &&
      slip_threshold == `NYK_CPR_SLIP_THRESHOLD_RESET)
  else $error("settings not at their reset values after reset");

  // Properties are disabled on the sampled rst, the value the design sees at
  // the edge. The current value is already low when a one-cycle reset ends, so
  // an attempt would otherwise start on the values from before the reset.

  // MASTER RULES
  a_aw_held :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ) && $stable(
      s_axil_awprot
  ))
  else $error("write address dropped or changed before awready");

  a_w_held :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ))
  else $error("write data dropped or changed before wready");

  a_ar_held :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ) && $stable(
      s_axil_arprot
  ))
  else $error("read address dropped or changed before arready");

  // SLAVE RULES
  a_b_held :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("write response dropped or changed before bready");

  a_r_held :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("read response dropped or changed before rready");

  // Each property below has one implication, because Verilator drops the
  // disable condition of properties joined by and.
  a_bresp_legal :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) s_axil_bvalid |-> s_axil_bresp == 2'b00 || s_axil_bresp == RESP_SLVERR)
  else $error("write response other than OKAY or SLVERR");

  a_rresp_legal :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) s_axil_rvalid |-> s_axil_rresp == 2'b00 || s_axil_rresp == RESP_SLVERR)
  else $error("read response other than OKAY or SLVERR");

  a_unmapped_read_zero :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) s_axil_rvalid && s_axil_rresp == RESP_SLVERR |-> s_axil_rdata == 32'd0)
  else $error("a refused read returns data");

  // One write and one read outstanding
  a_one_write :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) s_axil_bvalid |-> !s_axil_awready && !s_axil_wready)
  else $error("write channel ready while a response is pending");

  a_one_read :
  assert property (@(posedge clk) disable iff ($sampled(rst)) s_axil_rvalid |-> !s_axil_arready)
  else $error("read channel ready while a response is pending");

  // Each response follows its own request
  logic [1:0] addresses_open;
  logic [1:0] data_open;
  logic [1:0] reads_open;
  logic aw_take;
  logic w_take;
  logic ar_take;
  logic b_take;
  logic r_take;
  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take  = s_axil_wvalid && s_axil_wready;
  assign ar_take = s_axil_arvalid && s_axil_arready;
  assign b_take  = s_axil_bvalid && s_axil_bready;
  assign r_take  = s_axil_rvalid && s_axil_rready;

  always_ff @(posedge clk) begin
    if (rst) begin
      addresses_open <= 2'd0;
      data_open      <= 2'd0;
      reads_open     <= 2'd0;
    end else begin
      addresses_open <= addresses_open + 2'(aw_take) - 2'(b_take);
      data_open      <= data_open + 2'(w_take) - 2'(b_take);
      reads_open     <= reads_open + 2'(ar_take) - 2'(r_take);
    end
  end

  a_b_after_request :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) s_axil_bvalid |-> addresses_open == 2'd1 && data_open == 2'd1)
  else $error("write response without a write");

  a_r_after_request :
  assert property (@(posedge clk) disable iff ($sampled(rst)) s_axil_rvalid |-> reads_open == 2'd1)
  else $error("read response without a read");

  a_outstanding_bound :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) addresses_open <= 2'd1 && data_open <= 2'd1 && reads_open <= 2'd1)
  else $error("more than one transfer outstanding on a channel");

  // RESPONSE TIMING
  // A write is paired in the cycle t of its later handshake and answered in
  // t + 2, as is a read accepted in t. An idle channel accepts at once.
  logic aw_unpaired;
  logic w_unpaired;
  logic write_paired;
  assign write_paired = (aw_take || aw_unpaired) && (w_take || w_unpaired) && (aw_take || w_take);

  always_ff @(posedge clk) begin
    if (rst) begin
      aw_unpaired <= 1'b0;
      w_unpaired  <= 1'b0;
    end else begin
      aw_unpaired <= write_paired ? 1'b0 : aw_unpaired || aw_take;
      w_unpaired  <= write_paired ? 1'b0 : w_unpaired || w_take;
    end
  end

  a_read_answer :
  assert property (@(posedge clk) disable iff ($sampled(rst)) ar_take |-> ##2 $rose(s_axil_rvalid))
  else $error("read not answered two cycles after its handshake");

  a_read_answer_cause :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) $rose(
      s_axil_rvalid
  ) |-> $past(
      ar_take, 2
  ))
  else $error("read answer without a read two cycles before");

  a_write_answer :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) write_paired |-> ##2 $rose(
      s_axil_bvalid
  ))
  else $error("write not answered two cycles after its later handshake");

  a_write_answer_cause :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) $rose(
      s_axil_bvalid
  ) |-> $past(
      write_paired, 2
  ))
  else $error("write answer without a write two cycles before");

  // Reset is also sampled here, because disable iff reads its current value
  // and the readies are low through reset.
  a_idle_read_accepts :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) !rst && reads_open == 2'd0 |-> s_axil_arready)
  else $error("idle read channel not ready");

  a_idle_address_accepts :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) !rst && addresses_open == 2'd0 |-> s_axil_awready)
  else $error("idle write address channel not ready");

  a_idle_data_accepts :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) !rst && data_open == 2'd0 |-> s_axil_wready)
  else $error("idle write data channel not ready");

  // SETTINGS
  a_settings_legal :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) window <= `NYK_CPR_WINDOW_MAX && threshold <= `NYK_CPR_THRESHOLD_MAX &&
      slip_threshold <= `NYK_CPR_SLIP_THRESHOLD_MAX)
  else $error("a setting above its limit");

  a_settings_on_write :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) !write_commit |=> $stable(
      {enable, loop_enable, hunt_enable, correct_enable, level, window, loop_gain}
  ) && $stable(
      {threshold, slip_threshold, irq_enable_reg}
  ))
  else $error("a setting changed without a write");

  a_frequency_write :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) frequency_write |-> write_commit && write_address == `NYK_CPR_REG_FREQUENCY && $past(
      write_paired
  ))
  else $error("frequency write pulse outside cycle t + 1 of a FREQUENCY write");

  a_irq_follows :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) !$past(
      rst
  ) |-> irq == $past(
      |(irq_status_reg & irq_enable_reg)
  ))
  else $error("irq does not follow IRQ_STATUS one cycle later");

  // COUNTERS
  // The wrapper's model decodes SNAPSHOT and CLEAR from the handshakes. A
  // write paired in cycle t acts in t + 1. live holds the events of every
  // earlier cycle, a snapshot copies it and a clear keeps the event of its
  // own cycle. Counts stop at 0xFFFFFFFF.
  localparam int COUNTERS = `NYK_CPR_COUNTERS;
  localparam logic [9:0] WORD_COUNTER_CONTROL = 10'(`NYK_CPR_REG_COUNTER_CONTROL >> 2);
  localparam logic [9:0] WORD_COUNTERS = 10'(`NYK_CPR_REG_COUNTER_BASE >> 2);

  logic [COUNTERS-1:0] counted;
  assign counted = {
    event_lock_lost,
    event_slip_y,
    event_slip_x,
    event_word_failed,
    event_missed,
    event_found,
    event_acquired,
    event_candidate
  };

  logic [ 9:0] aw_word_seen;
  logic [ 1:0] w_bits_seen;
  logic        command_valid;
  logic [ 9:0] command_word;
  logic [ 1:0] command_bits;
  logic        snapshot_command;
  logic        clear_command;
  logic [31:0] live             [COUNTERS];
  logic [31:0] held             [COUNTERS];

  assign snapshot_command = command_valid && command_word == WORD_COUNTER_CONTROL && command_bits[0];
  assign clear_command = command_valid && command_word == WORD_COUNTER_CONTROL && command_bits[1];

  always_ff @(posedge clk) begin
    if (rst) begin
      command_valid <= 1'b0;
      for (int k = 0; k < COUNTERS; k++) begin
        live[k] <= '0;
        held[k] <= '0;
      end
    end else begin
      if (aw_take) aw_word_seen <= s_axil_awaddr[11:2];
      if (w_take) w_bits_seen <= s_axil_wdata[1:0] & {2{s_axil_wstrb[0]}};
      command_valid <= write_paired;
      if (write_paired) begin
        command_word <= aw_take ? s_axil_awaddr[11:2] : aw_word_seen;
        command_bits <= w_take ? s_axil_wdata[1:0] & {2{s_axil_wstrb[0]}} : w_bits_seen;
      end
      for (int k = 0; k < COUNTERS; k++) begin
        if (clear_command) live[k] <= 32'(counted[k]);
        else if (live[k] != 32'hFFFF_FFFF) live[k] <= live[k] + 32'(counted[k]);
        if (snapshot_command) held[k] <= live[k];
      end
    end
  end

  // A read samples its register in the cycle before its answer.
  logic [ 1:0] read_age;
  logic [ 9:0] read_word;
  logic        expect_counter;
  logic [31:0] expect_count;

  always_ff @(posedge clk) begin
    if (rst) begin
      read_age       <= 2'b00;
      expect_counter <= 1'b0;
    end else begin
      read_age <= {read_age[0], ar_take};
      if (ar_take) read_word <= s_axil_araddr[11:2];
      expect_counter <= read_age[0] && read_word >= WORD_COUNTERS &&
          read_word < WORD_COUNTERS + 10'(COUNTERS);
      expect_count <= held[read_word[2:0]];
    end
  end

  a_counter_read :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) read_age[1] && expect_counter |-> s_axil_rresp == 2'b00 && s_axil_rdata == expect_count)
  else $error("counter read %h, expected %h", $sampled(s_axil_rdata), $sampled(expect_count));

  // READS BEFORE THE FIRST WRITE
  // FREQUENCY, STATUS, PHASE and IRQ_STATUS follow their inputs and are left out.
  logic        untouched;
  logic        expect_reset;
  logic [31:0] expect_reset_value;
  logic        reset_known;
  logic [31:0] reset_value;

  always_comb begin
    reset_known = 1'b1;
    reset_value = '0;
    case (read_word)
      10'(`NYK_CPR_REG_ID >> 2): reset_value = `NYK_CPR_ID;
      10'(`NYK_CPR_REG_CONTROL >> 2): reset_value = 32'h0000_000F;
      10'(`NYK_CPR_REG_LEVEL >> 2): reset_value = 32'd32;
      10'(`NYK_CPR_REG_WINDOW >> 2): reset_value = 32'd8;
      10'(`NYK_CPR_REG_LOOP_GAIN >> 2): reset_value = 32'd4;
      10'(`NYK_CPR_REG_HEADER_CONFIG >> 2): reset_value = 32'h0000_0406;
      10'(`NYK_CPR_REG_IRQ_ENABLE >> 2), 10'(`NYK_CPR_REG_COUNTER_CONTROL >> 2): reset_value = '0;
      default:
      reset_known = read_word >= WORD_COUNTERS && read_word < WORD_COUNTERS + 10'(COUNTERS);
    endcase
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      untouched    <= 1'b1;
      expect_reset <= 1'b0;
    end else begin
      if (write_paired) untouched <= 1'b0;
      expect_reset       <= read_age[0] && untouched && reset_known;
      expect_reset_value <= reset_value;
    end
  end

  a_reset_read :
  assert property (@(posedge clk) disable iff ($sampled(
      rst
  )) read_age[1] && expect_reset |-> s_axil_rresp == 2'b00 && s_axil_rdata == expect_reset_value)
  else
    $error("read before the first write returned %h, not the reset value", $sampled(s_axil_rdata));

  a_interrupt_reset :
  assert property (@(posedge clk) rst |=> irq_status_reg == '0 && irq_enable_reg == '0)
  else $error("IRQ_STATUS or IRQ_ENABLE not cleared by reset");

  // COVER
  c_write_together :
  cover property (@(posedge clk) aw_take && w_take);
  c_address_first :
  cover property (@(posedge clk) aw_take && !s_axil_wvalid);
  c_data_first :
  cover property (@(posedge clk) w_take && !s_axil_awvalid);
  c_slverr :
  cover property (@(posedge clk) s_axil_bvalid && s_axil_bresp == RESP_SLVERR);
  c_b_stall :
  cover property (@(posedge clk) s_axil_bvalid && !s_axil_bready);
  c_r_stall :
  cover property (@(posedge clk) s_axil_rvalid && !s_axil_rready);
  c_frequency_write :
  cover property (@(posedge clk) frequency_write);
  c_irq :
  cover property (@(posedge clk) irq);

endmodule
