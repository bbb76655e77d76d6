// INT8 output scales: group max-abs of the final values as they arrive, then each group's scale.
module cit_post_scale
  import cit_pkg::*;
  import cit_fp_pkg::*;
#(
    parameter  int unsigned ROWS   = NUM_DPUS,  // rows of a row group
    localparam int unsigned BUF_W  = $clog2(POST_RG_BUFS),
    localparam int unsigned VALUES = ROWS * 2
) (
    input logic clk,
    input logic rst_n,

    // Final values of a row group, lane by lane
    input logic                    fill_valid,
    input logic                    fill_first,
    input logic                    fill_upper,   // lanes 32..63 of each half
    input fp32_t [VALUES-1:0]      fill_values,  // [2 * row + half]
    input logic [       BUF_W-1:0] fill_buffer,

    // Scale pass over a filled buffer; the row sums' reciprocals are ready
    input  logic             pass_start,
    input  logic [BUF_W-1:0] pass_buffer,
    input  logic             pass_head_dim_128,
    input  group_e           pass_group,
    output logic [BUF_W-1:0] pass_recip_buffer,
    output logic [      3:0] pass_recip_slot,    // 2 * row + half
    input  fp32_t            pass_recip,

    // Rows of each buffer whose scales are written
    output logic [POST_RG_BUFS-1:0][3:0] rows_done,

    // Inverse of a code beat's group scale, read a cycle ahead of the output stage
    input  logic                   inverse_read,
    input  logic       [BUF_W-1:0] inverse_buffer,
    input  logic       [      2:0] inverse_row,
    input  logic       [      1:0] inverse_chunk,
    output fp32_t                  read_inverse,

    // Output stage reads
    input  logic       [BUF_W-1:0] read_buffer,
    input  logic       [      2:0] read_row,
    input  logic                   read_head,          // upper 64 lanes, the head at d = 64
    input  logic                   read_head_dim_128,
    input  group_e                 read_group,
    output gbuf_word_t             read_scale_beat
);

  localparam int unsigned MAG_W = 31;
  localparam int unsigned CHUNKS = 4;  // 32-lane chunks of a 128-lane row
  localparam int unsigned ITEM_W = $clog2(ROWS * CHUNKS);
  localparam int unsigned FRONT_STAGES = 2 * FP_MUL_LATENCY;

  typedef struct packed {
    logic [BUF_W-1:0] buffer;
    logic [2:0]       row;
    logic [1:0]       chunk;
  } item_t;

  typedef struct packed {
    item_t meta;
    bf16_t scale;
  } recip_side_t;

  // GROUP MAX-ABS
  // Running max-abs per row and chunk, kept per buffer so that a pass can read one buffer
  // while the next row group fills the other. Non-finite and subnormal values count as zero.
  logic [MAG_W-1:0] chunk_max_q[POST_RG_BUFS][ROWS][CHUNKS];
  logic [VALUES-1:0][MAG_W-1:0] fill_magnitude;

  always_comb begin
    for (int value = 0; value < VALUES; value++) begin
      fill_magnitude[value] = (fp32_is_nonfinite(fill_values[value]) ||
                               fp32_is_zero(fill_values[value])) ? '0 : fill_values[value][30:0];
    end
  end

  always_ff @(posedge clk) begin
    for (int buffer = 0; buffer < POST_RG_BUFS; buffer++) begin
      for (int row = 0; row < ROWS; row++) begin
        for (int chunk = 0; chunk < CHUNKS; chunk++) begin
          if (fill_valid && (fill_buffer == BUF_W'(buffer))) begin
            if (fill_first) begin
              chunk_max_q[buffer][row][chunk] <= chunk[0] ? '0 :
                  fill_magnitude[2*row+chunk/2];
            end else if (fill_upper == chunk[0]) begin
              if (fill_magnitude[2*row+chunk/2] > chunk_max_q[buffer][row][chunk]) begin
                chunk_max_q[buffer][row][chunk] <= fill_magnitude[2*row+chunk/2];
              end
            end
          end
        end
      end
    end
  end

  // PASS SEQUENCE
  // One item per row and chunk, rows in order. A chunk takes the max-abs of its whole group,
  // so every chunk of a group gets the same scale.
  logic pass_active_q;
  logic [ITEM_W-1:0] pass_item_q;
  logic [BUF_W-1:0] pass_buffer_q;
  logic pass_head_dim_128_q;
  logic pass_width_64_q;
  logic pass_width_128_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_active_q       <= 1'b0;
      pass_item_q         <= '0;
      pass_buffer_q       <= '0;
      pass_head_dim_128_q <= 1'b0;
      pass_width_64_q     <= 1'b0;
      pass_width_128_q    <= 1'b0;
    end else if (pass_start) begin
      pass_active_q       <= 1'b1;
      pass_item_q         <= '0;
      pass_buffer_q       <= pass_buffer;
      pass_head_dim_128_q <= pass_head_dim_128;
      pass_width_64_q     <= (pass_group == GROUP_64) || (!pass_head_dim_128 &&
                                                          (pass_group == GROUP_128));
      pass_width_128_q    <= pass_head_dim_128 && (pass_group == GROUP_128);
    end else if (pass_active_q) begin
      pass_item_q <= pass_item_q + ITEM_W'(1);
      if (pass_item_q == '1) begin
        pass_active_q <= 1'b0;
      end
    end
  end

  item_t pass_item;
  logic [MAG_W-1:0] group_max;
  logic [MAG_W-1:0] pair_max[2];
  logic [MAG_W-1:0] row_max[CHUNKS];

  assign pass_item = '{
          buffer: pass_buffer_q,
          row: 3'(pass_item_q[ITEM_W-1:2]),
          chunk: pass_item_q[1:0]
      };

  always_comb begin
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      row_max[chunk] = chunk_max_q[pass_buffer_q][pass_item.row][chunk];
    end
    for (int pair = 0; pair < 2; pair++) begin
      pair_max[pair] = (row_max[2*pair] > row_max[2*pair+1]) ? row_max[2*pair] : row_max[2*pair+1];
    end
    if (pass_width_128_q) begin
      group_max = (pair_max[0] > pair_max[1]) ? pair_max[0] : pair_max[1];
    end else if (pass_width_64_q) begin
      group_max = pair_max[pass_item.chunk[1]];
    end else begin
      group_max = row_max[pass_item.chunk];
    end
  end

  // d = 128 rows share the row sum of lane half 0.
  assign pass_recip_buffer = pass_buffer_q;
  assign pass_recip_slot = {pass_item.row, pass_item.chunk[1] && !pass_head_dim_128_q};

  logic front_valid_q;
  item_t front_item_q;
  fp32_t front_max_q;
  fp32_t front_recip_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_valid_q <= 1'b0;
    end else begin
      front_valid_q <= pass_active_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pass_active_q) begin
      front_item_q  <= pass_item;
      front_max_q   <= {1'b0, group_max};
      front_recip_q <= pass_recip;
    end
  end

  // AMAX = MUL(MAX-ABS, RECIP(L)), THEN TIMES CINV
  // Multiplying by a positive reciprocal keeps the order, so the max-abs of x equals the product
  // of the max-abs of O. An infinite reciprocal makes every x non-finite, which counts as zero.
  fp32_t amax;
  fp32_t amax_clean;
  fp32_t scaled_amax;
  logic [FRONT_STAGES-1:0] front_valid_pipe;
  item_t [FRONT_STAGES-1:0] front_item_pipe;

  cit_fp32_mul u_amax_mul (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (1'b1),
      .a    (front_max_q),
      .b    (front_recip_q),
      .y    (amax)
  );

  assign amax_clean = fp32_is_nonfinite(amax) ? FP32_ZERO : amax;

  cit_fp32_mul u_cinv_mul (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (1'b1),
      .a    (amax_clean),
      .b    (FP32_INV_127),
      .y    (scaled_amax)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_valid_pipe <= '0;
    end else begin
      front_valid_pipe <= {front_valid_pipe[FRONT_STAGES-2:0], front_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    front_item_pipe <= {front_item_pipe[FRONT_STAGES-2:0], front_item_q};
  end

  // SCALE ROUNDING
  logic round_valid_q;
  recip_side_t round_side_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_valid_q <= 1'b0;
    end else begin
      round_valid_q <= front_valid_pipe[FRONT_STAGES-1];
    end
  end

  always_ff @(posedge clk) begin
    if (front_valid_pipe[FRONT_STAGES-1]) begin
      round_side_q <= '{meta: front_item_pipe[FRONT_STAGES-1], scale: fp32_to_bf16(scaled_amax)};
    end
  end

  // RECIPROCAL OF THE SCALE
  logic [RECIP_LATENCY-1:0] recip_valid_pipe;
  recip_side_t [RECIP_LATENCY-1:0] recip_side_pipe;
  fp32_t recip_result;
  recip_side_t done_side;
  logic done_valid;

  cit_recip u_recip (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (1'b1),
      .x    (bf16_to_fp32(round_side_q.scale)),
      .y    (recip_result)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_valid_pipe <= '0;
    end else begin
      recip_valid_pipe <= {recip_valid_pipe[RECIP_LATENCY-2:0], round_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    recip_side_pipe <= {recip_side_pipe[RECIP_LATENCY-2:0], round_side_q};
  end

  assign done_valid = recip_valid_pipe[RECIP_LATENCY-1];
  assign done_side  = recip_side_pipe[RECIP_LATENCY-1];

  // SCALE TABLES
  // The inverse table is 2,048 bits, under the wrapper's limit, and is put on a macro all the
  // same, because one fakeregfile_64x64 is smaller than its flops and 64-to-1 multiplexer. It
  // keeps all eight rows at a reduced ROWS, because its address takes the whole row field.
  bf16_t scale_table_q[POST_RG_BUFS][ROWS][CHUNKS];
  fp32_t done_inverse;

  always_ff @(posedge clk) begin
    if (done_valid) begin
      scale_table_q[done_side.meta.buffer][done_side.meta.row][done_side.meta.chunk] <=
          done_side.scale;
    end
  end

  assign done_inverse = (done_side.scale[14:0] == '0) ? FP32_ZERO : recip_result;

  cit_ram_1r1w #(
      .DEPTH(POST_RG_BUFS * NUM_DPUS * CHUNKS),
      .WIDTH($bits(fp32_t)),
      .FLOP_MAX_BITS(0)
  ) u_inverse_ram (
      .clk  (clk),
      .re   (inverse_read),
      .raddr({inverse_buffer, inverse_row, inverse_chunk}),
      .rdata(read_inverse),
      .we   (done_valid),
      .waddr(done_side.meta),
      .wdata(done_inverse)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_done <= '0;
    end else begin
      for (int buffer = 0; buffer < POST_RG_BUFS; buffer++) begin
        if (fill_valid && fill_first && (fill_buffer == BUF_W'(buffer))) begin
          rows_done[buffer] <= '0;
        end else if (done_valid && (done_side.meta.buffer == BUF_W'(buffer)) &&
                     (done_side.meta.chunk == 2'd3)) begin
          rows_done[buffer] <= rows_done[buffer] + 4'd1;
        end
      end
    end
  end

  // READS
  // Scales of group G go to bytes 2G and 2G + 1 of the scale beat, zeros above.
  bf16_t read_scales[CHUNKS];
  logic read_width_32;
  logic read_width_64;

  assign read_width_32 = read_group == GROUP_32;
  assign read_width_64 = (read_group == GROUP_64) || (!read_head_dim_128 &&
                                                      (read_group == GROUP_128));

  always_comb begin
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      read_scales[chunk] = scale_table_q[read_buffer][read_row][chunk];
    end
    read_scale_beat = '0;
    if (read_head_dim_128) begin
      if (read_width_32) begin
        read_scale_beat[63:0] = {read_scales[3], read_scales[2], read_scales[1], read_scales[0]};
      end else if (read_width_64) begin
        read_scale_beat[31:0] = {read_scales[2], read_scales[0]};
      end else begin
        read_scale_beat[15:0] = read_scales[0];
      end
    end else if (read_width_32) begin
      read_scale_beat[31:0] = {read_scales[{read_head, 1'b1}], read_scales[{read_head, 1'b0}]};
    end else begin
      read_scale_beat[15:0] = read_scales[{read_head, 1'b0}];
    end
  end

endmodule
