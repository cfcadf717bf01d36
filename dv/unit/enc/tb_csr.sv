// Bring-up testbench of the register block against a reference written from the register map.
`include "nyk_defs.vh"

module tb_csr;

  parameter SEED = 1;

  reg clk = 1'b0;
  always #1 clk = !clk;

  reg          rst = 1'b1;
  reg  [ 11:0] awaddr = 12'd0;
  reg          awvalid = 1'b0;
  wire         awready;
  reg  [ 31:0] wdata = 32'd0;
  reg  [  3:0] wstrb = 4'd0;
  reg          wvalid = 1'b0;
  wire         wready;
  wire [  1:0] bresp;
  wire         bvalid;
  reg          bready = 1'b0;
  reg  [ 11:0] araddr = 12'd0;
  reg          arvalid = 1'b0;
  wire         arready;
  wire [ 31:0] rdata;
  wire [  1:0] rresp;
  wire         rvalid;
  reg          rready = 1'b0;
  wire         irq;

  wire         cfg_forced;
  wire [  3:0] cfg_forced_rate;
  wire         cfg_early_stop;
  wire [  4:0] cfg_hunt_threshold;
  wire [ 15:0] cfg_lane_class;
  wire [127:0] cfg_threshold;
  wire [ 15:0] cfg_hysteresis;
  wire         cfg_shaped;
  wire [  4:0] cfg_prior;
  wire [ 15:0] cfg_shape_offset;

  reg          rx_locked = 1'b0;
  reg  [  3:0] rx_rate = 4'd0;
  reg  [  3:0] tx_rate = 4'd0;
  reg  [  3:0] tx_next = 4'd0;
  reg          tx_pending = 1'b0;
  reg  [  3:0] peer_request = 4'd0;
  reg  [  3:0] our_request = 4'd0;
  reg  [ 15:0] estimate = 16'd0;
  reg          estimate_valid = 1'b0;

  // Event pulses, one bit per counter in register-map order
  reg  [ 14:0] pulse = 15'd0;
  reg  [ 13:0] check_corrected = 14'd0;
  reg  [ 13:0] check_bits = 14'd0;
  reg  [  3:0] check_iterations = 4'd0;
  wire         check_done = pulse[6];

  nyk_csr dut (
      .clk                   (clk),
      .rst                   (rst),
      .s_axil_awaddr         (awaddr),
      .s_axil_awprot         (3'd0),
      .s_axil_awvalid        (awvalid),
      .s_axil_awready        (awready),
      .s_axil_wdata          (wdata),
      .s_axil_wstrb          (wstrb),
      .s_axil_wvalid         (wvalid),
      .s_axil_wready         (wready),
      .s_axil_bresp          (bresp),
      .s_axil_bvalid         (bvalid),
      .s_axil_bready         (bready),
      .s_axil_araddr         (araddr),
      .s_axil_arprot         (3'd0),
      .s_axil_arvalid        (arvalid),
      .s_axil_arready        (arready),
      .s_axil_rdata          (rdata),
      .s_axil_rresp          (rresp),
      .s_axil_rvalid         (rvalid),
      .s_axil_rready         (rready),
      .irq                   (irq),
      .cfg_forced            (cfg_forced),
      .cfg_forced_rate       (cfg_forced_rate),
      .cfg_early_stop        (cfg_early_stop),
      .cfg_hunt_threshold    (cfg_hunt_threshold),
      .cfg_lane_class        (cfg_lane_class),
      .cfg_threshold         (cfg_threshold),
      .cfg_hysteresis        (cfg_hysteresis),
      .cfg_shaped            (cfg_shaped),
      .cfg_prior             (cfg_prior),
      .cfg_shape_offset      (cfg_shape_offset),
      .rx_locked             (rx_locked),
      .rx_rate               (rx_rate),
      .tx_rate               (tx_rate),
      .tx_next               (tx_next),
      .tx_pending            (tx_pending),
      .peer_request          (peer_request),
      .our_request           (our_request),
      .estimate              (estimate),
      .estimate_valid        (estimate_valid),
      .ev_frame_sent         (pulse[4]),
      .ev_fill_sent          (pulse[5]),
      .ev_framing_error      (pulse[14]),
      .ev_cw_failed          (pulse[9]),
      .ev_header_missed      (pulse[10]),
      .ev_lock_lost          (pulse[11]),
      .ev_rx_rate_change     (pulse[7]),
      .ev_frame_received     (pulse[0]),
      .ev_fill_received      (pulse[3]),
      .ev_frame_dropped      (pulse[12]),
      .ev_frame_stopped      (pulse[13]),
      .ev_frame_delivered    (pulse[1]),
      .ev_frame_uncorrectable(pulse[2]),
      .check_done            (check_done),
      .check_corrected       (check_corrected),
      .check_bits            (check_bits),
      .check_iterations      (check_iterations)
  );

  // REFERENCE STATE
  localparam OKAY = 2'b00;
  localparam SLVERR = 2'b10;
  localparam logic [15:0] THRESHOLD_RESET[0:7] = '{
      16'h0D80, 16'h0D12, 16'h0CAC, 16'h0C6F, 16'h0C35, 16'h0C00, 16'h0BCD, 16'h0B9E
  };
  integer errors = 0;
  integer cycle = 0;
  reg [31:0] ref_reg[0:1023];  // readable value of each word
  reg [31:0] ref_count[0:14];
  reg [31:0] ref_snapshot[0:14];
  reg [15:0] ref_threshold[0:7];
  reg [15:0] ref_hysteresis;
  reg [5:0] ref_irq_status;

  always @(posedge clk) cycle <= cycle + 1;

  // CYCLE WATCHDOG
  // A response that never comes must fail the run, not hang it.
  integer waiting_cycles = 0;
  always @(posedge clk) begin
    if ((bready && !bvalid) || (rready && !rvalid) || (arvalid && !arready))
      waiting_cycles <= waiting_cycles + 1;
    else waiting_cycles <= 0;
    if (waiting_cycles > 1000) $fatal(1, "watchdog: AXI4-Lite response missing for 1000 cycles");
  end

  function automatic [1:0] word_kind(input [9:0] word);
    // 0 unmapped, 1 read-write, 2 read-only, 3 write-only, 4 write-one-to-clear
    case (word)
      10'h000, 10'h004, 10'h005: word_kind = 2;
      10'h001, 10'h002, 10'h003, 10'h010, 10'h013, 10'h015, 10'h016: word_kind = 1;
      10'h011, 10'h014: word_kind = 3;
      10'h012: word_kind = 3;
      default: begin
        if (word >= 10'h008 && word <= 10'h00F) word_kind = 1;
        else if (word >= 10'h040 && word <= 10'h04E) word_kind = 2;
        else word_kind = 0;
      end
    endcase
  endfunction

  function automatic [31:0] field_mask(input [9:0] word);
    case (word)
      10'h001: field_mask = 32'h0000_01F1;
      10'h002: field_mask = 32'h0000_001F;
      10'h003, 10'h010, 10'h016: field_mask = 32'h0000_FFFF;
      10'h013: field_mask = 32'h0000_003F;
      10'h015: field_mask = 32'h0000_1F01;
      default: field_mask = (word >= 10'h008 && word <= 10'h00F) ? 32'h0000_FFFF : 32'd0;
    endcase
  endfunction

  task automatic reference_reset();
    integer i;
    for (i = 0; i < 1024; i = i + 1) ref_reg[i] = 32'd0;
    ref_reg[10'h000] = 32'h4E59_4B01;
    ref_reg[10'h001] = 32'h0000_0180;
    ref_reg[10'h002] = 32'h0000_0006;
    ref_reg[10'h003] = 32'h0000_AAAA;
    ref_reg[10'h010] = 32'h0000_0080;
    for (i = 0; i < 8; i = i + 1) begin
      ref_threshold[i]   = THRESHOLD_RESET[i];
      ref_reg[10'h008+i] = {16'd0, THRESHOLD_RESET[i]};
    end
    ref_hysteresis = 16'h0080;
    ref_irq_status = 6'd0;
    for (i = 0; i < 15; i = i + 1) begin
      ref_count[i]    = 32'd0;
      ref_snapshot[i] = 32'd0;
    end
  endtask

  task automatic fail(input [8*64-1:0] what, input [31:0] seen, input [31:0] expected);
    errors = errors + 1;
    if (errors < 20)
      $display("ERROR %0s: seen %h expected %h at cycle %0d", what, seen, expected, cycle);
  endtask

  // AXI4-LITE MASTER
  // order 0 sends address and data together, 1 address first, 2 data first.
  integer write_exec_cycle;
  integer last_aw_cycle;
  integer last_w_cycle;
  integer last_b_cycle;
  task automatic axi_write(input [11:0] addr, input [31:0] data, input [3:0] strb,
                           input integer order, input integer gap, input integer b_delay,
                           output [1:0] resp);
    integer aw_done;
    integer w_done;
    integer waited;
    aw_done = 0;
    w_done  = 0;
    waited  = 0;
    @(negedge clk);
    awaddr = addr;
    wdata  = data;
    wstrb  = strb;
    if (order != 2) awvalid = 1'b1;
    if (order != 1) wvalid = 1'b1;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (awvalid && awready) begin
        aw_done = 1;
        last_aw_cycle = cycle;
      end
      if (wvalid && wready) begin
        w_done = 1;
        last_w_cycle = cycle;
      end
      @(negedge clk);
      if (aw_done) awvalid = 1'b0;
      if (w_done) wvalid = 1'b0;
      waited = waited + 1;
      if (waited >= gap) begin
        if (!aw_done) awvalid = 1'b1;
        if (!w_done) wvalid = 1'b1;
      end
    end
    write_exec_cycle = (last_aw_cycle > last_w_cycle ? last_aw_cycle : last_w_cycle) + 1;
    repeat (b_delay) @(negedge clk);
    bready = 1'b1;
    @(posedge clk);
    while (!bvalid) @(posedge clk);
    resp = bresp;
    last_b_cycle = cycle;
    @(negedge clk);
    bready = 1'b0;
  endtask

  integer last_ar_cycle;
  integer last_r_cycle;
  task automatic axi_read(input [11:0] addr, input integer r_delay, output [31:0] data,
                          output [1:0] resp);
    @(negedge clk);
    araddr  = addr;
    arvalid = 1'b1;
    @(posedge clk);
    while (!arready) @(posedge clk);
    last_ar_cycle = cycle;
    @(negedge clk);
    arvalid = 1'b0;
    repeat (r_delay) @(negedge clk);
    rready = 1'b1;
    @(posedge clk);
    while (!rvalid) @(posedge clk);
    data = rdata;
    resp = rresp;
    last_r_cycle = cycle;
    @(negedge clk);
    rready = 1'b0;
  endtask

  // REFERENCE WRITE
  task automatic reference_write(input [9:0] word, input [31:0] data, input [3:0] strb,
                                 output [1:0] resp);
    reg [31:0] mask;
    reg [31:0] merged;
    integer i;
    mask   = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    merged = (ref_reg[word] & ~mask) | (data & mask);
    resp   = OKAY;
    case (word_kind(
        word
    ))
      0, 2: resp = SLVERR;
      1: begin
        if (word == 10'h001 && merged[7:4] > 4'd8) resp = SLVERR;
        else ref_reg[word] = merged & field_mask(word);
      end
      default: begin
        if (word == 10'h011 && (data[0] & mask[0])) begin
          for (i = 0; i < 8; i = i + 1) ref_threshold[i] = ref_reg[10'h008+i][15:0];
          ref_hysteresis = ref_reg[10'h010][15:0];
        end
      end
    endcase
  endtask

  task automatic check_read(input [9:0] word, input integer r_delay);
    reg [31:0] data;
    reg [ 1:0] resp;
    reg [31:0] expected;
    axi_read({word, 2'b00}, r_delay, data, resp);
    if (word == 10'h012) expected = {26'd0, ref_irq_status};
    else if (word >= 10'h040 && word <= 10'h04E) expected = ref_snapshot[word-10'h040];
    else if (word == 10'h004 || word == 10'h005) expected = ref_reg[word];
    else expected = (word_kind(word) == 1 || word == 10'h000) ? ref_reg[word] : 32'd0;
    if (data !== expected) fail("read data", data, expected);
    if (resp !== (word_kind(word) == 0 ? SLVERR : OKAY))
      fail("read response", resp, {20'd0, word, 2'b00});
  endtask

  task automatic check_cfg();
    integer i;
    if (cfg_forced !== ref_reg[1][0]) fail("cfg_forced", cfg_forced, ref_reg[1][0]);
    if (cfg_forced_rate !== ref_reg[1][7:4])
      fail("cfg_forced_rate", cfg_forced_rate, ref_reg[1][7:4]);
    if (cfg_early_stop !== ref_reg[1][8]) fail("cfg_early_stop", cfg_early_stop, ref_reg[1][8]);
    if (cfg_hunt_threshold !== ref_reg[2][4:0])
      fail("cfg_hunt_threshold", cfg_hunt_threshold, ref_reg[2]);
    if (cfg_lane_class !== ref_reg[3][15:0]) fail("cfg_lane_class", cfg_lane_class, ref_reg[3]);
    if (cfg_shaped !== ref_reg[10'h015][0]) fail("cfg_shaped", cfg_shaped, ref_reg[10'h015]);
    if (cfg_prior !== ref_reg[10'h015][12:8]) fail("cfg_prior", cfg_prior, ref_reg[10'h015]);
    if (cfg_shape_offset !== ref_reg[10'h016][15:0])
      fail("cfg_shape_offset", cfg_shape_offset, ref_reg[10'h016]);
    if (cfg_hysteresis !== ref_hysteresis) fail("cfg_hysteresis", cfg_hysteresis, ref_hysteresis);
    for (i = 0; i < 8; i = i + 1) begin
      if (cfg_threshold[i*16+:16] !== ref_threshold[i])
        fail("cfg_threshold", cfg_threshold[i*16+:16], ref_threshold[i]);
    end
  endtask

  // EVENT SOURCE
  // Random pulses in the background; the reference counts every pulse it drives.
  reg events_on = 1'b0;
  reg [14:0] forced_pulse = 15'd0;  // held while events are off
  integer saturate_run = 0;
  function automatic [5:0] irq_events(input [14:0] p);
    irq_events = {p[7], p[13], p[14], p[2], p[12], p[11]};
  endfunction

  // The reference applies every pulse in the cycle it is at the ports. A write
  // executes in the cycle after its later handshake; there the snapshot takes
  // the counts from before that cycle's pulses, a clear keeps them, and a W1C
  // loses to an event.
  reg [14:0] force_at_exec = 15'd0;
  reg exec_next = 1'b0;
  reg mon_aw = 1'b0;
  reg mon_w = 1'b0;
  reg [9:0] mon_word;
  reg [5:0] mon_data;
  reg mon_strb;
  reg [31:0] add;
  reg do_snapshot;
  reg do_clear;
  reg [5:0] do_irq_clear;
  integer k;
  always @(posedge clk) begin
    do_snapshot  = 1'b0;
    do_clear     = 1'b0;
    do_irq_clear = 6'd0;
    if (rst) begin
      mon_aw = 1'b0;
      mon_w = 1'b0;
      exec_next = 1'b0;
    end else begin
      if (exec_next) begin
        exec_next = 1'b0;
        if (mon_word == 10'h014 && mon_strb) begin
          do_snapshot = mon_data[0];
          do_clear = mon_data[1];
        end
        if (mon_word == 10'h012 && mon_strb) do_irq_clear = mon_data;
      end
      if (awvalid && awready) begin
        mon_aw   = 1'b1;
        mon_word = awaddr[11:2];
      end
      if (wvalid && wready) begin
        mon_w = 1'b1;
        mon_data = wdata[5:0];
        mon_strb = wstrb[0];
      end
      if (mon_aw && mon_w) begin
        exec_next = 1'b1;
        mon_aw = 1'b0;
        mon_w = 1'b0;
      end
      if (do_snapshot) begin
        for (k = 0; k < 15; k = k + 1) ref_snapshot[k] = ref_count[k];
      end
      for (k = 0; k < 15; k = k + 1) begin
        add = 32'd0;
        if (k == 6) add = pulse[6] ? {18'd0, check_corrected} : 32'd0;
        else if (k == 7) add = pulse[6] ? {18'd0, check_bits} : 32'd0;
        else if (k == 8) add = pulse[6] ? {28'd0, check_iterations} : 32'd0;
        else if (pulse[k]) add = 32'd1;
        if (do_clear) ref_count[k] = add;
        else if ({1'b0, ref_count[k]} + {1'b0, add} > 33'hFFFF_FFFF) ref_count[k] = 32'hFFFF_FFFF;
        else ref_count[k] = ref_count[k] + add;
      end
      ref_irq_status = (ref_irq_status & ~do_irq_clear) | irq_events(pulse);
    end
  end

  always @(negedge clk) begin
    if (exec_next && !rst) begin
      pulse = forced_pulse | force_at_exec;
    end else if (saturate_run > 0) begin
      pulse = 15'h0040;
      check_corrected = 14'h3FFF;
      check_bits = 14'd0;
      check_iterations = 4'd0;
    end else if (events_on) begin
      pulse = forced_pulse;
      for (k = 0; k < 15; k = k + 1) if ($urandom_range(0, 9) == 0) pulse[k] = 1'b1;
      pulse[8] = 1'b0;  // iterations ride on check_done
      check_corrected = $urandom_range(0, 16383);
      check_bits = $urandom_range(0, 16383);
      check_iterations = $urandom_range(0, 8);
    end else begin
      pulse = forced_pulse;
    end
  end

  // OUTPUTS IN RESET
  always @(posedge clk) begin
    if (rst && (awready || wready || arready || bvalid || rvalid || irq))
      fail("output high in reset", 0, 0);
  end

  // DIRECTED RULES
  // t is the later handshake of a write or the address handshake of a read.
  // The monitor keeps what the ports showed in cycles t+1 to t+4.
  localparam TRACE = 5;
  wire [192:0] cfg_all = {
    cfg_shaped,
    cfg_prior,
    cfg_shape_offset,
    cfg_forced,
    cfg_forced_rate,
    cfg_early_stop,
    cfg_hunt_threshold,
    cfg_lane_class,
    cfg_threshold,
    cfg_hysteresis
  };
  integer handshake_cycle = -100;
  reg [192:0] cfg_trace[0:TRACE-1];
  reg irq_trace[0:TRACE-1];
  reg [2:0] ready_trace[0:TRACE-1];  // awready, wready, arready
  reg [1:0] valid_trace[0:TRACE-1];  // bvalid, rvalid

  always @(posedge clk) begin
    if (cycle > handshake_cycle && cycle < handshake_cycle + TRACE) begin
      cfg_trace[cycle-handshake_cycle]   = cfg_all;
      irq_trace[cycle-handshake_cycle]   = irq;
      ready_trace[cycle-handshake_cycle] = {awready, wready, arready};
      valid_trace[cycle-handshake_cycle] = {bvalid, rvalid};
    end
  end

  // order 0 sends address and data together, 1 address first, 2 data first.
  // The response is left waiting for hold cycles.
  task automatic timed_write(input [11:0] addr, input [31:0] data, input [3:0] strb,
                             input integer order, input integer hold, output [1:0] resp);
    reg aw_done;
    reg w_done;
    aw_done = 1'b0;
    w_done  = 1'b0;
    @(negedge clk);
    awaddr  = addr;
    wdata   = data;
    wstrb   = strb;
    awvalid = (order != 2);
    wvalid  = (order != 1);
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (awvalid && awready) aw_done = 1'b1;
      if (wvalid && wready) w_done = 1'b1;
      if (aw_done && w_done) handshake_cycle = cycle;
      @(negedge clk);
      awvalid = !aw_done;
      wvalid  = !w_done;
    end
    repeat (1 + hold) @(posedge clk);
    @(negedge clk);
    bready = 1'b1;
    @(posedge clk);
    if (!bvalid) fail("bvalid dropped before its handshake", 0, 1);
    resp = bresp;
    if (awready || wready) fail("write ready high before the response was taken", 1, 0);
    @(negedge clk);
    bready = 1'b0;
    @(posedge clk);
    if (bvalid || !awready || !wready) fail("write channel not free after the response", 0, 1);
  endtask

  task automatic timed_read(input [11:0] addr, input integer hold, output [31:0] data,
                            output [1:0] resp);
    @(negedge clk);
    araddr  = addr;
    arvalid = 1'b1;
    @(posedge clk);
    if (!arready) fail("arready low on an idle read channel", 0, 1);
    handshake_cycle = cycle;
    @(negedge clk);
    arvalid = 1'b0;
    repeat (1 + hold) @(posedge clk);
    @(negedge clk);
    rready = 1'b1;
    @(posedge clk);
    data = rdata;
    resp = rresp;
    if (!rvalid) fail("rvalid dropped before its handshake", 0, 1);
    if (arready) fail("arready high before the response was taken", 1, 0);
    @(negedge clk);
    rready = 1'b0;
    @(posedge clk);
    if (rvalid || !arready) fail("read channel not free after the response", 0, 1);
  endtask

  // A write takes effect at the end of t+1 and answers in t+2; the readies
  // stay low from the handshake until the response is taken.
  task automatic check_write_timing(input [8*40-1:0] what, input [192:0] cfg_start,
                                    input integer hold);
    integer c;
    if (cfg_trace[1] !== cfg_start) fail({what, ": changed before the end of t+1"}, 0, 0);
    if (cfg_trace[2] !== cfg_all) fail({what, ": not in effect in t+2"}, 0, 0);
    if (valid_trace[1][1] !== 1'b0) fail({what, ": bvalid in t+1"}, 1, 0);
    if (valid_trace[2][1] !== 1'b1) fail({what, ": bvalid not in t+2"}, 0, 1);
    for (c = 1; c < TRACE && c <= 2 + hold; c = c + 1) begin
      if (ready_trace[c][2:1] !== 2'b00) fail({what, ": write ready while busy"}, c, 0);
    end
  endtask

  task automatic directed_rules();
    reg [192:0] cfg_start;
    reg [ 31:0] value;
    reg [ 1:0] answer;
    integer order;
    integer n;

    // Write timing in every handshake order
    for (order = 0; order < 3; order = order + 1) begin
      cfg_start = cfg_all;
      timed_write(12'h008, 32'h0000_0010 + order, 4'h1, order, order, answer);
      reference_write(10'h002, 32'h0000_0010 + order, 4'h1, resp);
      if (answer !== OKAY) fail("SYNC_CONFIG write", answer, OKAY);
      check_write_timing("SYNC_CONFIG write", cfg_start, order);
      if (cfg_trace[2] === cfg_start) fail("SYNC_CONFIG write changed nothing", 0, 0);
    end

    // A read answers in t+2
    timed_read(12'h008, 2, value, answer);
    if (valid_trace[1][0] !== 1'b0) fail("rvalid in t+1", 1, 0);
    if (valid_trace[2][0] !== 1'b1) fail("rvalid not in t+2", 0, 1);
    for (n = 1; n <= 4; n = n + 1) if (ready_trace[n][0] !== 1'b0) fail("arready while busy", n, 0);
    if (value !== 32'h0000_0012 || answer !== OKAY) fail("SYNC_CONFIG read", value, 32'h12);

    // The rate check sees CONFIG after the strobes are merged
    timed_write(12'h004, 32'h0000_0031, 4'h1, 0, 0, answer);
    reference_write(10'h001, 32'h0000_0031, 4'h1, resp);
    if (answer !== OKAY) fail("CONFIG rate 3", answer, OKAY);
    cfg_start = cfg_all;
    timed_write(12'h004, 32'h0000_00F0, 4'h2, 0, 0, answer);
    if (answer !== OKAY) fail("CONFIG byte 1 over a byte-0 rate of 15", answer, OKAY);
    reference_write(10'h001, 32'h0000_00F0, 4'h2, resp);
    if (cfg_forced_rate !== 4'd3 || cfg_early_stop !== 1'b0 || cfg_forced !== 1'b1)
      fail("CONFIG byte 1 alone", {cfg_forced_rate, 3'd0, cfg_early_stop, 3'd0, cfg_forced},
           32'h301);
    check_write_timing("CONFIG byte 1", cfg_start, 0);
    cfg_start = cfg_all;
    timed_write(12'h004, 32'h0000_0190, 4'h3, 0, 0, answer);
    if (answer !== SLVERR) fail("CONFIG rate 9", answer, SLVERR);
    timed_write(12'h004, 32'h0000_0090, 4'h1, 1, 0, answer);
    if (answer !== SLVERR) fail("CONFIG rate 9 in byte 0", answer, SLVERR);
    if (cfg_all !== cfg_start) fail("refused CONFIG write changed a field", 0, 0);

    // A write without strobes answers OKAY and changes nothing
    for (n = 0; n < 13; n = n + 1) begin
      case (n)
        0: word = 10'h001;
        1: word = 10'h002;
        2: word = 10'h003;
        3: word = 10'h008;
        4: word = 10'h00F;
        5: word = 10'h010;
        6: word = 10'h011;
        7: word = 10'h012;
        8: word = 10'h013;
        9: word = 10'h014;
        10: word = 10'h015;
        11: word = 10'h016;
        default: word = 10'h001;
      endcase
      cfg_start = cfg_all;
      timed_write({word[9:0], 2'b00}, 32'hFFFF_FFFF, 4'h0, n % 3, 0, answer);
      reference_write(word[9:0], 32'hFFFF_FFFF, 4'h0, resp);
      if (answer !== OKAY) fail("write without strobes", answer, {20'd0, word[9:0], 2'b00});
      if (cfg_all !== cfg_start) fail("write without strobes changed a field", 0, word);
      check_read(word[9:0], 0);
    end

    // SHAPE and SHAPE_OFFSET by byte, with the write timing of every register
    cfg_start = cfg_all;
    timed_write(12'h054, 32'hFFFF_F0E1, 4'h1, 1, 0, answer);
    reference_write(10'h015, 32'hFFFF_F0E1, 4'h1, resp);
    if (answer !== OKAY || cfg_shaped !== 1'b1) fail("SHAPE byte 0", cfg_shaped, 1);
    check_cfg();
    check_write_timing("SHAPE byte 0", cfg_start, 0);
    cfg_start = cfg_all;
    timed_write(12'h054, 32'h0000_1000, 4'h2, 2, 0, answer);
    reference_write(10'h015, 32'h0000_1000, 4'h2, resp);
    if (cfg_shaped !== 1'b1 || cfg_prior !== 5'h10)
      fail("SHAPE prior -16", {cfg_prior, 3'd0, cfg_shaped}, 32'h1001);
    check_write_timing("SHAPE byte 1", cfg_start, 0);
    check_read(10'h015, 0);
    cfg_start = cfg_all;
    timed_write(12'h058, 32'h1234_8002, 4'h3, 0, 0, answer);
    reference_write(10'h016, 32'h1234_8002, 4'h3, resp);
    if (cfg_shape_offset !== 16'h8002) fail("SHAPE_OFFSET", cfg_shape_offset, 32'h8002);
    check_write_timing("SHAPE_OFFSET", cfg_start, 0);
    timed_write(12'h058, 32'h0000_7F00, 4'h2, 1, 0, answer);
    reference_write(10'h016, 32'h0000_7F00, 4'h2, resp);
    check_read(10'h016, 0);
    check_cfg();

    // TABLE_COMMIT moves all nine shadows in one cycle, and not before
    for (n = 0; n < 8; n = n + 1) begin
      timed_write(12'h020 + 4 * n, 32'h0000_1100 + n, 4'h3, n % 3, 0, answer);
      reference_write(10'h008 + n, 32'h0000_1100 + n, 4'h3, resp);
    end
    timed_write(12'h040, 32'h0000_0123, 4'h3, 0, 0, answer);
    reference_write(10'h010, 32'h0000_0123, 4'h3, resp);
    check_cfg();
    cfg_start = cfg_all;
    timed_write(12'h044, 32'h0000_0001, 4'h1, 2, 1, answer);
    reference_write(10'h011, 32'h0000_0001, 4'h1, resp);
    check_write_timing("TABLE_COMMIT", cfg_start, 1);
    check_cfg();

    // irq follows IRQ_STATUS one cycle later, set and cleared
    timed_write(12'h04C, 32'h0000_0001, 4'h1, 0, 0, answer);
    reference_write(10'h013, 32'h0000_0001, 4'h1, resp);
    timed_write(12'h048, 32'h0000_003F, 4'h1, 0, 0, answer);
    repeat (3) @(posedge clk);
    if (irq !== 1'b0) fail("irq with nothing pending", irq, 0);
    forced_pulse = 15'h0800;  // LOCK_LOST in the next cycle
    @(posedge clk);
    handshake_cycle = cycle;  // the event's cycle
    forced_pulse = 15'd0;
    repeat (TRACE) @(posedge clk);
    if (irq_trace[1] !== 1'b0) fail("irq in the cycle IRQ_STATUS sets", 1, 0);
    if (irq_trace[2] !== 1'b1) fail("irq not one cycle after IRQ_STATUS", 0, 1);
    timed_write(12'h048, 32'h0000_0001, 4'h1, 1, 2, answer);
    if (irq_trace[2] !== 1'b1) fail("irq dropped before IRQ_STATUS cleared", 0, 1);
    if (irq_trace[3] !== 1'b0) fail("irq not one cycle after the clear", 1, 0);
    check_read(10'h012, 0);

    // A snapshot is readable in the cycle after it executes
    for (n = 0; n < 4; n = n + 1) begin
      forced_pulse = (n % 2) ? 15'h0011 : 15'h0001;  // FRAMES_RECEIVED, FRAMES_SENT
      repeat (3 + n) @(posedge clk);
      forced_pulse = 15'd0;
      repeat (2) @(posedge clk);
      @(negedge clk);
      awaddr  = 12'h050;
      wdata   = 32'h0000_0001;
      wstrb   = 4'h1;
      awvalid = 1'b1;
      wvalid  = 1'b1;
      @(posedge clk);
      if (!(awready && wready)) fail("write channel busy", {awready, wready}, 3);
      @(negedge clk);
      awvalid = 1'b0;
      wvalid  = 1'b0;
      araddr  = (n % 2) ? 12'h110 : 12'h100;
      arvalid = 1'b1;
      @(posedge clk);  // t+1 of the write and t of the read
      if (!arready) fail("arready low while only a write is open", 0, 1);
      @(negedge clk);
      arvalid = 1'b0;
      bready  = 1'b1;
      @(posedge clk);  // t+2 of the write, where the read takes its data
      if (!bvalid) fail("write answer missing in t+2", bvalid, 1);
      @(negedge clk);
      bready = 1'b0;
      rready = 1'b1;
      @(posedge clk);
      if (!rvalid) fail("read answer missing in t+2 of the read", rvalid, 1);
      if (rdata !== ref_snapshot[(n%2)?4:0])
        fail("read in t+1 of a snapshot", rdata, ref_snapshot[(n%2)?4:0]);
      if (rdata === 32'd0) fail("snapshot case counted nothing", rdata, 1);
      @(negedge clk);
      rready = 1'b0;
    end
  endtask

  // TEST SEQUENCE
  reg [31:0] data;
  reg [3:0] strb;
  reg [1:0] resp;
  reg [1:0] expected_resp;
  integer i;
  integer word;
  integer t;
  initial begin
    void'($urandom(SEED));
    reference_reset();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst = 1'b0;

    // Access in the first cycle after reset, then every reset value
    @(negedge clk);
    rst = 1'b1;
    @(negedge clk);
    rst = 1'b0;
    araddr = 12'h000;
    arvalid = 1'b1;
    @(posedge clk);
    if (!arready) fail("arready in the first cycle after reset", arready, 1);
    @(negedge clk);
    arvalid = 1'b0;
    rready  = 1'b1;
    @(posedge clk);
    while (!rvalid) @(posedge clk);
    if (rdata !== 32'h4E59_4B01) fail("ID after reset", rdata, 32'h4E59_4B01);
    @(negedge clk);
    rready = 1'b0;
    for (word = 0; word < 1024; word = word + ((word < 10'h060) ? 1 : 37)) check_read(word[9:0], 0);
    check_cfg();

    // Handshake timing
    axi_write(12'h020, 32'h1234, 4'hF, 0, 0, 0, resp);
    $display("timing: write AW/W together at %0d, B at %0d", last_aw_cycle, last_b_cycle);
    axi_read(12'h020, 0, data, resp);
    $display("timing: AR at %0d, R at %0d", last_ar_cycle, last_r_cycle);
    reference_write(10'h008, 32'h1234, 4'hF, resp);

    // Random register traffic with every handshake order
    for (i = 0; i < 800; i = i + 1) begin
      t = $urandom_range(0, 99);
      if (t < 60) word = $urandom_range(0, 10'h16);
      else if (t < 75) word = 10'h040 + $urandom_range(0, 15);
      else word = $urandom_range(0, 1023);
      data = $urandom();
      if ($urandom_range(0, 3) == 0) data[7:4] = $urandom_range(0, 8);
      if (word == 10'h014) data = 32'd0;
      strb = $urandom_range(0, 15);
      if (word == 10'h004) begin
        rx_locked = $urandom_range(0, 1);
        rx_rate = $urandom_range(0, 8);
        tx_rate = $urandom_range(0, 8);
        tx_next = $urandom_range(0, 8);
        tx_pending = $urandom_range(0, 1);
        peer_request = $urandom_range(0, 8);
        our_request = $urandom_range(0, 8);
        estimate = $urandom();
        estimate_valid = $urandom_range(0, 1);
        ref_reg[10'h004] = {
          8'd0, our_request, peer_request, tx_next, tx_rate, rx_rate, 2'd0, tx_pending, rx_locked
        };
        ref_reg[10'h005] = {estimate_valid, 15'd0, estimate};
      end
      axi_write({word[9:0], 2'b00}, data, strb, $urandom_range(0, 2), $urandom_range(0, 3),
                $urandom_range(0, 3), resp);
      reference_write(word[9:0], data, strb, expected_resp);
      if (resp !== expected_resp) fail("write response", resp, {20'd0, word[9:0], 2'b00});
      check_read(word[9:0], $urandom_range(0, 2));
      check_cfg();
    end

    // Interrupt: sticky bits, enables, a clear that meets an event
    axi_write(12'h04C, 32'h3F, 4'h1, 0, 0, 0, resp);
    reference_write(10'h013, 32'h3F, 4'h1, resp);
    axi_write(12'h048, 32'h3F, 4'h1, 0, 0, 0, resp);
    repeat (3) @(negedge clk);
    if (irq !== 1'b0) fail("irq with nothing pending", irq, 0);
    force_at_exec = 15'h0800;  // LOCK_LOST and a W1C of it in the same cycle
    axi_write(12'h048, 32'h01, 4'h1, 0, 0, 0, resp);
    force_at_exec = 15'd0;
    check_read(10'h012, 0);
    if (ref_irq_status[0] !== 1'b1) fail("reference lost the event", ref_irq_status, 1);
    repeat (2) @(negedge clk);
    if (irq !== 1'b1) fail("irq with an enabled event", irq, 1);
    axi_write(12'h04C, 32'h3E, 4'h1, 0, 0, 0, resp);
    reference_write(10'h013, 32'h3E, 4'h1, resp);
    repeat (3) @(negedge clk);
    if (irq !== 1'b0) fail("irq with the event disabled", irq, 0);
    axi_write(12'h048, 32'h3F, 4'h1, 0, 0, 0, resp);
    check_read(10'h012, 0);

    // Counters under random events: snapshots, clears, and commands that meet events
    events_on = 1'b1;
    for (i = 0; i < 60; i = i + 1) begin
      repeat ($urandom_range(0, 40)) @(negedge clk);
      t = $urandom_range(0, 3);
      if ($urandom_range(0, 1)) force_at_exec = 15'h7FFF;
      axi_write(12'h050, {30'd0, t[1:0]}, 4'h1, $urandom_range(0, 2), $urandom_range(0, 2), 0,
                resp);
      force_at_exec = 15'd0;
      for (word = 10'h040; word <= 10'h04E; word = word + 1) check_read(word[9:0], 0);
      check_read(10'h012, 0);
    end
    events_on = 1'b0;

    // Saturation of the widest counter
    axi_write(12'h050, 32'h2, 4'h1, 0, 0, 0, resp);
    saturate_run = 1;
    repeat (262200) @(negedge clk);
    saturate_run = 0;
    @(negedge clk);
    pulse = 15'd0;
    axi_write(12'h050, 32'h1, 4'h1, 0, 0, 0, resp);
    check_read(10'h046, 0);
    if (ref_snapshot[6] !== 32'hFFFF_FFFF) fail("reference did not saturate", ref_snapshot[6], 0);

    // Cycle-exact register rules
    directed_rules();
    check_cfg();

    // Reset in the middle of a write and of a read, then an access in the first cycle
    @(negedge clk);
    awaddr  = 12'h004;
    awvalid = 1'b1;
    @(negedge clk);
    awvalid = 1'b0;
    araddr  = 12'h000;
    arvalid = 1'b1;
    @(negedge clk);
    arvalid = 1'b0;
    rst = 1'b1;
    reference_reset();
    repeat (3) @(negedge clk);
    rst = 1'b0;
    axi_write(12'h004, 32'h0000_0071, 4'hF, 0, 0, 0, resp);
    reference_write(10'h001, 32'h0000_0071, 4'hF, expected_resp);
    if (resp !== OKAY) fail("write after reset", resp, OKAY);
    check_read(10'h001, 0);
    check_read(10'h040, 0);
    check_read(10'h012, 0);
    check_cfg();

    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule
