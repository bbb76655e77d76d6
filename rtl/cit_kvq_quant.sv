// Quantizer lanes and Q and K packing, with the credit of the packed write queue.
module cit_kvq_quant
  import cit_pkg::*;
  import cit_fp_pkg::*;
  import cit_kvq_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  kvq_item_table_t                             item_table,
    // Words from the input queue
    output logic                                        quant_room,
    input  logic                                        word_valid,
    input  kvq_data_entry_t                             word,
    input  kvq_scale_entry_t                            word_scale,
    input  logic                                        word_group_last,
    input  logic                                        word_is_v,
    input  logic                                        word_is_k,
    input  fp32_t            [KVQ_BLOCK_LANES-1:0]      inverse_data,
    input  bf16_t            [KVQ_BLOCK_LANES-1:0]      middle_data,
    // Quantized V rows for the corner turn
    output logic                                        v_row_valid,
    output logic             [                5:0]      v_row,
    output logic             [                2:0]      v_block,
    output logic             [KVQ_BLOCK_LANES-1:0][3:0] v_code,
    output logic                                        v_last,
    output kvq_seq_t                                    v_seq,
    // Packed Q and K writes
    output logic                                        pack_valid,
    output gbuf_wr_req_t                                pack_req,
    output logic                                        pack_last,
    output kvq_seq_t                                    pack_seq,
    input  logic                                        pack_ready
);

  localparam int unsigned WRITE_DEPTH = 16;  // packer write queue, on macros (cit_fifo_ram)
  localparam int unsigned WRITE_COUNT_W = $clog2(WRITE_DEPTH + 1);
  // pick, operands, subtract, multiply, round and clamp
  localparam int unsigned LANE_LATENCY = FP_ADD_LATENCY + FP_MUL_LATENCY + 3;
  localparam int unsigned INFLIGHT_W = $clog2(LANE_LATENCY + 2);

  typedef struct packed {
    kvq_word_meta_t meta;
    logic           group_last;
    bf16_t          scale;
  } lane_meta_t;

  // WRITE CREDIT
  logic [WRITE_COUNT_W-1:0] write_count;
  logic [INFLIGHT_W-1:0] quant_inflight_q;
  logic quant_out_valid;

  assign quant_room = (32'(write_count) + 32'(quant_inflight_q) + 2) < WRITE_DEPTH;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quant_inflight_q <= '0;
    end else begin
      quant_inflight_q <= quant_inflight_q + INFLIGHT_W'(word_valid) - INFLIGHT_W'(quant_out_valid);
    end
  end

  // PICK
  logic pick_valid_q;
  gbuf_word_t pick_data_q;
  lane_meta_t pick_meta_q;
  fp32_t pick_inverse_q;
  logic pick_is_v_q;
  logic pick_is_k_q;
  fp32_t [KVQ_BLOCK_LANES-1:0] lane_inverse;
  bf16_t [KVQ_BLOCK_LANES-1:0] lane_middle;
  lane_meta_t quant_meta;
  logic [KVQ_BLOCK_LANES-1:0][7:0] quant_code;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
    end else begin
      pick_valid_q <= word_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (word_valid) begin
      pick_data_q <= word.data;
      pick_meta_q <= '{meta: word.meta, group_last: word_group_last, scale: word_scale.scale};
      pick_inverse_q <= word_scale.inverse;
      pick_is_v_q <= word_is_v;
      pick_is_k_q <= word_is_k;
    end
  end

  // V inverse and middle data arrive from their RAMs in the pick cycle.
  assign lane_inverse = pick_is_v_q ? inverse_data : {KVQ_BLOCK_LANES{pick_inverse_q}};
  assign lane_middle  = pick_is_v_q ? middle_data : '0;

  cit_kvq_lane #(
      .LANE_COUNT(KVQ_BLOCK_LANES),
      .META_W    ($bits(lane_meta_t))
  ) u_lane (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (pick_valid_q),
      .in_data   (pick_data_q),
      .in_center (pick_is_v_q),
      .in_middle (lane_middle),
      .in_inverse(lane_inverse),
      .in_qmax   (pick_is_k_q ? 8'd127 : 8'd7),
      .in_keep   (pick_meta_q.meta.row_active),
      .in_meta   (pick_meta_q),
      .out_valid (quant_out_valid),
      .out_code  (quant_code),
      .out_meta  (quant_meta)
  );

  // Q AND K PACKING
  // Each pipeline point reads only some fields of its item.
  /* verilator lint_off UNUSEDSIGNAL */
  kvq_item_t quant_item;
  /* verilator lint_on UNUSEDSIGNAL */

  assign quant_item = item_table[quant_meta.meta.seq];

  cit_kvq_pack #(
      .SEQ_W(KVQ_SEQ_W),
      .DEPTH(WRITE_DEPTH)
  ) u_pack (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (quant_out_valid && (quant_item.kind != KVQ_V)),
      .in_key        (quant_item.kind == KVQ_K),
      .in_code       (quant_code),
      .in_row        (quant_meta.meta.row),
      .in_block      (quant_meta.meta.block),
      .in_group_last (quant_meta.group_last),
      .in_group_shift(quant_item.group_shift),
      .in_scale      (quant_meta.scale),
      .in_seq        (quant_meta.meta.seq),
      .in_last       (quant_meta.meta.last),
      .in_dest       (quant_item.dest_base),
      .in_dest_upper (quant_item.dest_upper),
      .out_valid     (pack_valid),
      .out_req       (pack_req),
      .out_last      (pack_last),
      .out_seq       (pack_seq),
      .out_ready     (pack_ready),
      .out_count     (write_count)
  );

  // V ROWS
  assign v_row_valid = quant_out_valid && (quant_item.kind == KVQ_V);
  assign v_row = quant_meta.meta.row;
  assign v_block = quant_meta.meta.block;
  assign v_last = quant_meta.meta.last;
  assign v_seq = quant_meta.meta.seq;

  always_comb begin
    for (int lane = 0; lane < KVQ_BLOCK_LANES; lane++) begin
      v_code[lane] = quant_code[lane][3:0];
    end
  end

endmodule
