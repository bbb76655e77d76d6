// Q and K packing: quantized lanes into row words, scales into four-row words, and the write queue.
module cit_kvq_pack
  import cit_pkg::*;
#(
    parameter  int unsigned SEQ_W   = 3,
    parameter  int unsigned DEPTH   = 14,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            in_valid,
    input  logic                            in_key,          // K (INT8) rather than Q (INT4)
    input  logic         [       15:0][7:0] in_code,
    input  logic         [        5:0]      in_row,
    input  logic         [        2:0]      in_block,
    input  logic                            in_group_last,
    input  logic         [        1:0]      in_group_shift,
    input  bf16_t                           in_scale,
    input  logic         [  SEQ_W-1:0]      in_seq,
    input  logic                            in_last,         // last word of the item
    input  gbuf_addr_t                      in_dest,
    input  logic                            in_dest_upper,   // Q rows 64..127
    output logic                            out_valid,
    output gbuf_wr_req_t                    out_req,
    output logic                            out_last,
    output logic         [  SEQ_W-1:0]      out_seq,
    input  logic                            out_ready,
    output logic         [COUNT_W-1:0]      out_count
);

  localparam int unsigned BLOCK_LANES = 16;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic             last;
    gbuf_wr_req_t     req;
  } write_entry_t;

  // ROW WORDS
  logic [6:0] q_row;
  gbuf_word_t pack_q;
  gbuf_word_t pack_next;
  logic pack_push;
  gbuf_addr_t pack_address;

  assign q_row = {in_dest_upper, in_row};

  always_comb begin
    pack_next = pack_q;
    if (in_key) begin
      for (int lane = 0; lane < BLOCK_LANES; lane++) begin
        pack_next[128*in_block[0]+8*lane+:8] = in_code[lane];
      end
      pack_push = in_valid && in_block[0];
      pack_address = in_dest + gbuf_addr_t'({in_row, in_block[2:1]});
    end else begin
      for (int lane = 0; lane < BLOCK_LANES; lane++) begin
        pack_next[64*in_block[1:0]+4*lane+:4] = in_code[lane][3:0];
      end
      pack_push = in_valid && (in_block[1:0] == 2'd3);
      pack_address = in_dest + gbuf_addr_t'({q_row, in_block[2]});
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      pack_q <= pack_next;
    end
  end

  // SCALE WORDS
  // Scale words collect four rows; fields of absent groups stay 0.
  logic [3:0][3:0][15:0] scale_word_q;  // [row in word][group]
  logic [3:0][3:0][15:0] scale_word_next;
  logic scale_word_done;
  logic scale_pending_q;
  write_entry_t scale_entry_q;
  logic [1:0] group;

  assign group = 2'(in_block >> in_group_shift);

  always_comb begin
    scale_word_next = scale_word_q;
    if (in_group_last) begin
      scale_word_next[in_row[1:0]][group] = in_scale;
    end
  end

  assign scale_word_done = in_valid && (in_row[1:0] == 2'd3) && (in_block == 3'd7);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_word_q <= '0;
      scale_pending_q <= 1'b0;
      scale_entry_q <= '0;
    end else begin
      if (scale_word_done) begin
        scale_word_q <= '0;
      end else if (in_valid) begin
        scale_word_q <= scale_word_next;
      end
      scale_pending_q <= scale_word_done;
      if (scale_word_done) begin
        scale_entry_q.seq <= in_seq;
        scale_entry_q.last <= in_last;
        scale_entry_q.req.data <= scale_word_next;
        scale_entry_q.req.addr <= in_dest + (in_key ?
            gbuf_addr_t'(K_SCALE_OFFSET) + gbuf_addr_t'(in_row[5:2]) :
            gbuf_addr_t'(Q_SCALE_OFFSET) + gbuf_addr_t'(q_row[6:2]));
      end
    end
  end

  // WRITE QUEUE
  // A data word is pushed only on an odd block, so the scale word pushed in
  // the cycle after block 7 never meets one.
  write_entry_t write_push;
  logic write_push_valid;
  // The caller's credit keeps the queue from filling; the checker reads push_ready.
  /* verilator lint_off UNUSEDSIGNAL */
  logic write_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  write_entry_t write_head;

  assign write_push_valid = scale_pending_q || pack_push;
  assign write_push = scale_pending_q ? scale_entry_q : '{
          seq: in_seq,
          last: 1'b0,
          req: '{addr: pack_address, data: pack_next}
      };

  cit_fifo_ram #(
      .WIDTH        ($bits(write_entry_t)),
      .DEPTH        (DEPTH),
      .FLOP_MAX_BITS(0)
  ) u_write_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(write_push_valid),
      .push_ready(write_push_ready),
      .push_data (write_push),
      .pop_valid (out_valid),
      .pop_ready (out_ready),
      .pop_data  (write_head),
      .count     (out_count)
  );

  assign out_req  = write_head.req;
  assign out_last = write_head.last;
  assign out_seq  = write_head.seq;

endmodule
