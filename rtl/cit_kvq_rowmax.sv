// Row max-abs path for Q and K: group maxima over a row's words, then scale and inverse.
module cit_kvq_rowmax
  import cit_pkg::*;
  import cit_fp_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  gbuf_word_t       in_data,         // masked, non-finite lanes already zero
    input  logic       [2:0] in_block,
    input  logic       [1:0] in_group_shift,  // log2 of words per group
    input  logic             in_key,          // K (INT8) rather than Q (INT4)
    output logic             out_valid,
    output bf16_t            out_scale,
    output fp32_t            out_inverse
);

  localparam int unsigned BLOCK_LANES = 16;

  typedef struct packed {
    logic [2:0] block;
    logic [1:0] group_shift;
    logic       key;
  } word_side_t;

  function automatic logic [14:0] magnitude_max(logic [14:0] a, logic [14:0] b);
    return (a > b) ? a : b;
  endfunction

  // LANE MAGNITUDES, FIRST TWO TREE LEVELS
  logic tree_valid_q;
  word_side_t tree_side_q;
  logic [3:0][14:0] tree_partial_q;
  logic [BLOCK_LANES-1:0][14:0] lane_magnitude;
  logic [7:0][14:0] level_one;
  logic [3:0][14:0] level_two;

  always_comb begin
    for (int lane = 0; lane < BLOCK_LANES; lane++) begin
      lane_magnitude[lane] = in_data[16*lane+:15];
    end
    for (int pair = 0; pair < 8; pair++) begin
      level_one[pair] = magnitude_max(lane_magnitude[2*pair], lane_magnitude[2*pair+1]);
    end
    for (int pair = 0; pair < 4; pair++) begin
      level_two[pair] = magnitude_max(level_one[2*pair], level_one[2*pair+1]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_valid_q <= 1'b0;
    end else begin
      tree_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      tree_side_q <= {in_block, in_group_shift, in_key};
      tree_partial_q <= level_two;
    end
  end

  // WORD MAXIMUM
  logic word_valid_q;
  word_side_t word_side_q;
  logic [14:0] word_max_q;
  logic [14:0] word_max_next;

  assign word_max_next = magnitude_max(
      magnitude_max(
          tree_partial_q[0], tree_partial_q[1]
      ),
      magnitude_max(
          tree_partial_q[2], tree_partial_q[3])
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_q <= 1'b0;
    end else begin
      word_valid_q <= tree_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (tree_valid_q) begin
      word_side_q <= tree_side_q;
      word_max_q  <= word_max_next;
    end
  end

  // GROUP ACCUMULATION
  logic [2:0] position_mask;
  logic group_first;
  logic group_last;
  logic [14:0] group_max_q;
  logic [14:0] group_max_next;

  assign position_mask = 3'((4'd1 << word_side_q.group_shift) - 4'd1);
  assign group_first = (word_side_q.block & position_mask) == 3'd0;
  assign group_last = (word_side_q.block & position_mask) == position_mask;
  assign group_max_next = group_first ? word_max_q : magnitude_max(group_max_q, word_max_q);

  always_ff @(posedge clk) begin
    if (word_valid_q) begin
      group_max_q <= group_max_next;
    end
  end

  // SCALE AND INVERSE
  cit_kvq_scale #(
      .META_W(1)
  ) u_scale (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (word_valid_q && group_last),
      .in_amax     ({1'b0, group_max_next, 16'h0000}),
      .in_cinv     (word_side_q.key ? FP32_INV_127 : FP32_INV_7),
      .in_meta     (1'b0),
      .out_valid   (out_valid),
      .out_scale   (out_scale),
      .out_inverse (out_inverse),
      // Groups leave in order, so no side data is carried.
      /* verilator lint_off PINCONNECTEMPTY */
      .out_meta    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

endmodule
