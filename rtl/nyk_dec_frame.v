// Per-buffer decode state: iterations, early stop, deadline and completion.
`include "nyk_defs.vh"

module nyk_dec_frame (
    input wire clk,
    input wire rst,

    input wire cfg_early_stop,

    // FRAMES
    input wire [`NYK_BUFFERS-1:0] decode_start,
    input wire [`NYK_BUFFERS-1:0] decode_deadline,
    input wire [`NYK_BUFFERS-1:0] issue_finished,

    // ROW QUEUE EVENTS
    input wire [              `NYK_WR_LANES-1:0] alloc_valid,
    input wire [              `NYK_BUF_ID_W-1:0] alloc_buffer,
    input wire [              `NYK_WR_LANES-1:0] row_end_valid,
    input wire [`NYK_WR_LANES*`NYK_BUF_ID_W-1:0] row_end_buffer,
    input wire [              `NYK_WR_LANES-1:0] row_end_first_row,
    input wire [              `NYK_WR_LANES-1:0] row_end_last_of_iteration,
    input wire [              `NYK_WR_LANES-1:0] row_end_squashed,
    input wire [              `NYK_WR_LANES-1:0] row_end_ok,

    // STATE
    output wire [            `NYK_BUFFERS-1:0] may_issue,
    output wire [            `NYK_BUFFERS-1:0] frame_busy,
    output wire [            `NYK_BUFFERS-1:0] frame_lane,
    output wire [            `NYK_BUFFERS-1:0] early_stopped,
    output wire [            `NYK_BUFFERS-1:0] early_stop_enable,
    output wire [`NYK_BUFFERS*`NYK_ITER_W-1:0] iterations,

    // COMPLETION
    output reg                     decode_done,
    output reg [`NYK_BUF_ID_W-1:0] decode_done_buffer,
    output reg                     decode_done_stopped
);

  localparam BUFFERS = `NYK_BUFFERS;
  localparam LANES = `NYK_WR_LANES;
  localparam ID_W = `NYK_BUF_ID_W;
  localparam ITER_W = `NYK_ITER_W;
  localparam COUNT_W = 5;  // rows queued on both lanes

  integer                       b;
  integer                       l;

  reg     [        BUFFERS-1:0] started_reg;
  reg     [        BUFFERS-1:0] deadline_reg;
  reg     [        BUFFERS-1:0] enable_reg;
  reg     [        BUFFERS-1:0] clean_reg;
  reg     [        BUFFERS-1:0] stopped_reg;
  reg     [        BUFFERS-1:0] lane_reg;
  reg     [ BUFFERS*ITER_W-1:0] iterations_reg;
  reg     [BUFFERS*COUNT_W-1:0] outstanding_reg;

  reg     [        BUFFERS-1:0] busy;
  reg     [        BUFFERS-1:0] done_ready;

  always @(*) begin
    for (b = 0; b < BUFFERS; b = b + 1) begin
      busy[b] = outstanding_reg[b*COUNT_W+:COUNT_W] != {COUNT_W{1'b0}};
      done_ready[b] = started_reg[b] && !busy[b] &&
          (issue_finished[b] || stopped_reg[b] || deadline_reg[b]);
    end
  end

  assign may_issue = started_reg & ~deadline_reg & ~decode_deadline & ~stopped_reg;
  assign frame_busy = busy;
  assign frame_lane = lane_reg;
  assign early_stopped = stopped_reg;
  assign early_stop_enable = enable_reg;
  assign iterations = iterations_reg;

  // COMPLETION
  // Frames that finish together leave one a cycle, lowest buffer first.
  reg [ID_W-1:0] done_id;

  always @(*) begin
    done_id = {ID_W{1'b0}};
    for (b = BUFFERS - 1; b >= 0; b = b - 1) begin
      if (done_ready[b]) done_id = b[ID_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      decode_done <= 1'b0;
    end else begin
      decode_done <= |done_ready;
    end
    decode_done_buffer  <= done_id;
    decode_done_stopped <= deadline_reg[done_id];
  end

  // FRAME STATE
  always @(posedge clk) begin : p_state
    reg [COUNT_W-1:0] count;
    reg clean;
    if (rst) begin
      started_reg     <= {BUFFERS{1'b0}};
      deadline_reg    <= {BUFFERS{1'b0}};
      enable_reg      <= {BUFFERS{1'b0}};
      clean_reg       <= {BUFFERS{1'b0}};
      stopped_reg     <= {BUFFERS{1'b0}};
      lane_reg        <= {BUFFERS{1'b0}};
      iterations_reg  <= {(BUFFERS * ITER_W) {1'b0}};
      outstanding_reg <= {(BUFFERS * COUNT_W) {1'b0}};
    end else begin
      for (b = 0; b < BUFFERS; b = b + 1) begin
        count = outstanding_reg[b*COUNT_W+:COUNT_W];
        if ((|alloc_valid) && alloc_buffer == b[ID_W-1:0]) begin
          count = count + 1'b1;
          lane_reg[b] <= alloc_valid[1];
        end
        for (l = 0; l < LANES; l = l + 1) begin
          if (row_end_valid[l] && row_end_buffer[l*ID_W+:ID_W] == b[ID_W-1:0]) begin
            count = count - 1'b1;
            if (!row_end_squashed[l]) begin
              clean = (row_end_first_row[l] || clean_reg[b]) && row_end_ok[l];
              clean_reg[b] <= clean;
              if (row_end_last_of_iteration[l]) begin
                iterations_reg[b*ITER_W+:ITER_W] <= iterations_reg[b*ITER_W+:ITER_W] + 1'b1;
                if (enable_reg[b] && clean) stopped_reg[b] <= 1'b1;
              end
            end
          end
        end
        outstanding_reg[b*COUNT_W+:COUNT_W] <= count;

        if (decode_deadline[b] && started_reg[b]) deadline_reg[b] <= 1'b1;
        if ((|done_ready) && done_id == b[ID_W-1:0]) started_reg[b] <= 1'b0;

        if (decode_start[b]) begin
          started_reg[b] <= 1'b1;
          deadline_reg[b] <= 1'b0;
          enable_reg[b] <= cfg_early_stop;
          clean_reg[b] <= 1'b0;
          stopped_reg[b] <= 1'b0;
          iterations_reg[b*ITER_W+:ITER_W] <= {ITER_W{1'b0}};
        end
      end
    end
  end

endmodule
