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
  localparam int unsigned NUM_BANKS = CHUNK_KEYS / 2;  // one bank word holds a key pair
  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int unsigned SCORE_DEPTH = RFU_SCORE_BUFS * CHUNKS * ENTRIES;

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
  // A bank word holds one entry's scores of an even key and the odd key after it. Entry e of
  // key pair p of a chunk sits in bank (e + p) mod 8, so the write of a key pair's entries
  // 0..7, that of entries 8..15 and the read of one entry's chunk each touch every bank once.
  // The even key waits in a register for its pair, and entries 8..15 of a pair are written in
  // the cycle after the odd key, which is still ahead of the first read of the buffer.
  typedef logic [1:0][31:0] pair_word_t;  // [odd key][even key]
  typedef logic [CHUNK_KEYS-1:0][31:0] chunk_word_t;

  logic       [  ENTRIES-1:0][31:0] even_scores_q;
  logic                             lower_write;
  logic                             upper_write_q;
  logic       [ENTRIES/2-1:0][31:0] upper_odd_q;
  logic                             upper_buf_q;
  logic       [          1:0]       upper_chunk_q;
  logic       [   BANK_W-1:0]       upper_pair_q;
  logic                             write_buf;
  logic       [          1:0]       write_chunk;
  logic       [   BANK_W-1:0]       write_pair;
  pair_word_t [NUM_BANKS-1:0]       write_words;
  pair_word_t [NUM_BANKS-1:0]       bank_wdata;
  pair_word_t [NUM_BANKS-1:0]       bank_rdata;
  logic       [   BANK_W-1:0]       read_rotate_q;

  assign lower_write = qk_beat && side.index[0];

  always_ff @(posedge clk) begin
    if (qk_beat && !side.index[0]) begin
      even_scores_q <= result_word;
    end
    if (lower_write) begin
      upper_odd_q   <= result_word[ENTRIES-1:ENTRIES/2];
      upper_buf_q   <= fill_buf_q;
      upper_chunk_q <= side.index[5:4];
      upper_pair_q  <= side.index[3:1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upper_write_q <= 1'b0;
    end else begin
      upper_write_q <= lower_write;
    end
  end

  assign write_buf   = upper_write_q ? upper_buf_q : fill_buf_q;
  assign write_chunk = upper_write_q ? upper_chunk_q : side.index[5:4];
  assign write_pair  = upper_write_q ? upper_pair_q : side.index[3:1];

  always_comb begin
    for (int entry = 0; entry < NUM_BANKS; entry++) begin
      if (upper_write_q) begin
        write_words[entry] = {upper_odd_q[entry], even_scores_q[NUM_BANKS+entry]};
      end else begin
        write_words[entry] = {result_word[entry], even_scores_q[entry]};
      end
    end
  end

  assign bank_wdata = (write_words << (64 * write_pair)) |
      (write_words >> (64 * (NUM_BANKS - 32'(write_pair))));

  always_ff @(posedge clk) begin
    if (chunk_read) begin
      read_rotate_q <= chunk_entry[BANK_W-1:0];
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic [BANK_W-1:0] write_entry;  // entry inside the written half

    assign write_entry = BANK_W'(bank) - write_pair;

    cit_ram_1r1w #(
        .DEPTH(SCORE_DEPTH),
        .WIDTH($bits(pair_word_t))
    ) u_score_ram (
        .clk(clk),
        .re(chunk_read),
        .raddr({run_buf, chunk_index, chunk_entry}),
        .rdata(bank_rdata[bank]),
        .we(lower_write || upper_write_q),
        .waddr({write_buf, write_chunk, upper_write_q, write_entry}),
        .wdata(bank_wdata[bank])
    );
  end

  // Key pair p of the chunk comes from bank (e + p) mod 8.
  assign chunk_scores = chunk_word_t'({bank_rdata, bank_rdata} >> (64 * read_rotate_q));

endmodule
