// Transmit encoder and framer.
`include "nyk_defs.vh"

module nyk_enc #(
    parameter LIFT = `NYK_LIFT
) (
    input  wire                   clk,
    input  wire                   rst,
    // Information input
    input  wire [`NYK_INFO_W-1:0] s_info_tdata,
    input  wire                   s_info_tvalid,
    output wire                   s_info_tready,
    input  wire                   s_info_tlast,
    input  wire                   s_info_tuser,
    // Line output
    output wire [`NYK_LINE_W-1:0] m_code_data,
    output wire                   m_code_valid,
    // Rate policy
    input  wire                   cfg_forced,
    input  wire [`NYK_RATE_W-1:0] cfg_forced_rate,
    input  wire [`NYK_RATE_W-1:0] peer_request,
    input  wire [`NYK_RATE_W-1:0] our_request,
    input  wire                   cfg_shaped,
    // Status and events
    output wire [`NYK_RATE_W-1:0] tx_rate,
    output wire [`NYK_RATE_W-1:0] tx_next,
    output wire                   tx_pending,
    output wire                   ev_frame_sent,
    output wire                   ev_fill_sent,
    output wire                   ev_framing_error
);

  // STORE GEOMETRY
  localparam WORD_W = (LIFT < 64) ? 64 : LIFT;
  localparam INFO_WORDS = 24 * LIFT / WORD_W;
  localparam INFO_DEPTH = 2 * INFO_WORDS;
  localparam INFO_ADDR_W = $clog2(INFO_DEPTH);
  localparam PARITY_DEPTH = 2 * (`NYK_BASE_COLS - `NYK_INFO_COLS);
  localparam PARITY_ADDR_W = 5;

  // SLOT STATES
  localparam SLOT_W = 3;
  localparam [SLOT_W-1:0] SLOT_FREE = 3'd0;  // empty or being filled
  localparam [SLOT_W-1:0] SLOT_FILLED = 3'd1;  // complete, waiting for the parity engine
  localparam [SLOT_W-1:0] SLOT_ENCODING = 3'd2;
  localparam [SLOT_W-1:0] SLOT_READY = 3'd3;
  localparam [SLOT_W-1:0] SLOT_SENDING = 3'd4;

  reg [SLOT_W-1:0] slot_state_reg[0:1];
  reg encode_slot_reg;

  // UNIT WIRING
  wire fill_slot;
  wire complete;
  wire complete_slot;
  wire input_wr_enable;
  wire [INFO_ADDR_W-1:0] input_wr_addr;
  wire [WORD_W-1:0] input_wr_data;

  wire engine_idle;
  wire engine_encoded;
  wire engine_encoded_slot;
  wire engine_info_rd_enable;
  wire [INFO_ADDR_W-1:0] engine_info_rd_addr;
  wire engine_parity_rd_enable;
  wire [PARITY_ADDR_W-1:0] engine_parity_rd_addr;
  wire parity_wr_enable;
  wire [PARITY_ADDR_W-1:0] parity_wr_addr;
  wire [LIFT-1:0] parity_wr_data;

  wire send_slot;
  wire take;
  wire take_slot;
  wire release_valid;
  wire release_slot;
  wire line_info_rd_enable;
  wire [INFO_ADDR_W-1:0] line_info_rd_addr;
  wire line_parity_rd_enable;
  wire [PARITY_ADDR_W-1:0] line_parity_rd_addr;

  wire [WORD_W-1:0] info_rd_data;
  wire [LIFT-1:0] parity_rd_data;

  wire engine_start = engine_idle && (slot_state_reg[encode_slot_reg] == SLOT_FILLED);

  // SLOT BOOKKEEPING
  integer slot;
  always @(posedge clk) begin
    if (rst) begin
      slot_state_reg[0] <= SLOT_FREE;
      slot_state_reg[1] <= SLOT_FREE;
      encode_slot_reg   <= 1'b0;
    end else begin
      if (engine_start) encode_slot_reg <= !encode_slot_reg;
      for (slot = 0; slot < 2; slot = slot + 1) begin
        if (complete && complete_slot == slot[0]) slot_state_reg[slot] <= SLOT_FILLED;
        if (engine_start && encode_slot_reg == slot[0]) slot_state_reg[slot] <= SLOT_ENCODING;
        if (engine_encoded && engine_encoded_slot == slot[0]) slot_state_reg[slot] <= SLOT_READY;
        if (take && take_slot == slot[0]) slot_state_reg[slot] <= SLOT_SENDING;
        if (release_valid && release_slot == slot[0]) slot_state_reg[slot] <= SLOT_FREE;
      end
    end
  end

  // INPUT
  nyk_enc_input #(
      .LIFT(LIFT)
  ) info_input (
      .clk             (clk),
      .rst             (rst),
      .s_info_tdata    (s_info_tdata),
      .s_info_tvalid   (s_info_tvalid),
      .s_info_tready   (s_info_tready),
      .s_info_tlast    (s_info_tlast),
      .s_info_tuser    (s_info_tuser),
      .slot_free       (slot_state_reg[fill_slot] == SLOT_FREE),
      .fill_slot       (fill_slot),
      .complete        (complete),
      .complete_slot   (complete_slot),
      .info_wr_enable  (input_wr_enable),
      .info_wr_addr    (input_wr_addr),
      .info_wr_data    (input_wr_data),
      .ev_framing_error(ev_framing_error)
  );

  // PARITY ENGINE
  nyk_enc_parity #(
      .LIFT(LIFT)
  ) parity_engine (
      .clk             (clk),
      .rst             (rst),
      .start           (engine_start),
      .start_slot      (encode_slot_reg),
      .idle            (engine_idle),
      .encoded         (engine_encoded),
      .encoded_slot    (engine_encoded_slot),
      .info_rd_grant   (!line_info_rd_enable),
      .info_rd_enable  (engine_info_rd_enable),
      .info_rd_addr    (engine_info_rd_addr),
      .info_rd_data    (info_rd_data),
      .parity_rd_grant (!line_parity_rd_enable),
      .parity_rd_enable(engine_parity_rd_enable),
      .parity_rd_addr  (engine_parity_rd_addr),
      .parity_rd_data  (parity_rd_data),
      .parity_wr_enable(parity_wr_enable),
      .parity_wr_addr  (parity_wr_addr),
      .parity_wr_data  (parity_wr_data)
  );

  // LINE
  nyk_enc_line #(
      .LIFT(LIFT)
  ) line (
      .clk             (clk),
      .rst             (rst),
      .cfg_forced      (cfg_forced),
      .cfg_forced_rate (cfg_forced_rate),
      .peer_request    (peer_request),
      .our_request     (our_request),
      .cfg_shaped      (cfg_shaped),
      .send_ready      (slot_state_reg[send_slot] == SLOT_READY),
      .send_slot       (send_slot),
      .take            (take),
      .take_slot       (take_slot),
      .release_valid   (release_valid),
      .release_slot    (release_slot),
      .info_rd_enable  (line_info_rd_enable),
      .info_rd_addr    (line_info_rd_addr),
      .info_rd_data    (info_rd_data),
      .parity_rd_enable(line_parity_rd_enable),
      .parity_rd_addr  (line_parity_rd_addr),
      .parity_rd_data  (parity_rd_data),
      .m_code_data     (m_code_data),
      .m_code_valid    (m_code_valid),
      .tx_rate         (tx_rate),
      .tx_next         (tx_next),
      .tx_pending      (tx_pending),
      .ev_frame_sent   (ev_frame_sent),
      .ev_fill_sent    (ev_fill_sent)
  );

  // STORES
  // The line has fixed read slots and always wins, and the engine waits.
  nyk_ram_1r1w #(
      .WIDTH (WORD_W),
      .DEPTH (INFO_DEPTH),
      .ADDR_W(INFO_ADDR_W)
  ) info_store (
      .clk      (clk),
      .rd_enable(line_info_rd_enable || engine_info_rd_enable),
      .rd_addr  (line_info_rd_enable ? line_info_rd_addr : engine_info_rd_addr),
      .rd_data  (info_rd_data),
      .wr_enable(input_wr_enable),
      .wr_addr  (input_wr_addr),
      .wr_data  (input_wr_data)
  );

  nyk_ram_1r1w #(
      .WIDTH (LIFT),
      .DEPTH (PARITY_DEPTH),
      .ADDR_W(PARITY_ADDR_W)
  ) parity_store (
      .clk      (clk),
      .rd_enable(line_parity_rd_enable || engine_parity_rd_enable),
      .rd_addr  (line_parity_rd_enable ? line_parity_rd_addr : engine_parity_rd_addr),
      .rd_data  (parity_rd_data),
      .wr_enable(parity_wr_enable),
      .wr_addr  (parity_wr_addr),
      .wr_data  (parity_wr_data)
  );

endmodule
