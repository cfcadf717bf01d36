// Original and mutated frame buffers side by side, from reset, on the same inputs.
`include "nyk_defs.vh"

module nyk_buf_miter #(
    parameter LIFT = 32
) (
    input wire                             clk,
    input wire                             rst,
    input wire                             fill_start,
    input wire                             col_valid,
    input wire [        `NYK_BUF_ID_W-1:0] col_buffer,
    input wire [           `NYK_COL_W-1:0] col_index,
    input wire [      `NYK_LLR_W*LIFT-1:0] col_llr,
    input wire [                 LIFT-1:0] col_hard,
    input wire                             close_valid,
    input wire [        `NYK_BUF_ID_W-1:0] close_buffer,
    input wire [          `NYK_RATE_W-1:0] close_rate,
    input wire                             close_fill,
    input wire [          `NYK_TIME_W-1:0] close_stamp,
    input wire                             abort_valid,
    input wire [        `NYK_BUF_ID_W-1:0] abort_buffer,
    input wire                             decode_done,
    input wire [        `NYK_BUF_ID_W-1:0] decode_done_buffer,
    input wire                             decode_done_stopped,
    input wire                             dec_rd_valid,
    input wire [        `NYK_BUF_ID_W-1:0] dec_rd_buffer,
    input wire [          `NYK_WORD_W-1:0] dec_rd_word_a,
    input wire [          `NYK_WORD_W-1:0] dec_rd_word_b,
    input wire [                      1:0] dec_wr_valid,
    input wire [      2*`NYK_BUF_ID_W-1:0] dec_wr_buffer,
    input wire [                      1:0] dec_wr_enable_a,
    input wire [                      1:0] dec_wr_enable_b,
    input wire [        2*`NYK_WORD_W-1:0] dec_wr_word_a,
    input wire [        2*`NYK_WORD_W-1:0] dec_wr_word_b,
    input wire [2*`NYK_POST_W*LIFT-1:0]    dec_wr_post_a,
    input wire [2*`NYK_POST_W*LIFT-1:0]    dec_wr_post_b,
    input wire                             chk_rd_valid,
    input wire [          `NYK_WORD_W-1:0] chk_rd_word_a,
    input wire [          `NYK_WORD_W-1:0] chk_rd_word_b,
    input wire                             check_done,
    input wire [        `NYK_BUF_ID_W-1:0] check_done_buffer,
    input wire                             out_rd_valid,
    input wire [           `NYK_COL_W-1:0] out_rd_column
);

  localparam BUFFERS = `NYK_BUFFERS;
  localparam ID_W = `NYK_BUF_ID_W;
  localparam RATE_W = `NYK_RATE_W;
  localparam SLOT_W = `NYK_SLOT_W;
  localparam TIME_W = `NYK_TIME_W;
  localparam POST_W = `NYK_POST_W * LIFT;

  // OUTPUTS OF BOTH COPIES
  `define NYK_BUF_OUTPUTS(side) \
  wire [TIME_W-1:0] side``_time_now; \
  wire side``_fill_grant; \
  wire [ID_W-1:0] side``_fill_buffer; \
  wire [BUFFERS-1:0] side``_decode_active; \
  wire [BUFFERS-1:0] side``_decode_start; \
  wire [BUFFERS*RATE_W-1:0] side``_decode_rate; \
  wire [BUFFERS*SLOT_W-1:0] side``_decode_slot; \
  wire [BUFFERS*SLOT_W-1:0] side``_decode_age; \
  wire [BUFFERS-1:0] side``_decode_deadline; \
  wire [POST_W-1:0] side``_dec_rd_post_a; \
  wire [POST_W-1:0] side``_dec_rd_post_b; \
  wire side``_check_start; \
  wire [ID_W-1:0] side``_check_buffer; \
  wire [RATE_W-1:0] side``_check_rate; \
  wire [POST_W-1:0] side``_chk_rd_post_a; \
  wire [POST_W-1:0] side``_chk_rd_post_b; \
  wire [LIFT-1:0] side``_chk_rd_hard_a; \
  wire [LIFT-1:0] side``_chk_rd_hard_b; \
  wire side``_release_start; \
  wire [ID_W-1:0] side``_release_buffer; \
  wire [RATE_W-1:0] side``_release_rate; \
  wire side``_release_fill; \
  wire [POST_W-1:0] side``_out_rd_post; \
  wire side``_ev_frame_received; \
  wire side``_ev_fill_received; \
  wire side``_ev_frame_dropped; \
  wire side``_ev_frame_stopped;

  `NYK_BUF_OUTPUTS(gold)
  `NYK_BUF_OUTPUTS(gate)

  `define NYK_BUF_PORTS(side) \
      .clk(clk), .rst(rst), .time_now(side``_time_now), \
      .fill_start(fill_start), .fill_grant(side``_fill_grant), .fill_buffer(side``_fill_buffer), \
      .col_valid(col_valid), .col_buffer(col_buffer), .col_index(col_index), .col_llr(col_llr), \
      .col_hard(col_hard), \
      .close_valid(close_valid), .close_buffer(close_buffer), .close_rate(close_rate), \
      .close_fill(close_fill), .close_stamp(close_stamp), \
      .abort_valid(abort_valid), .abort_buffer(abort_buffer), \
      .decode_active(side``_decode_active), .decode_start(side``_decode_start), \
      .decode_rate(side``_decode_rate), .decode_slot(side``_decode_slot), \
      .decode_age(side``_decode_age), .decode_deadline(side``_decode_deadline), \
      .decode_done(decode_done), .decode_done_buffer(decode_done_buffer), \
      .decode_done_stopped(decode_done_stopped), \
      .dec_rd_valid(dec_rd_valid), .dec_rd_buffer(dec_rd_buffer), \
      .dec_rd_word_a(dec_rd_word_a), .dec_rd_word_b(dec_rd_word_b), \
      .dec_rd_post_a(side``_dec_rd_post_a), .dec_rd_post_b(side``_dec_rd_post_b), \
      .dec_wr_valid(dec_wr_valid), .dec_wr_buffer(dec_wr_buffer), \
      .dec_wr_enable_a(dec_wr_enable_a), .dec_wr_enable_b(dec_wr_enable_b), \
      .dec_wr_word_a(dec_wr_word_a), .dec_wr_word_b(dec_wr_word_b), \
      .dec_wr_post_a(dec_wr_post_a), .dec_wr_post_b(dec_wr_post_b), \
      .check_start(side``_check_start), .check_buffer(side``_check_buffer), \
      .check_rate(side``_check_rate), .chk_rd_valid(chk_rd_valid), \
      .chk_rd_word_a(chk_rd_word_a), .chk_rd_word_b(chk_rd_word_b), \
      .chk_rd_post_a(side``_chk_rd_post_a), .chk_rd_post_b(side``_chk_rd_post_b), \
      .chk_rd_hard_a(side``_chk_rd_hard_a), .chk_rd_hard_b(side``_chk_rd_hard_b), \
      .check_done(check_done), .check_done_buffer(check_done_buffer), \
      .release_start(side``_release_start), .release_buffer(side``_release_buffer), \
      .release_rate(side``_release_rate), .release_fill(side``_release_fill), \
      .out_rd_valid(out_rd_valid), .out_rd_column(out_rd_column), \
      .out_rd_post(side``_out_rd_post), \
      .ev_frame_received(side``_ev_frame_received), .ev_fill_received(side``_ev_fill_received), \
      .ev_frame_dropped(side``_ev_frame_dropped), .ev_frame_stopped(side``_ev_frame_stopped)

  nyk_buf #(
      .LIFT(LIFT)
  ) gold (
      `NYK_BUF_PORTS(gold)
  );
  nyk_buf_mutant #(
      .LIFT(LIFT)
  ) gate (
      `NYK_BUF_PORTS(gate)
  );

  // RESET FIRST
  reg reset_seen = 1'b0;
  reg checked_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
    if (rst) checked_seen <= 1'b0;
    else if (gold_check_start) checked_seen <= 1'b1;
  end
  always @(*) if (!reset_seen) assume (rst);

`ifdef PORT_DIFFERENCE
  always @(*) begin
    if (reset_seen && !rst) begin
`ifdef MUTANT_M29
      cover (gold_fill_buffer != gate_fill_buffer);
`else
      cover (gold_check_buffer != gate_check_buffer);
`endif
    end
  end
`else
  // CONTROL STATE
  // The frame stores read free data in both copies, so their outputs are not
  // compared. Equal write and read requests into the stores stand for them.
  always @(*) begin
    if (reset_seen) begin
      assert (gold.time_now_reg == gate.time_now_reg);
      assert (gold.deadline_probe_reg == gate.deadline_probe_reg);
      assert (gold.check_probe_reg == gate.check_probe_reg);
      assert (gold.release_probe_reg == gate.release_probe_reg);
      assert (gold.state_reg == gate.state_reg);
      assert (gold.rate_reg == gate.rate_reg);
      assert (gold.fill_reg == gate.fill_reg);
      assert (gold.release_time_reg == gate.release_time_reg);
      assert (gold.slot_reg == gate.slot_reg);
      assert (gold.age_reg == gate.age_reg);
      assert (gold.slot_busy_reg == gate.slot_busy_reg);
      assert (gold.kept_release_reg == gate.kept_release_reg);
      assert (gold.kept_buffer_reg == gate.kept_buffer_reg);
      assert (gold.close_drop_last_reg == gate.close_drop_last_reg);
      assert (gold.u_read.dec_select_reg == gate.u_read.dec_select_reg);
      assert (gold.u_read.chk_select_reg == gate.u_read.chk_select_reg);
      assert (gold.u_read.out_select_a_reg == gate.u_read.out_select_a_reg);
      assert (gold.u_read.out_select_b_reg == gate.u_read.out_select_b_reg);

      // STORE REQUESTS
      assert (gold.sync_write == gate.sync_write);
      assert (gold.lane_write_a == gate.lane_write_a);
      assert (gold.lane_write_b == gate.lane_write_b);
      assert (gold.dec_read == gate.dec_read);
      assert (gold.chk_read == gate.chk_read);
      assert (gold.out_read == gate.out_read);

      // CONTROL OUTPUTS
      assert (gold_time_now == gate_time_now);
      assert (gold_fill_grant == gate_fill_grant);
      assert (gold_decode_active == gate_decode_active);
      assert (gold_decode_start == gate_decode_start);
      assert (gold_decode_rate == gate_decode_rate);
      assert (gold_decode_slot == gate_decode_slot);
      assert (gold_decode_age == gate_decode_age);
      assert (gold_decode_deadline == gate_decode_deadline);
      assert (gold_check_start == gate_check_start);
      assert (gold_check_rate == gate_check_rate);
      assert (gold_release_start == gate_release_start);
      assert (gold_release_buffer == gate_release_buffer);
      assert (gold_release_rate == gate_release_rate);
      assert (gold_release_fill == gate_release_fill);
      assert (gold_ev_frame_received == gate_ev_frame_received);
      assert (gold_ev_fill_received == gate_ev_fill_received);
      assert (gold_ev_frame_dropped == gate_ev_frame_dropped);
      assert (gold_ev_frame_stopped == gate_ev_frame_stopped);

`ifdef MUTANT_M29
      // FILL BUFFER WITH ITS GRANT
      assert (gold_check_buffer == gate_check_buffer);
      if (gold_fill_grant) assert (gold_fill_buffer == gate_fill_buffer);
`else
      // CHECK BUFFER FROM THE FIRST CHECK ON
      assert (gold_fill_buffer == gate_fill_buffer);
      if (gold_check_start || checked_seen) assert (gold_check_buffer == gate_check_buffer);
      if (!rst && !gold_check_start && !checked_seen) begin
        assert (gold_check_buffer == {ID_W{1'b0}});
        assert (gate_check_buffer == {ID_W{1'b1}});
      end
`endif
    end
  end
`endif

endmodule
