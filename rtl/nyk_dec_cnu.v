// One check-node lane: old message, Q, and the running minima of a row.
`include "nyk_defs.vh"

module nyk_dec_cnu #(
    parameter MSG_W   = 2 * `NYK_MAG_W + `NYK_EDGE_W + 2 * `NYK_MAX_PAIRS,
    parameter WBMSG_W = 2 * `NYK_MAG_W + `NYK_EDGE_W + 1,
    parameter QWORD_W = 2 * (`NYK_POST_W + 1)
) (
    input wire clk,

    // STAGE 3
    input wire [`NYK_PAIR_W-1:0] stage3_pair,
    input wire                   stage3_message_valid,
    input wire [      MSG_W-1:0] stage3_message,
    input wire [`NYK_POST_W-1:0] stage3_post_a,
    input wire [`NYK_POST_W-1:0] stage3_post_b,

    // STAGE 4
    input wire stage4_used_a,
    input wire stage4_used_b,

    // STAGE 5
    input  wire                   stage5_merge,
    input  wire                   stage5_first,
    input  wire [`NYK_PAIR_W-1:0] stage5_pair,
    output wire [    QWORD_W-1:0] stage5_q_word,

    // ROW RESULT
    output wire [WBMSG_W-1:0] merge_wb_message,   // result of the pair merging now
    output wire [WBMSG_W-1:0] result_wb_message,
    output wire [  MSG_W-1:0] result_message
);

  localparam POST_W = `NYK_POST_W;
  localparam MAG_W = `NYK_MAG_W;
  localparam EDGE_W = `NYK_EDGE_W;
  localparam SIGNS_W = 2 * `NYK_MAX_PAIRS;
  localparam [MAG_W-1:0] MAG_MAX = {MAG_W{1'b1}};
  localparam [POST_W-1:0] POST_MAX = `NYK_POST_MAX;
  localparam [POST_W-1:0] POST_MIN = ~POST_MAX + 1'b1;
  localparam [MAG_W+1:0] SCALE_ROUND = 2;

  // Clamp a 9-bit sum to -127..127.
  function [POST_W-1:0] saturate;
    input [POST_W:0] value;
    begin
      if (!value[POST_W] && value[POST_W-1]) saturate = POST_MAX;
      else if (value[POST_W] && (!value[POST_W-1] || value[POST_W-1:0] == {1'b1, {(POST_W - 1) {1'b0}}}))
        saturate = POST_MIN;
      else saturate = value[POST_W-1:0];
    end
  endfunction

  // min(|q|, 31)
  function [MAG_W-1:0] magnitude;
    input [POST_W-1:0] q;
    reg [POST_W-1:0] absolute;
    begin
      absolute = q[POST_W-1] ? ~q + 1'b1 : q;
      magnitude = (absolute > {{(POST_W - MAG_W) {1'b0}}, MAG_MAX}) ? MAG_MAX : absolute[MAG_W-1:0];
    end
  endfunction

  // (3m + 2) >> 2. The two low bits of the sum are dropped by the shift.
  function [MAG_W-1:0] scale;
    input [MAG_W-1:0] m;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [MAG_W+1:0] sum;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      sum   = {1'b0, m, 1'b0} + {2'b00, m} + SCALE_ROUND;
      scale = sum[MAG_W+1:2];
    end
  endfunction

  // STAGE 3: OLD MESSAGE
  // Message fields, low to high: min1, min2, idx, then one sign a edge.
  wire [  MAG_W-1:0] message_min1 = stage3_message[0+:MAG_W];
  wire [  MAG_W-1:0] message_min2 = stage3_message[MAG_W+:MAG_W];
  wire [ EDGE_W-1:0] message_index = stage3_message[2*MAG_W+:EDGE_W];
  wire [SIGNS_W-1:0] message_signs = stage3_message[2*MAG_W+EDGE_W+:SIGNS_W];
  wire [ EDGE_W-1:0] edge_a3 = {stage3_pair, 1'b0};
  wire [ EDGE_W-1:0] edge_b3 = {stage3_pair, 1'b1};
  reg  [        1:0] pair_signs;

  always @(*) begin : p_pair_signs
    integer i;
    pair_signs = 2'b00;
    for (i = 0; i < `NYK_MAX_PAIRS; i = i + 1) begin
      if (stage3_pair == i[`NYK_PAIR_W-1:0]) pair_signs = message_signs[2*i+:2];
    end
  end

  reg [POST_W-1:0] post_a_reg;
  reg [POST_W-1:0] post_b_reg;
  reg              old_sign_a_reg;
  reg              old_sign_b_reg;
  reg [ MAG_W-1:0] old_mag_a_reg;
  reg [ MAG_W-1:0] old_mag_b_reg;

  always @(posedge clk) begin
    post_a_reg <= stage3_post_a;
    post_b_reg <= stage3_post_b;
    old_sign_a_reg <= stage3_message_valid & pair_signs[0];
    old_sign_b_reg <= stage3_message_valid & pair_signs[1];
    old_mag_a_reg <= !stage3_message_valid ? {MAG_W{1'b0}} :
        (message_index == edge_a3) ? message_min2 : message_min1;
    old_mag_b_reg <= !stage3_message_valid ? {MAG_W{1'b0}} :
        (message_index == edge_b3) ? message_min2 : message_min1;
  end

  // STAGE 4: Q = sat(P - R_old)
  wire [POST_W:0] post_a_wide = {post_a_reg[POST_W-1], post_a_reg};
  wire [POST_W:0] post_b_wide = {post_b_reg[POST_W-1], post_b_reg};
  wire [POST_W:0] old_a_wide = {{(POST_W + 1 - MAG_W) {1'b0}}, old_mag_a_reg};
  wire [POST_W:0] old_b_wide = {{(POST_W + 1 - MAG_W) {1'b0}}, old_mag_b_reg};
  wire [POST_W-1:0] q_a4 = saturate(
      old_sign_a_reg ? post_a_wide + old_a_wide : post_a_wide - old_a_wide
  );
  wire [POST_W-1:0] q_b4 = saturate(
      old_sign_b_reg ? post_b_wide + old_b_wide : post_b_wide - old_b_wide
  );

  reg [POST_W-1:0] q_a_reg;
  reg [POST_W-1:0] q_b_reg;
  reg hard_a_reg;
  reg hard_b_reg;
  reg [MAG_W-1:0] mag_a_reg;
  reg [MAG_W-1:0] mag_b_reg;
  reg sign_a_reg;
  reg sign_b_reg;

  // An idle slot enters the minimum search as magnitude 31 with a positive
  // sign. It can then only win a tie in which every edge carries 31, where the
  // new magnitudes do not depend on idx.
  always @(posedge clk) begin
    q_a_reg <= q_a4;
    q_b_reg <= q_b4;
    hard_a_reg <= post_a_reg[POST_W-1] | (post_a_reg == {POST_W{1'b0}});
    hard_b_reg <= post_b_reg[POST_W-1] | (post_b_reg == {POST_W{1'b0}});
    mag_a_reg <= stage4_used_a ? magnitude(q_a4) : MAG_MAX;
    mag_b_reg <= stage4_used_b ? magnitude(q_b4) : MAG_MAX;
    sign_a_reg <= stage4_used_a & q_a4[POST_W-1];
    sign_b_reg <= stage4_used_b & q_b4[POST_W-1];
  end

  assign stage5_q_word = {hard_b_reg, q_b_reg, hard_a_reg, q_a_reg};

  // STAGE 5: MERGE
  // The scaled minima are kept beside the raw ones, so the row result leaves
  // registers and the write-back can use it in the cycle after the last merge.
  wire               b_smaller = mag_b_reg < mag_a_reg;
  wire [  MAG_W-1:0] pair_min1 = b_smaller ? mag_b_reg : mag_a_reg;
  wire [  MAG_W-1:0] pair_min2 = b_smaller ? mag_a_reg : mag_b_reg;
  wire [ EDGE_W-1:0] pair_index = {stage5_pair, b_smaller};
  wire [  MAG_W-1:0] scaled_a = scale(mag_a_reg);
  wire [  MAG_W-1:0] scaled_b = scale(mag_b_reg);
  wire [  MAG_W-1:0] pair_scaled_min1 = b_smaller ? scaled_b : scaled_a;
  wire [  MAG_W-1:0] pair_scaled_min2 = b_smaller ? scaled_a : scaled_b;

  reg  [  MAG_W-1:0] min1_reg;
  reg  [  MAG_W-1:0] min2_reg;
  reg  [  MAG_W-1:0] scaled_min1_reg;
  reg  [  MAG_W-1:0] scaled_min2_reg;
  reg  [ EDGE_W-1:0] index_reg;
  reg                parity_reg;
  reg  [SIGNS_W-1:0] signs_reg;

  wire               pair_wins = pair_min1 < min1_reg;
  wire               keep_takes_pair = pair_min1 < min2_reg;
  wire               lose_takes_pair = pair_min2 < min1_reg;
  wire [  MAG_W-1:0] keep_min2 = keep_takes_pair ? pair_min1 : min2_reg;
  wire [  MAG_W-1:0] lose_min2 = lose_takes_pair ? pair_min2 : min1_reg;
  wire [  MAG_W-1:0] keep_scaled_min2 = keep_takes_pair ? pair_scaled_min1 : scaled_min2_reg;
  wire [  MAG_W-1:0] lose_scaled_min2 = lose_takes_pair ? pair_scaled_min2 : scaled_min1_reg;

  wire               take_pair = stage5_first | pair_wins;
  wire [  MAG_W-1:0] merged_min2 = pair_wins ? lose_min2 : keep_min2;
  wire [  MAG_W-1:0] merged_scaled_min2 = pair_wins ? lose_scaled_min2 : keep_scaled_min2;
  wire [  MAG_W-1:0] min1_next = take_pair ? pair_min1 : min1_reg;
  wire [  MAG_W-1:0] min2_next = stage5_first ? pair_min2 : merged_min2;
  wire [  MAG_W-1:0] scaled_min1_next = take_pair ? pair_scaled_min1 : scaled_min1_reg;
  wire [  MAG_W-1:0] scaled_min2_next = stage5_first ? pair_scaled_min2 : merged_scaled_min2;
  wire [ EDGE_W-1:0] index_next = take_pair ? pair_index : index_reg;
  wire               parity_next = (parity_reg & !stage5_first) ^ sign_a_reg ^ sign_b_reg;

  always @(posedge clk) begin
    if (stage5_merge) begin
      min1_reg                    <= min1_next;
      min2_reg                    <= min2_next;
      scaled_min1_reg             <= scaled_min1_next;
      scaled_min2_reg             <= scaled_min2_next;
      index_reg                   <= index_next;
      parity_reg                  <= parity_next;
      signs_reg[2*stage5_pair+:2] <= {sign_b_reg, sign_a_reg};
    end
  end

  // ROW RESULT
  // The write-back lanes also take the result a cycle early, while the row's
  // last pair merges, so that their message choice can be registered.
  assign merge_wb_message = {parity_next, index_next, scaled_min2_next, scaled_min1_next};
  assign result_wb_message = {parity_reg, index_reg, scaled_min2_reg, scaled_min1_reg};
  assign result_message = {
    signs_reg ^ {SIGNS_W{parity_reg}}, index_reg, scaled_min2_reg, scaled_min1_reg
  };

endmodule
