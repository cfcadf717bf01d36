`timescale 1ns / 1ps
`include "nyk_defs.vh"

module tb_nyk_dec #(
    parameter int LIFT = 32
);

  localparam int BUFFERS = 4;
  localparam int SLOTS = 3;
  localparam int WORDS = 18;
  localparam int COLUMNS = 36;
  localparam int MAX_FRAMES = 512;
  localparam int POST_W = 8 * LIFT;
  localparam int LLR_W = 5 * LIFT;
  localparam int DEADLINE_LEAD = 200;
  localparam int CHECK_LEAD = 170;
  localparam int CHECK_CYCLES_MAX = 64;

  // BUFFER STATES
  typedef enum int {
    FREE,
    DECODE,
    WAIT,
    CHECK,
    RELEASE
  } state_t;

  logic clk = 1'b0;
  logic bench_rst = 1'b1;
  logic traffic_rst = 1'b0;
  logic rst;
  always #5 clk = ~clk;
  assign rst = bench_rst | traffic_rst;

  // DUT PORTS
  logic                              cfg_early_stop;
  logic [               BUFFERS-1:0] decode_active;
  logic [               BUFFERS-1:0] decode_start;
  logic [             4*BUFFERS-1:0] decode_rate;
  logic [             2*BUFFERS-1:0] decode_slot;
  logic [             2*BUFFERS-1:0] decode_age;
  logic [               BUFFERS-1:0] decode_deadline;
  logic                              decode_done;
  logic [                       1:0] decode_done_buffer;
  logic                              decode_done_stopped;
  logic                              dec_rd_valid;
  logic [                       1:0] dec_rd_buffer;
  logic [                       4:0] dec_rd_word_a;
  logic [                       4:0] dec_rd_word_b;
  logic [                POST_W-1:0] dec_rd_post_a;
  logic [                POST_W-1:0] dec_rd_post_b;
  logic [                       1:0] dec_wr_valid;
  logic [                       3:0] dec_wr_buffer;
  logic [                       1:0] dec_wr_enable_a;
  logic [                       1:0] dec_wr_enable_b;
  logic [                       9:0] dec_wr_word_a;
  logic [                       9:0] dec_wr_word_b;
  logic [              2*POST_W-1:0] dec_wr_post_a;
  logic [              2*POST_W-1:0] dec_wr_post_b;
  logic                              check_start;
  logic [                       1:0] check_buffer;
  logic [                       3:0] check_rate;
  logic                              chk_rd_valid;
  logic [                       4:0] chk_rd_word_a;
  logic [                       4:0] chk_rd_word_b;
  logic [                POST_W-1:0] chk_rd_post_a;
  logic [                POST_W-1:0] chk_rd_post_b;
  logic [                  LIFT-1:0] chk_rd_hard_a;
  logic [                  LIFT-1:0] chk_rd_hard_b;
  logic                              check_done;
  logic [                       1:0] check_done_buffer;
  logic                              check_uncorrectable;
  logic [                       3:0] check_iterations;
  logic [                      13:0] check_corrected;
  logic [                      13:0] check_bits;
  logic [                       1:0] rot_buffer;
  logic [                       5:0] rot_column;
  logic [                       7:0] rot_shift;

  nyk_dec #(
      .LIFT(LIFT)
  ) dut (
      .clk                (clk),
      .rst                (rst),
      .cfg_early_stop     (cfg_early_stop),
      .decode_active      (decode_active),
      .decode_start       (decode_start),
      .decode_rate        (decode_rate),
      .decode_slot        (decode_slot),
      .decode_age         (decode_age),
      .decode_deadline    (decode_deadline),
      .decode_done        (decode_done),
      .decode_done_buffer (decode_done_buffer),
      .decode_done_stopped(decode_done_stopped),
      .dec_rd_valid       (dec_rd_valid),
      .dec_rd_buffer      (dec_rd_buffer),
      .dec_rd_word_a      (dec_rd_word_a),
      .dec_rd_word_b      (dec_rd_word_b),
      .dec_rd_post_a      (dec_rd_post_a),
      .dec_rd_post_b      (dec_rd_post_b),
      .dec_wr_valid       (dec_wr_valid),
      .dec_wr_buffer      (dec_wr_buffer),
      .dec_wr_enable_a    (dec_wr_enable_a),
      .dec_wr_enable_b    (dec_wr_enable_b),
      .dec_wr_word_a      (dec_wr_word_a),
      .dec_wr_word_b      (dec_wr_word_b),
      .dec_wr_post_a      (dec_wr_post_a),
      .dec_wr_post_b      (dec_wr_post_b),
      .check_start        (check_start),
      .check_buffer       (check_buffer),
      .check_rate         (check_rate),
      .chk_rd_valid       (chk_rd_valid),
      .chk_rd_word_a      (chk_rd_word_a),
      .chk_rd_word_b      (chk_rd_word_b),
      .chk_rd_post_a      (chk_rd_post_a),
      .chk_rd_post_b      (chk_rd_post_b),
      .chk_rd_hard_a      (chk_rd_hard_a),
      .chk_rd_hard_b      (chk_rd_hard_b),
      .check_done         (check_done),
      .check_done_buffer  (check_done_buffer),
      .check_uncorrectable(check_uncorrectable),
      .check_iterations   (check_iterations),
      .check_corrected    (check_corrected),
      .check_bits         (check_bits),
      .rot_buffer         (rot_buffer),
      .rot_column         (rot_column),
      .rot_shift          (rot_shift)
  );

  // STIMULUS FILES
  string data_dir;
  int frame_count;
  int early_stop_setting;
  int reset_start;
  int reset_cycles;
  int end_cycle;
  int frame_close[MAX_FRAMES];
  int frame_release[MAX_FRAMES];
  int frame_rate[MAX_FRAMES];
  logic [LLR_W-1:0] llr_lines[MAX_FRAMES*COLUMNS];
  logic [5:0] column_map[COLUMNS];  // {bank, word}
  int result_file;

  // BUFFER MODEL
  logic [POST_W-1:0] post_mem[BUFFERS][2][WORDS];
  logic [LIFT-1:0] hard_mem[BUFFERS][2][WORDS];
  state_t buffer_state[BUFFERS];
  int buffer_frame[BUFFERS];
  int buffer_release[BUFFERS];
  int buffer_slot[BUFFERS];
  bit probe_pending = 1'b0;
  bit buffer_deadline_seen[BUFFERS];
  int buffer_done_cycle[BUFFERS];
  bit buffer_stopped[BUFFERS];
  int check_started_cycle[BUFFERS];
  bit slot_busy[SLOTS];

  // READ PIPELINES, RAM STAGE THEN OUTPUT STAGE
  logic [POST_W-1:0] dec_stage_a;
  logic [POST_W-1:0] dec_stage_b;
  logic [POST_W-1:0] chk_stage_a;
  logic [POST_W-1:0] chk_stage_b;
  logic [LIFT-1:0] chk_stage_hard_a;
  logic [LIFT-1:0] chk_stage_hard_b;
  logic [POST_W-1:0] dec_out_a;
  logic [POST_W-1:0] dec_out_b;
  logic [POST_W-1:0] chk_out_a;
  logic [POST_W-1:0] chk_out_b;
  logic [LIFT-1:0] chk_out_hard_a;
  logic [LIFT-1:0] chk_out_hard_b;

  // READBACK
  bit readback_active;
  int readback_buffer;
  int readback_column;

  int now;
  int errors;
  int active_count;
  int max_active;
  int next_frame;
  int frames_checked;

  // WRITE CONTROL, ONE CYCLE AHEAD OF THE DATA
  logic [1:0] land_valid;
  logic [3:0] land_buffer;
  logic [1:0] land_enable_a;
  logic [1:0] land_enable_b;
  logic [9:0] land_word_a;
  logic [9:0] land_word_b;

  always @(posedge clk) begin
    land_valid    <= rst ? 2'b00 : dec_wr_valid;
    land_buffer   <= dec_wr_buffer;
    land_enable_a <= dec_wr_enable_a;
    land_enable_b <= dec_wr_enable_b;
    land_word_a   <= dec_wr_word_a;
    land_word_b   <= dec_wr_word_b;
  end

  // WRITE-BACK MESSAGE TAKEN FROM THE CHECK-NODE RESULT
  // A row whose first write-back pair is one cycle behind its merge takes its
  // message from the result register, because the queue read still returns
  // the old word then.
  logic [1:0] late_message;

  assign late_message[0] = dut.g_lane[0].u_lane.wb1_valid_reg && dut.g_lane[0].u_lane.wb1_first_reg &&
      !dut.g_lane[0].u_lane.wb1_message_merging && dut.g_lane[0].u_lane.wb1_message_arriving;
  assign late_message[1] = dut.g_lane[1].u_lane.wb1_valid_reg && dut.g_lane[1].u_lane.wb1_first_reg &&
      !dut.g_lane[1].u_lane.wb1_message_merging && dut.g_lane[1].u_lane.wb1_message_arriving;

  always @(posedge clk) begin
    if (!rst && late_message[0])
      $fwrite(result_file, "late %0d 0 %0d\n", now, dut.g_lane[0].u_lane.wb1_buffer_reg);
    if (!rst && late_message[1])
      $fwrite(result_file, "late %0d 1 %0d\n", now, dut.g_lane[1].u_lane.wb1_buffer_reg);
  end

  int fill_pattern;  // 0 random, else a constant byte for idle read data and unsent columns

  function automatic logic [POST_W-1:0] random_post();
    logic [POST_W-1:0] value;
    for (int i = 0; i < LIFT; i++) value[8*i+:8] = fill_pattern != 0 ? 8'(fill_pattern) : 8'($urandom);
    return value;
  endfunction

  function automatic logic [LIFT-1:0] random_hard();
    logic [LIFT-1:0] value;
    for (int i = 0; i < LIFT; i++) value[i] = 1'($urandom);
    return value;
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", now, message);
  endtask

  function automatic bit in_state(input int buffer, input state_t state);
    return buffer_state[buffer] == state;
  endfunction

  // LOAD A FRAME INTO A BUFFER
  task automatic load_frame(input int frame, input int buffer);
    int rate;
    logic [LLR_W-1:0] line;
    logic [POST_W-1:0] post;
    logic [LIFT-1:0] hard;
    logic signed [4:0] llr;
    rate = frame_rate[frame];
    for (int c = 0; c < COLUMNS; c++) begin
      line = llr_lines[frame*COLUMNS+c];
      if (c < 28 + rate) begin
        for (int i = 0; i < LIFT; i++) begin
          llr = line[5*i+:5];
          post[8*i+:8] = 8'(signed'(llr));
          hard[i] = (llr <= 0);
        end
      end else begin
        post = random_post();
        hard = random_hard();
      end
      post_mem[buffer][column_map[c][5]][column_map[c][4:0]] <= post;
      hard_mem[buffer][column_map[c][5]][column_map[c][4:0]] <= hard;
    end
  endtask

  // RESULT DUMP
  task automatic dump_column(input int buffer, input int column);
    logic [POST_W-1:0] stored;
    logic [POST_W-1:0] natural;
    int rotation;
    stored   = post_mem[buffer][column_map[column][5]][column_map[column][4:0]];
    rotation = int'(rot_shift);
    if (rotation >= LIFT) fail($sformatf("rot_shift %0d out of range", rotation));
    for (int i = 0; i < LIFT; i++) natural[8*i+:8] = stored[8*((i-rotation+LIFT)%LIFT)+:8];
    $fwrite(result_file, "column %0d %0d %0d %h\n", buffer_frame[buffer], column, rotation,
            natural);
  endtask

  initial begin
    int file;
    int status;
    if (!$value$plusargs("data=%s", data_dir)) $fatal(1, "no +data=");
    if (!$value$plusargs("fill_pattern=%d", fill_pattern)) fill_pattern = 0;
    file = $fopen({data_dir, "/frames.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open frames.txt");
    status = $fscanf(file, "%d %d %d %d %d\n", frame_count, early_stop_setting, reset_start,
                     reset_cycles, end_cycle);
    if (frame_count > MAX_FRAMES) $fatal(1, "too many frames");
    for (int f = 0; f < frame_count; f++)
      status = $fscanf(file, "%d %d %d\n", frame_close[f], frame_release[f], frame_rate[f]);
    $fclose(file);
    $readmemh({data_dir, "/llr.hex"}, llr_lines);
    $readmemh({data_dir, "/columns.hex"}, column_map);
    result_file = $fopen({data_dir, "/result.txt"}, "w");
  end

  // RESET
  initial begin
    bench_rst = 1'b1;
    repeat (8) @(posedge clk);
    bench_rst <= 1'b0;
  end

  assign dec_rd_post_a = dec_out_a;
  assign dec_rd_post_b = dec_out_b;
  assign chk_rd_post_a = chk_out_a;
  assign chk_rd_post_b = chk_out_b;
  assign chk_rd_hard_a = chk_out_hard_a;
  assign chk_rd_hard_b = chk_out_hard_b;

  always @(posedge clk) begin
    dec_out_a <= dec_stage_a;
    dec_out_b <= dec_stage_b;
    chk_out_a <= chk_stage_a;
    chk_out_b <= chk_stage_b;
    chk_out_hard_a <= chk_stage_hard_a;
    chk_out_hard_b <= chk_stage_hard_b;
  end

  // BUFFER SIDE, ONE STEP PER CYCLE
  always @(posedge clk) begin
    int buffer;
    int frame;
    if (bench_rst) begin
      now <= 0;
      cfg_early_stop <= 1'b1;
      decode_active <= '0;
      decode_start <= '0;
      decode_rate <= '0;
      decode_slot <= '0;
      decode_age <= '0;
      decode_deadline <= '0;
      check_start <= 1'b0;
      check_buffer <= '0;
      check_rate <= '0;
      rot_buffer <= '0;
      rot_column <= '0;
      dec_stage_a <= random_post();
      dec_stage_b <= random_post();
      chk_stage_a <= random_post();
      chk_stage_b <= random_post();
      chk_stage_hard_a <= random_hard();
      chk_stage_hard_b <= random_hard();
      for (int b = 0; b < BUFFERS; b++) buffer_state[b] = FREE;
      for (int s = 0; s < SLOTS; s++) slot_busy[s] = 1'b0;
      readback_active = 1'b0;
      next_frame = 0;
    end else begin
      now <= now + 1;
      cfg_early_stop <= 1'(early_stop_setting);
      traffic_rst <= (reset_start >= 0 && now + 1 >= reset_start &&
                      now + 1 < reset_start + reset_cycles);

      // DECODER READS AND WRITES OF THE ENDING CYCLE
      // A write lands with the data of this cycle and the control of the last.
      if (traffic_rst) begin
        for (int b = 0; b < BUFFERS; b++) buffer_state[b] = FREE;
        for (int s = 0; s < SLOTS; s++) slot_busy[s] = 1'b0;
        readback_active = 1'b0;
      end else if (dec_rd_valid) begin
        if (!in_state(int'(dec_rd_buffer), DECODE))
          fail($sformatf("decoder read of buffer %0d outside DECODE", dec_rd_buffer));
        if (int'(dec_rd_word_a) >= WORDS || int'(dec_rd_word_b) >= WORDS) fail("decoder read word out of range");
        dec_stage_a <= post_mem[dec_rd_buffer][0][dec_rd_word_a];
        dec_stage_b <= post_mem[dec_rd_buffer][1][dec_rd_word_b];
      end else begin
        dec_stage_a <= random_post();
        dec_stage_b <= random_post();
      end
      if (!traffic_rst && land_valid[0] && land_valid[1] && land_buffer[1:0] == land_buffer[3:2])
        fail("both write lanes on one buffer");
      for (int lane = 0; lane < 2; lane++) begin
        if (!traffic_rst && land_valid[lane]) begin
          buffer = int'(land_buffer[2*lane+:2]);
          if (!in_state(buffer, DECODE))
            fail($sformatf("decoder write lane %0d to buffer %0d outside DECODE", lane, buffer));
          for (int i = 0; i < LIFT; i++) begin
            if (land_enable_a[lane] && dec_wr_post_a[POST_W*lane+8*i+:8] == 8'h80)
              fail("posterior -128 written");
            if (land_enable_b[lane] && dec_wr_post_b[POST_W*lane+8*i+:8] == 8'h80)
              fail("posterior -128 written");
          end
          if (land_enable_a[lane]) begin
            if (int'(land_word_a[5*lane+:5]) >= WORDS) fail("write word out of range");
            if (dec_rd_valid && dec_rd_buffer == 2'(buffer) && dec_rd_word_a == land_word_a[5*lane+:5])
              fail($sformatf("bank A word %0d of buffer %0d read and written in one cycle",
                             dec_rd_word_a, buffer));
            post_mem[buffer][0][land_word_a[5*lane+:5]] <= dec_wr_post_a[POST_W*lane+:POST_W];
            $fwrite(result_file, "write %0d %0d 0 %0d %h\n", now, buffer, land_word_a[5*lane+:5],
                    dec_wr_post_a[POST_W*lane+:POST_W]);
          end
          if (land_enable_b[lane]) begin
            if (int'(land_word_b[5*lane+:5]) >= WORDS) fail("write word out of range");
            if (dec_rd_valid && dec_rd_buffer == 2'(buffer) && dec_rd_word_b == land_word_b[5*lane+:5])
              fail($sformatf("bank B word %0d of buffer %0d read and written in one cycle",
                             dec_rd_word_b, buffer));
            post_mem[buffer][1][land_word_b[5*lane+:5]] <= dec_wr_post_b[POST_W*lane+:POST_W];
            $fwrite(result_file, "write %0d %0d 1 %0d %h\n", now, buffer, land_word_b[5*lane+:5],
                    dec_wr_post_b[POST_W*lane+:POST_W]);
          end
        end
      end

      // CHECK ENGINE READS
      if (!traffic_rst && chk_rd_valid) begin
        buffer = -1;
        for (int b = 0; b < BUFFERS; b++) if (in_state(b, CHECK)) buffer = b;
        if (buffer < 0) begin
          fail("check read with no buffer in CHECK");
          buffer = 0;
        end
        if (int'(chk_rd_word_a) >= WORDS || int'(chk_rd_word_b) >= WORDS) fail("check read word out of range");
        chk_stage_a <= post_mem[buffer][0][chk_rd_word_a];
        chk_stage_b <= post_mem[buffer][1][chk_rd_word_b];
        chk_stage_hard_a <= hard_mem[buffer][0][chk_rd_word_a];
        chk_stage_hard_b <= hard_mem[buffer][1][chk_rd_word_b];
      end else begin
        chk_stage_a <= random_post();
        chk_stage_b <= random_post();
        chk_stage_hard_a <= random_hard();
        chk_stage_hard_b <= random_hard();
      end

      // DECODE DONE
      if (!traffic_rst && decode_done) begin
        buffer = int'(decode_done_buffer);
        if (!in_state(buffer, DECODE)) fail($sformatf("decode_done for buffer %0d outside DECODE", buffer));
        else begin
          buffer_state[buffer] = WAIT;
          slot_busy[buffer_slot[buffer]] = 1'b0;
          // The slot is free from here on, so release must not free it again
          buffer_slot[buffer] = -1;
          buffer_done_cycle[buffer] = now;
          buffer_stopped[buffer] = decode_done_stopped;
          if (decode_done_stopped && !buffer_deadline_seen[buffer])
            fail($sformatf("frame %0d stopped without its deadline", buffer_frame[buffer]));
        end
      end

      // CHECK DONE
      if (!traffic_rst && check_done) begin
        buffer = int'(check_done_buffer);
        if (!in_state(buffer, CHECK)) fail($sformatf("check_done for buffer %0d outside CHECK", buffer));
        else begin
          if (now - check_started_cycle[buffer] > CHECK_CYCLES_MAX)
            fail($sformatf("check of frame %0d took %0d cycles", buffer_frame[buffer],
                           now - check_started_cycle[buffer]));
          buffer_state[buffer] = RELEASE;
          $fwrite(result_file,
                  "frame %0d buffer %0d iterations %0d uncorrectable %0d corrected %0d bits %0d stopped %0d deadline %0d done %0d check %0d\n",
                  buffer_frame[buffer], buffer, check_iterations, check_uncorrectable,
                  check_corrected, check_bits, buffer_stopped[buffer],
                  buffer_deadline_seen[buffer], buffer_done_cycle[buffer],
                  now - check_started_cycle[buffer]);
          frames_checked++;
          if (readback_active) fail("readback overlap");
          readback_active = 1'b1;
          readback_buffer = buffer;
          readback_column = -1;
        end
      end

      // ROTATION OF COLUMNS PAST THE CODE
      // Between readbacks the lookup is probed with columns 36..63, which
      // must read as rotation 0.
      if (probe_pending && rot_shift != 8'd0)
        fail($sformatf("rot_shift %0d for column %0d past the code", rot_shift, rot_column));
      probe_pending = 1'b0;

      // READBACK THROUGH THE ROTATION LOOKUP
      if (readback_active) begin
        if (readback_column >= 0) dump_column(readback_buffer, readback_column);
        readback_column++;
        if (readback_column >= 28 + frame_rate[buffer_frame[readback_buffer]]) begin
          readback_active = 1'b0;
        end else begin
          rot_buffer <= 2'(readback_buffer);
          rot_column <= 6'(readback_column);
        end
      end
      if (!readback_active) begin
        rot_buffer <= 2'(now % BUFFERS);
        rot_column <= 6'(36 + (now % 28));
        probe_pending = 1'b1;
      end

      // RELEASE, CHECK SLOT AND DEADLINE OF THE NEW CYCLE
      decode_start <= '0;
      decode_deadline <= '0;
      check_start <= 1'b0;
      for (int b = 0; b < BUFFERS; b++) begin
        if (buffer_state[b] != FREE && now + 1 == buffer_release[b]) begin
          if (!in_state(b, RELEASE)) fail($sformatf("frame %0d not checked at its release", buffer_frame[b]));
          if (readback_active && readback_buffer == b) fail("readback past release");
          buffer_state[b] = FREE;
          if (buffer_slot[b] >= 0 && slot_busy[buffer_slot[b]]) slot_busy[buffer_slot[b]] = 1'b0;
        end
        if (buffer_state[b] != FREE && now + 1 == buffer_release[b] - CHECK_LEAD) begin
          if (!in_state(b, WAIT)) begin
            fail($sformatf("frame %0d still decoding at its check slot", buffer_frame[b]));
            if (in_state(b, DECODE)) slot_busy[buffer_slot[b]] = 1'b0;
          end
          buffer_state[b] = CHECK;
          check_started_cycle[b] = now + 1;
          check_start <= 1'b1;
          check_buffer <= 2'(b);
          check_rate <= 4'(frame_rate[buffer_frame[b]]);
        end
        if (in_state(b, DECODE) && now + 1 == buffer_release[b] - DEADLINE_LEAD) begin
          decode_deadline[b] <= 1'b1;
          buffer_deadline_seen[b] = 1'b1;
        end
      end

      // CLOSES OF THE NEW CYCLE
      while (next_frame < frame_count && frame_close[next_frame] == now + 1) begin
        frame  = next_frame;
        buffer = -1;
        for (int b = BUFFERS - 1; b >= 0; b--) if (buffer_state[b] == FREE) buffer = b;
        if (buffer < 0) $fatal(1, "schedule needs a fifth buffer at frame %0d", frame);
        buffer_state[buffer] = DECODE;
        buffer_frame[buffer] = frame;
        buffer_release[buffer] = frame_release[frame];
        buffer_deadline_seen[buffer] = 1'b0;
        buffer_stopped[buffer] = 1'b0;
        buffer_slot[buffer] = -1;
        for (int s = SLOTS - 1; s >= 0; s--) if (!slot_busy[s]) buffer_slot[buffer] = s;
        if (buffer_slot[buffer] < 0) $fatal(1, "schedule needs a fourth slot at frame %0d", frame);
        slot_busy[buffer_slot[buffer]] = 1'b1;
        load_frame(frame, buffer);
        $fwrite(result_file, "load %0d %0d %0d\n", frame, buffer, now + 1);
        decode_start[buffer] <= 1'b1;
        next_frame++;
      end

      // PER-BUFFER FIELDS
      active_count = 0;
      for (int b = 0; b < BUFFERS; b++) begin
        int rank;
        rank = 0;
        if (in_state(b, DECODE)) active_count++;
        for (int other = 0; other < BUFFERS; other++)
          if (other != b && in_state(other, DECODE) && buffer_release[other] < buffer_release[b])
            rank++;
        decode_active[b] <= in_state(b, DECODE);
        decode_rate[4*b+:4] <= (buffer_state[b] == FREE) ? 4'd0 : 4'(frame_rate[buffer_frame[b]]);
        decode_slot[2*b+:2] <= in_state(b, DECODE) ? 2'(buffer_slot[b]) : 2'd0;
        decode_age[2*b+:2] <= in_state(b, DECODE) ? 2'(rank) : 2'd0;
      end
      if (active_count > max_active) max_active = active_count;

      // END OF RUN
      if (now + 1 >= end_cycle) begin
        for (int b = 0; b < BUFFERS; b++)
          if (buffer_state[b] != FREE)
            fail($sformatf("frame %0d still held at the end", buffer_frame[b]));
        $fwrite(result_file, "summary errors %0d max_active %0d checked %0d cycles %0d\n", errors,
                max_active, frames_checked, now + 1);
        $fclose(result_file);
        $display("bench finished: %0d errors, %0d frames checked", errors, frames_checked);
        $finish;
      end
    end
  end

endmodule
