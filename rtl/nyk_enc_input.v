// Information input: framing on tlast and the start mark, and writes into the double buffer.
`include "nyk_defs.vh"

module nyk_enc_input #(
    parameter LIFT = `NYK_LIFT
) (
    input  wire                                                 clk,
    input  wire                                                 rst,
    input  wire [                              `NYK_INFO_W-1:0] s_info_tdata,
    input  wire                                                 s_info_tvalid,
    output wire                                                 s_info_tready,
    input  wire                                                 s_info_tlast,
    input  wire                                                 s_info_tuser,
    // Double buffer
    input  wire                                                 slot_free,
    output reg                                                  fill_slot,
    output reg                                                  complete,
    output reg                                                  complete_slot,
    output reg                                                  info_wr_enable,
    output reg  [$clog2(48*LIFT/((LIFT < 64) ? 64 : LIFT))-1:0] info_wr_addr,
    output wire [                ((LIFT < 64) ? 64 : LIFT)-1:0] info_wr_data,
    output reg                                                  ev_framing_error
);

  // GEOMETRY
  localparam WORD_W = (LIFT < 64) ? 64 : LIFT;
  localparam BEATS = 24 * LIFT / `NYK_INFO_W;
  localparam BEATS_PER_WORD = WORD_W / `NYK_INFO_W;
  localparam WORD_BEAT_W = $clog2(BEATS_PER_WORD);
  localparam INFO_WORDS = 24 * LIFT / WORD_W;
  localparam INFO_ADDR_W = $clog2(2 * INFO_WORDS);
  localparam BEAT_W = INFO_ADDR_W + WORD_BEAT_W;
  localparam integer LAST_BEAT_INT = BEATS - 1;
  localparam [BEAT_W-1:0] LAST_BEAT = LAST_BEAT_INT[BEAT_W-1:0];

  reg  [     BEAT_W-1:0] beat_reg;
  reg                    discard_reg;  // dropping beats up to the next tlast
  reg  [     WORD_W-1:0] word_reg;

  wire                   accept = s_info_tvalid && s_info_tready;
  wire                   keep = !discard_reg || s_info_tuser;
  wire                   frame_cut = s_info_tuser && !discard_reg && (beat_reg != {BEAT_W{1'b0}});
  wire [     BEAT_W-1:0] beat_index = s_info_tuser ? {BEAT_W{1'b0}} : beat_reg;
  wire                   last_beat = !s_info_tuser && (beat_reg == LAST_BEAT);
  wire                   word_end;
  wire [INFO_ADDR_W-1:0] word_index = beat_index[BEAT_W-1:WORD_BEAT_W];
  wire [INFO_ADDR_W-1:0] slot_base = fill_slot ? INFO_WORDS[INFO_ADDR_W-1:0] : {INFO_ADDR_W{1'b0}};

  assign s_info_tready = !rst && slot_free;

  // FRAMING
  // A start-marked beat is beat 0 of a new frame and also ends a discard. The
  // frame it cuts counts one framing error, unless the beat already counts one
  // for an early tlast.
  always @(posedge clk) begin
    if (rst) begin
      beat_reg         <= {BEAT_W{1'b0}};
      discard_reg      <= 1'b0;
      fill_slot        <= 1'b0;
      complete         <= 1'b0;
      complete_slot    <= 1'b0;
      ev_framing_error <= 1'b0;
    end else begin
      complete         <= 1'b0;
      ev_framing_error <= 1'b0;
      if (accept) begin
        if (!keep) begin
          if (s_info_tlast) discard_reg <= 1'b0;
        end else if (last_beat) begin
          beat_reg <= {BEAT_W{1'b0}};
          if (s_info_tlast) begin
            complete      <= 1'b1;
            complete_slot <= fill_slot;
            fill_slot     <= !fill_slot;
          end else begin
            discard_reg      <= 1'b1;
            ev_framing_error <= 1'b1;
          end
        end else if (s_info_tlast) begin
          beat_reg         <= {BEAT_W{1'b0}};
          discard_reg      <= 1'b0;
          ev_framing_error <= 1'b1;
        end else begin
          beat_reg         <= s_info_tuser ? {{(BEAT_W - 1) {1'b0}}, 1'b1} : beat_reg + 1'b1;
          discard_reg      <= 1'b0;
          ev_framing_error <= frame_cut;
        end
      end
    end
  end

  // WORD ASSEMBLY
  // The beat that completes a word lands in the top of word_reg and the word is
  // written from word_reg one cycle later.
  generate
    if (BEATS_PER_WORD > 1) begin : g_assemble
      assign word_end = &beat_index[WORD_BEAT_W-1:0];
      always @(posedge clk) begin
        if (accept && keep) word_reg <= {s_info_tdata, word_reg[WORD_W-1:`NYK_INFO_W]};
      end
    end else begin : g_direct
      assign word_end = 1'b1;
      always @(posedge clk) begin
        if (accept && keep) word_reg <= s_info_tdata;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      info_wr_enable <= 1'b0;
      info_wr_addr   <= {INFO_ADDR_W{1'b0}};
    end else begin
      info_wr_enable <= accept && keep && word_end;
      info_wr_addr   <= slot_base + word_index;
    end
  end

  assign info_wr_data = word_reg;

endmodule
