// Walsh-Hadamard rotation of Q and K rows in block fixed point, V words delayed alike.
module cit_kvq_rotate
  import cit_pkg::*;
  import cit_kvq_pkg::*;
#(
    parameter int unsigned LATENCY = 23
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  kvq_item_table_t                    item_table,
    input  logic            [   KVQ_ITEMS-1:0] item_head_dim_128,
    // Masked words in read order, whole rows
    input  logic                               in_valid,
    input  kvq_data_entry_t                    in_entry,
    // Rotated words, LATENCY cycles after their row's last word at one word per cycle
    output logic                               out_valid,
    output kvq_data_entry_t                    out_entry,
    output logic            [NUM_JOB_TAGS-1:0] out_nonfinite
);

  localparam int unsigned BLOCK_LANES = KVQ_BLOCK_LANES;
  localparam int unsigned ROW_BEATS = STAGE_ROW_WORDS;
  localparam int unsigned ALIGN_W = 16;
  localparam int unsigned CROSS_W = ALIGN_W + 3;
  localparam int unsigned INBEAT_W = CROSS_W + 4;

  // Cycles of each stage, from the row buffer's output register on
  localparam int unsigned ROW_CYCLES = ROW_BEATS;
  localparam int unsigned ALIGN_CYCLES = 1;
  localparam int unsigned CROSS_6_CYCLES = 5;
  localparam int unsigned CROSS_5_CYCLES = 3;
  localparam int unsigned CROSS_4_CYCLES = 2;
  localparam int unsigned INBEAT_CYCLES = 2;
  localparam int unsigned ROUND_CYCLES = 2;
  localparam int unsigned AT_CROSS_6 = ALIGN_CYCLES;
  localparam int unsigned AT_CROSS_5 = AT_CROSS_6 + CROSS_6_CYCLES;
  localparam int unsigned AT_CROSS_4 = AT_CROSS_5 + CROSS_5_CYCLES;
  localparam int unsigned AT_INBEAT = AT_CROSS_4 + CROSS_4_CYCLES;
  localparam int unsigned AT_ROUND = AT_INBEAT + INBEAT_CYCLES;
  localparam int unsigned AT_OUT = AT_ROUND + ROUND_CYCLES;

  if (ROW_CYCLES + AT_OUT != LATENCY) begin : g_latency_check
    $error("cit_kvq_rotate: LATENCY does not match the stage cycles");
  end

  typedef struct packed {
    kvq_word_meta_t meta;
    logic [7:0]     exponent;  // E of the beat's head
    logic           rotate;    // Q or K
    logic           split;     // d = 64, heads rotated apart
    logic           shift_4;   // K at d = 128
  } rotate_side_t;

  function automatic logic [7:0] exponent_max(logic [7:0] a, logic [7:0] b);
    return (a > b) ? a : b;
  endfunction

  // The last beat's maximum is on the path into the first side register, so it is a balanced
  // tree.
  function automatic logic [7:0] beat_exponent(gbuf_word_t data);
    logic [BLOCK_LANES-1:0][7:0] level;
    for (int lane = 0; lane < BLOCK_LANES; lane++) begin
      level[lane] = data[16*lane+7+:8];
    end
    for (int width = BLOCK_LANES / 2; width > 0; width = width / 2) begin
      for (int lane = 0; lane < width; lane++) begin
        level[lane] = exponent_max(level[lane], level[lane+width]);
      end
    end
    return level[0];
  endfunction

  // ROW BUFFER AND EXPONENT MAXIMA
  // A row leaves as eight consecutive beats from the cycle its last beat arrives. The next row's
  // beat b arrives at the earliest in the cycle after beat b was read, so one bank is enough and
  // the register file never reads the beat it writes. The word fields stay in flops.
  // Each pipeline point reads only some fields of its item.
  /* verilator lint_off UNUSEDSIGNAL */
  kvq_item_t in_item;
  kvq_item_t round_item;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [7:0] in_exponent;
  kvq_word_meta_t [ROW_BEATS-1:0] row_meta_q;
  logic [1:0][7:0] fill_exponent_q;  // per half row, beats 0..3 and 4..7
  logic [7:0] fill_exponent_both;
  logic row_complete;
  logic [7:0] row_exponent_upper;
  logic [7:0] row_exponent_whole;

  assign in_item = item_table[in_entry.meta.seq];
  assign row_complete = in_valid && (in_entry.meta.block == 3'(ROW_BEATS - 1));

  // The half-row maxima are merged beside the last beat's tree.
  always_comb begin
    in_exponent = beat_exponent(in_entry.data);
    fill_exponent_both = exponent_max(fill_exponent_q[0], fill_exponent_q[1]);
    row_exponent_upper = exponent_max(fill_exponent_q[1], in_exponent);
    row_exponent_whole = exponent_max(fill_exponent_both, in_exponent);
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      row_meta_q[in_entry.meta.block] <= in_entry.meta;
      if (in_entry.meta.block[1:0] == 2'd0) begin
        fill_exponent_q[in_entry.meta.block[2]] <= in_exponent;
      end else begin
        fill_exponent_q[in_entry.meta.block[2]] <=
            exponent_max(fill_exponent_q[in_entry.meta.block[2]], in_exponent);
      end
    end
  end

  // ROW READ-OUT
  // The read-out register keeps the alignment exponent of each half row, the whole row's
  // maximum in both halves at d = 128.
  logic leave_active_q;
  logic [2:0] leave_beat_q;
  logic [1:0][7:0] leave_exponent_q;
  logic leave_rotate_q;
  logic leave_split_q;
  logic leave_shift_4_q;
  logic leave_valid;
  logic [2:0] leave_beat;
  logic [1:0][7:0] row_head_exponent;
  logic leave_rotate;
  logic leave_split;
  logic leave_shift_4;

  assign leave_valid = row_complete || leave_active_q;
  assign leave_beat = row_complete ? 3'd0 : leave_beat_q;
  assign leave_rotate = row_complete ? (in_item.kind != KVQ_V) : leave_rotate_q;
  assign leave_split = row_complete ? !item_head_dim_128[in_entry.meta.seq] : leave_split_q;
  assign leave_shift_4 = row_complete ?
      ((in_item.kind == KVQ_K) && item_head_dim_128[in_entry.meta.seq]) : leave_shift_4_q;
  assign row_head_exponent[0] = leave_split ? fill_exponent_q[0] : row_exponent_whole;
  assign row_head_exponent[1] = leave_split ? row_exponent_upper : row_exponent_whole;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leave_active_q <= 1'b0;
      leave_beat_q   <= '0;
    end else if (leave_valid) begin
      leave_active_q <= leave_beat != 3'(ROW_BEATS - 1);
      leave_beat_q   <= leave_beat + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (row_complete) begin
      leave_exponent_q <= row_head_exponent;
      leave_rotate_q   <= leave_rotate;
      leave_split_q    <= leave_split;
      leave_shift_4_q  <= leave_shift_4;
    end
  end

  // SIDE PIPELINE
  // Every stage after the row buffer has a fixed latency, so the word fields and the row's
  // exponent follow the data in one shift register.
  logic [AT_OUT:0] side_valid_q;
  rotate_side_t [AT_OUT:0] side_q;
  gbuf_word_t leave_data;  // read register of the row buffer
  logic [7:0] leave_head_exponent;
  rotate_side_t leave_side;

  // Beat 0 of a completing row is in the lower half.
  assign leave_head_exponent = row_complete ? row_head_exponent[0] :
      leave_exponent_q[leave_beat_q[2]];

  always_comb begin
    leave_side.meta     = row_meta_q[leave_beat];
    leave_side.exponent = leave_head_exponent;
    leave_side.rotate   = leave_rotate;
    leave_side.split    = leave_split;
    leave_side.shift_4  = leave_shift_4;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_valid_q <= '0;
    end else begin
      side_valid_q <= {side_valid_q[AT_OUT-1:0], leave_valid};
    end
  end

  // The limit is lowered so that the 2,048 bits go on macros. The macro's output register takes
  // the place of the read register, so the latency is kept.
  cit_ram_1r1w #(
      .DEPTH        (ROW_BEATS),
      .WIDTH        ($bits(gbuf_word_t)),
      .FLOP_MAX_BITS(0)
  ) u_row_ram (
      .clk  (clk),
      .re   (leave_valid),
      .raddr(leave_beat),
      .rdata(leave_data),
      .we   (in_valid),
      .waddr(in_entry.meta.block),
      .wdata(in_entry.data)
  );

  always_ff @(posedge clk) begin
    if (leave_valid) begin
      side_q[0] <= leave_side;
    end
    for (int position = 1; position <= AT_OUT; position++) begin
      if (side_valid_q[position-1]) begin
        side_q[position] <= side_q[position-1];
      end
    end
  end

  // ALIGNMENT
  // Each lane keeps its 8-bit significand at bits 14..7 less E - e, truncated towards zero. A
  // zero or subnormal lane has exponent 0; masked and non-finite lanes arrive as zero.
  logic [BLOCK_LANES-1:0][ALIGN_W-1:0] align_lanes_q;

  always_ff @(posedge clk) begin
    if (side_valid_q[0]) begin
      for (int lane = 0; lane < BLOCK_LANES; lane++) begin
        logic [15:0] value;
        logic [ 7:0] distance;
        logic [14:0] magnitude;
        value = leave_data[16*lane+:16];
        distance = side_q[0].exponent - value[14:7];
        if ((value[14:7] == 8'd0) || (distance > 8'd14)) begin
          magnitude = '0;
        end else begin
          magnitude = {1'b1, value[6:0], 7'd0} >> distance[3:0];
        end
        if (!side_q[0].rotate) begin
          align_lanes_q[lane] <= value;
        end else if (value[15]) begin
          align_lanes_q[lane] <= -ALIGN_W'(magnitude);
        end else begin
          align_lanes_q[lane] <= ALIGN_W'(magnitude);
        end
      end
    end
  end

  // CROSS-BEAT STAGES, LANE BITS 6, 5 AND 4
  logic [BLOCK_LANES-1:0][  ALIGN_W:0] cross_6_lanes;
  logic [BLOCK_LANES-1:0][ALIGN_W+1:0] cross_5_lanes;
  logic [BLOCK_LANES-1:0][ALIGN_W+2:0] cross_4_lanes;

  // At d = 64 lane bit 6 would pair the two heads, so that stage only delays.
  cit_kvq_rotate_cross #(
      .LANES   (BLOCK_LANES),
      .DISTANCE(4),
      .IN_W    (ALIGN_W)
  ) u_cross_6 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (side_valid_q[AT_CROSS_6]),
      .in_second(side_q[AT_CROSS_6].meta.block[2]),
      .in_add   (side_q[AT_CROSS_6].rotate && !side_q[AT_CROSS_6].split),
      .in_lanes (align_lanes_q),
      .out_lanes(cross_6_lanes)
  );

  cit_kvq_rotate_cross #(
      .LANES   (BLOCK_LANES),
      .DISTANCE(2),
      .IN_W    (ALIGN_W + 1)
  ) u_cross_5 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (side_valid_q[AT_CROSS_5]),
      .in_second(side_q[AT_CROSS_5].meta.block[1]),
      .in_add   (side_q[AT_CROSS_5].rotate),
      .in_lanes (cross_6_lanes),
      .out_lanes(cross_5_lanes)
  );

  cit_kvq_rotate_cross #(
      .LANES   (BLOCK_LANES),
      .DISTANCE(1),
      .IN_W    (ALIGN_W + 2)
  ) u_cross_4 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (side_valid_q[AT_CROSS_4]),
      .in_second(side_q[AT_CROSS_4].meta.block[0]),
      .in_add   (side_q[AT_CROSS_4].rotate),
      .in_lanes (cross_5_lanes),
      .out_lanes(cross_4_lanes)
  );

  // IN-BEAT STAGES, LANE BITS 3 AND 2, THEN 1 AND 0
  logic [BLOCK_LANES-1:0][CROSS_W+1:0] inbeat_mid_q;
  logic [BLOCK_LANES-1:0][INBEAT_W-1:0] inbeat_lanes_q;
  logic [BLOCK_LANES-1:0][CROSS_W:0] inbeat_bit_3;
  logic [BLOCK_LANES-1:0][CROSS_W+1:0] inbeat_bit_2;
  logic [BLOCK_LANES-1:0][CROSS_W+2:0] inbeat_bit_1;
  logic [BLOCK_LANES-1:0][INBEAT_W-1:0] inbeat_bit_0;

  always_comb begin
    for (int lane = 0; lane < BLOCK_LANES; lane++) begin
      if (lane[3]) begin
        inbeat_bit_3[lane] = (CROSS_W + 1)'(signed'(cross_4_lanes[lane^8])) -
            (CROSS_W + 1)'(signed'(cross_4_lanes[lane]));
      end else begin
        inbeat_bit_3[lane] = (CROSS_W + 1)'(signed'(cross_4_lanes[lane])) +
            (CROSS_W + 1)'(signed'(cross_4_lanes[lane^8]));
      end
    end
    for (int lane = 0; lane < BLOCK_LANES; lane++) begin
      if (lane[2]) begin
        inbeat_bit_2[lane] = (CROSS_W + 2)'(signed'(inbeat_bit_3[lane^4])) -
            (CROSS_W + 2)'(signed'(inbeat_bit_3[lane]));
      end else begin
        inbeat_bit_2[lane] = (CROSS_W + 2)'(signed'(inbeat_bit_3[lane])) +
            (CROSS_W + 2)'(signed'(inbeat_bit_3[lane^4]));
      end
    end
    for (int lane = 0; lane < BLOCK_LANES; lane++) begin
      if (lane[1]) begin
        inbeat_bit_1[lane] = (CROSS_W + 3)'(signed'(inbeat_mid_q[lane^2])) -
            (CROSS_W + 3)'(signed'(inbeat_mid_q[lane]));
      end else begin
        inbeat_bit_1[lane] = (CROSS_W + 3)'(signed'(inbeat_mid_q[lane])) +
            (CROSS_W + 3)'(signed'(inbeat_mid_q[lane^2]));
      end
    end
    for (int lane = 0; lane < BLOCK_LANES; lane++) begin
      if (lane[0]) begin
        inbeat_bit_0[lane] = INBEAT_W'(signed'(inbeat_bit_1[lane^1])) -
            INBEAT_W'(signed'(inbeat_bit_1[lane]));
      end else begin
        inbeat_bit_0[lane] = INBEAT_W'(signed'(inbeat_bit_1[lane])) +
            INBEAT_W'(signed'(inbeat_bit_1[lane^1]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (side_valid_q[AT_INBEAT]) begin
      for (int lane = 0; lane < BLOCK_LANES; lane++) begin
        if (side_q[AT_INBEAT].rotate) begin
          inbeat_mid_q[lane] <= inbeat_bit_2[lane];
        end else begin
          inbeat_mid_q[lane] <= (CROSS_W + 2)'(signed'(cross_4_lanes[lane]));
        end
      end
    end
    if (side_valid_q[AT_INBEAT+1]) begin
      for (int lane = 0; lane < BLOCK_LANES; lane++) begin
        if (side_q[AT_INBEAT+1].rotate) begin
          inbeat_lanes_q[lane] <= inbeat_bit_0[lane];
        end else begin
          inbeat_lanes_q[lane] <= INBEAT_W'(signed'(inbeat_mid_q[lane]));
        end
      end
    end
  end

  // ROUNDING TO BF16
  logic [BLOCK_LANES-1:0][15:0] round_lanes;

  assign round_item = item_table[side_q[AT_ROUND].meta.seq];

  cit_kvq_rotate_round #(
      .LANE_COUNT(BLOCK_LANES),
      .IN_W(INBEAT_W)
  ) u_round (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (side_valid_q[AT_ROUND]),
      .in_rotate    (side_q[AT_ROUND].rotate),
      .in_shift_4   (side_q[AT_ROUND].shift_4),
      .in_exponent  (side_q[AT_ROUND].exponent),
      .in_tag       (round_item.tag),
      .in_lanes     (inbeat_lanes_q),
      .out_lanes    (round_lanes),
      .out_nonfinite(out_nonfinite)
  );

  // OUTPUT
  assign out_valid = side_valid_q[AT_OUT];
  assign out_entry.meta = side_q[AT_OUT].meta;
  assign out_entry.data = round_lanes;

endmodule
