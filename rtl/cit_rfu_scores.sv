// QK score buffers of the RFU with their running tile max and key mask.
module cit_rfu_scores
  import cit_pkg::*;
  import cit_fp_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    // QK results, one key per beat
    input  logic                             qk_beat,
    input  mac_side_t                        side,
    input  logic      [NUM_DPUS*2-1:0][31:0] result_word,
    // buffer being prepared, and the buffer under exp released once its last chunk is read
    input  logic                             view_buf,
    input  logic                             run_buf,
    input  logic                             run_release,
    input  logic                             chunk_read,
    input  logic      [           1:0]       chunk_index,
    input  logic      [           3:0]       chunk_entry,
    output logic      [           1:0]       full,
    output mac_side_t                        view_side,
    output mac_side_t [           1:0]       buffer_side,
    output logic      [NUM_DPUS*2-1:0][31:0] view_tile_max,
    output logic      [ TILE_KEYS-1:0]       view_key_valid,
    output logic      [          15:0][31:0] chunk_scores     // keys of the chunk
);

  localparam int unsigned ENTRIES = NUM_DPUS * 2;
  localparam int unsigned CHUNK_KEYS = 16;
  localparam int unsigned CHUNKS = TILE_KEYS / CHUNK_KEYS;
  localparam int unsigned CHUNK_W = $clog2(CHUNKS);
  localparam int unsigned SCORE_BUF_W = $clog2(RFU_SCORE_BUFS);

  // FILL STATE
  logic                      fill_buf_q;
  logic      [          1:0] fill_started_q;
  logic      [          1:0] full_q;
  fp32_t                     fill_max_q      [2] [ENTRIES];
  logic      [TILE_KEYS-1:0] fill_key_valid_q[2];
  mac_side_t                 fill_side_q     [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_buf_q     <= 1'b0;
      fill_started_q <= '0;
      full_q         <= '0;
    end else begin
      if (qk_beat) begin
        fill_started_q[fill_buf_q] <= !side.last_beat;
        if (side.last_beat) begin
          full_q[fill_buf_q] <= 1'b1;
          fill_buf_q <= !fill_buf_q;
        end
      end
      if (run_release) begin
        full_q[run_buf] <= 1'b0;
      end
    end
  end

  // Running tile max over valid keys, per row half
  always_ff @(posedge clk) begin
    if (qk_beat) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (!fill_started_q[fill_buf_q]) begin
          fill_max_q[fill_buf_q][entry] <= side.key_valid ? result_word[entry] : FP32_NEG_INF;
        end else if (side.key_valid) begin
          fill_max_q[fill_buf_q][entry] <=
              fp32_max(fill_max_q[fill_buf_q][entry], result_word[entry]);
        end
      end
      fill_key_valid_q[fill_buf_q][side.index] <= side.key_valid;
      fill_side_q[fill_buf_q] <= side;
    end
  end

  assign full           = full_q;
  assign view_side      = fill_side_q[view_buf];
  assign buffer_side[0] = fill_side_q[0];
  assign buffer_side[1] = fill_side_q[1];
  assign view_key_valid = fill_key_valid_q[view_buf];

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      view_tile_max[entry] = fill_max_q[view_buf][entry];
    end
  end

  // SCORE BANKS
  // Entry e of key pair p of a chunk sits in bank (e + p) mod 8 at {buffer, chunk, e}. The late
  // write of entries 8..15 comes ahead of the first read of the buffer.
  cit_pair_bank #(
      .GROUP_W(SCORE_BUF_W + CHUNK_W)
  ) u_pairs (
      .clk        (clk),
      .rst_n      (rst_n),
      .fill_valid (qk_beat),
      .fill_odd   (side.index[0]),
      .fill_group ({fill_buf_q, side.index[5:4]}),
      .fill_pair  (side.index[3:1]),
      .fill_values(result_word),
      .read_valid (chunk_read),
      .read_group ({run_buf, chunk_index}),
      .read_slot  (chunk_entry),
      .read_values(chunk_scores)
  );

endmodule
