// Frame start command of the receiver, held back behind the abort of a losing copy.
`include "nyk_defs.vh"

module nyk_sync_start #(
    parameter SEQ_W = 12
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             command_valid,
    input  wire             command_late,    // a copy is dropped in the same cycle
    input  wire             command_lane,
    input  wire [SEQ_W-1:0] command_seq,
    input  wire             command_fill,
    input  wire             command_abort,
    output wire             start_valid,
    output wire             start_lane,
    output wire [SEQ_W-1:0] start_seq,        // first realigned beat of the frame
    output wire             start_fill,
    output wire             start_abort
);

  // A frame that begins where a tentative copy loses waits until the abort of
  // that copy has reached the buffer unit, so the freed buffer can take it.
  // The fifth stage covers an abort held a cycle behind a pending column.
  localparam LATE_STAGES = 5;
  localparam START_W = 1 + SEQ_W + 1 + 1;

  wire [START_W-1:0] command_word = {command_lane, command_seq, command_fill, command_abort};
  wire command_now = command_valid && !command_late;
  reg start_now_reg;
  reg [START_W-1:0] start_word_reg;
  reg [LATE_STAGES-1:0] late_valid_reg;

  always @(posedge clk) begin
    start_word_reg <= command_word;
  end

  always @(posedge clk) begin
    if (rst) begin
      start_now_reg  <= 1'b0;
      late_valid_reg <= {LATE_STAGES{1'b0}};
    end else begin
      start_now_reg  <= command_now;
      late_valid_reg <= {late_valid_reg[LATE_STAGES-2:0], command_valid && command_late};
    end
  end

  // LATE COMMAND RING
  // Every command is written in place, and the one at the write pointer is
  // the command of five cycles before.
  reg [LATE_STAGES-1:0] late_pointer_reg;  // one-hot
  reg [START_W-1:0] late_word_reg[0:LATE_STAGES-1];
  reg [START_W-1:0] late_word;
  integer slot;

  always @(*) begin
    late_word = {START_W{1'b0}};
    for (slot = 0; slot < LATE_STAGES; slot = slot + 1) begin
      late_word = late_word | ({START_W{late_pointer_reg[slot]}} & late_word_reg[slot]);
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < LATE_STAGES; slot = slot + 1) begin
      if (late_pointer_reg[slot]) late_word_reg[slot] <= command_word;
    end
  end

  always @(posedge clk) begin
    if (rst) late_pointer_reg <= {{(LATE_STAGES - 1) {1'b0}}, 1'b1};
    else late_pointer_reg <= {late_pointer_reg[LATE_STAGES-2:0], late_pointer_reg[LATE_STAGES-1]};
  end

  wire late_out = late_valid_reg[LATE_STAGES-1];

  assign start_valid = start_now_reg || late_out;
  assign {start_lane, start_seq, start_fill, start_abort} = late_out ? late_word : start_word_reg;

endmodule
