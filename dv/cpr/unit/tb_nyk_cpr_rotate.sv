// Stimulus for the rotator and its lookahead, written to a trace that check_rotate.py compares.
module tb_nyk_cpr_rotate;

  localparam integer CYCLES = 30000;
  localparam integer RESET_AGAIN = 15000;

  reg clk = 1'b0;
  reg rst;
  reg [71:0] nco_data;
  reg nco_valid;
  reg nco_enable;
  reg [15:0] phase_x;
  reg [15:0] phase_y;
  reg [1:0] quadrant_x;
  reg [1:0] quadrant_y;
  reg decision_valid;
  reg [1:0] fix_x;
  reg [1:0] fix_y;
  reg [5:0] header_age;
  reg header_slot;
  reg mark_header;
  reg mark_slip_x;
  reg mark_slip_y;
  reg acquired_set;
  reg acquired_clear;
  wire [63:0] rot_data;
  wire rot_valid;
  wire [63:0] m_sym_data;
  wire m_sym_valid;
  wire [4:0] m_sym_user;
  integer trace;
  integer cycle;
  integer mode;
  integer slot;
  integer value;
  string path;

  always #5 clk = ~clk;

  nyk_cpr_rotate dut (
      .clk           (clk),
      .rst           (rst),
      .nco_data      (nco_data),
      .nco_valid     (nco_valid),
      .nco_enable    (nco_enable),
      .phase_x       (phase_x),
      .phase_y       (phase_y),
      .quadrant_x    (quadrant_x),
      .quadrant_y    (quadrant_y),
      .decision_valid(decision_valid),
      .fix_x         (fix_x),
      .fix_y         (fix_y),
      .header_age    (header_age),
      .header_slot   (header_slot),
      .mark_header   (mark_header),
      .mark_slip_x   (mark_slip_x),
      .mark_slip_y   (mark_slip_y),
      .acquired_set  (acquired_set),
      .acquired_clear(acquired_clear),
      .rot_data      (rot_data),
      .rot_valid     (rot_valid),
      .m_sym_data    (m_sym_data),
      .m_sym_valid   (m_sym_valid),
      .m_sym_user    (m_sym_user)
  );

  // Modes: 0 full-range symbols and any age, 1 symbols of the input range and
  // the ages a tracker can give, 2 fixed angles and symbols without decisions
  initial begin
    if (!$value$plusargs("mode=%d", mode)) mode = 0;
    if (!$value$plusargs("trace=%s", path)) path = "trace.txt";
    trace = $fopen(path, "w");
    if (trace == 0) $fatal(1, "cannot open %s", path);
    phase_x = 16'd0;
    phase_y = 16'd0;
    quadrant_x = 2'd0;
    quadrant_y = 2'd0;
    #1;
    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      rst = (cycle < 3) || (cycle >= RESET_AGAIN && cycle < RESET_AGAIN + 3);
      nco_valid = ($urandom % 5) != 0;
      nco_enable = ($urandom % 20) != 0;
      for (slot = 0; slot < 8; slot = slot + 1) begin
        value = (mode == 1) ? ($urandom % 256) - 128 : ($urandom % 512) - 256;
        nco_data[9*slot+:9] = value[8:0];
      end
      if ($urandom % 8 == 0) begin
        phase_x = $urandom;
        quadrant_x = $urandom;
      end
      if ($urandom % 8 == 0) begin
        phase_y = $urandom;
        quadrant_y = $urandom;
      end
      decision_valid = ($urandom % 25 == 0) &&
          !(cycle >= RESET_AGAIN - 10 && cycle < RESET_AGAIN + 10);
      fix_x = $urandom;
      fix_y = $urandom;
      header_age = (mode == 1) ? 7 + $urandom % 57 : $urandom;
      header_slot = $urandom;
      mark_header = $urandom;
      mark_slip_x = $urandom;
      mark_slip_y = $urandom;
      acquired_set = ($urandom % 4 == 0);
      acquired_clear = !acquired_set && ($urandom % 4 == 0);
      if (mode == 2) begin
        rst = cycle < 3;
        nco_valid = 1'b1;
        nco_enable = 1'b1;
        decision_valid = 1'b0;
        quadrant_x = 2'd0;
        if (cycle % 2 == 0) begin
          // a = 0 for X and a quarter turn for Y
          phase_x = 16'd8;
          phase_y = 16'd8;
          quadrant_y = 2'd1;
          nco_data = {9'h0ff, -9'sd100, 9'd0, 9'd100, 9'd1, -9'sd128, -9'sd128, 9'd128};
        end else begin
          // a = 8 for X, an eighth of a turn, where 128 C[8] / 256 ends in one half
          phase_x = 16'd16;
          phase_y = 16'd0;
          quadrant_y = 2'd0;
          nco_data = {9'd0, 9'd0, 9'd0, -9'sd128, 9'd0, 9'd0, 9'd0, 9'd128};
        end
      end
      #1;
      $fwrite(trace, "%0d %0d %0d %0d %018h %04h %04h %0d %0d ", cycle, rst, nco_valid, nco_enable,
              nco_data, phase_x, phase_y, quadrant_x, quadrant_y);
      $fwrite(trace, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d ", decision_valid, fix_x, fix_y,
              header_age, header_slot, mark_header, mark_slip_x, mark_slip_y, acquired_set,
              acquired_clear);
      $fwrite(trace, "%0d %016h %0d %016h %02h\n", rot_valid, rot_data, m_sym_valid, m_sym_data,
              m_sym_user);
      @(posedge clk);
      #1;
    end
    $fclose(trace);
    $finish;
  end

endmodule
