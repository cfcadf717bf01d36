// Repeat filter that turns accepted REQUEST fields into the peer's request.
`include "nyk_defs.vh"

module nyk_sync_request (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   first_valid,
    input  wire [`NYK_RATE_W-1:0] first_request,
    input  wire                   second_valid,    // a second word accepted in the same cycle
    input  wire [`NYK_RATE_W-1:0] second_request,
    output wire [`NYK_RATE_W-1:0] peer_request
);

  localparam RATE_W = `NYK_RATE_W;
  localparam REPEAT_W = 2;
  localparam [REPEAT_W-1:0] REPEATS = `NYK_REQUEST_REPEATS;
  localparam [REPEAT_W-1:0] ONE = 1;

  reg [RATE_W-1:0] value_reg;
  reg [REPEAT_W-1:0] repeats_reg;
  reg [RATE_W-1:0] peer_request_reg;
  reg [RATE_W-1:0] value_next;
  reg [REPEAT_W-1:0] repeats_next;
  reg [RATE_W-1:0] peer_request_next;

  task hear_request;
    input [RATE_W-1:0] request;
    begin
      if (request == value_next) begin
        if (repeats_next != REPEATS) repeats_next = repeats_next + ONE;
      end else begin
        value_next   = request;
        repeats_next = ONE;
      end
      if (repeats_next == REPEATS) peer_request_next = value_next;
    end
  endtask

  always @(*) begin
    value_next = value_reg;
    repeats_next = repeats_reg;
    peer_request_next = peer_request_reg;
    if (first_valid) hear_request(first_request);
    if (second_valid) hear_request(second_request);
  end

  always @(posedge clk) begin
    if (rst) begin
      value_reg <= `NYK_RATE_RESET;
      repeats_reg <= {REPEAT_W{1'b0}};
      peer_request_reg <= `NYK_RATE_RESET;
    end else begin
      value_reg <= value_next;
      repeats_reg <= repeats_next;
      peer_request_reg <= peer_request_next;
    end
  end

  assign peer_request = peer_request_reg;

endmodule
