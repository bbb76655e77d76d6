// V corner turn: key rows in, lane-major words and the V scale and middle words out.
module cit_kvq_turn
  import cit_pkg::*;
#(
    parameter int unsigned SEQ_W = 3
) (
    input logic clk,
    input logic rst_n,
    // Quantized key rows, 16 lanes per beat
    input logic in_valid,
    input logic [5:0] in_row,
    input logic [2:0] in_block,
    input logic [15:0][3:0] in_code,
    input logic in_last,
    input gbuf_addr_t in_dest,
    input logic [SEQ_W-1:0] in_seq,
    input logic in_bank,  // scale store of the item
    // Scale and middle words, entry {store, middle, word}
    output logic store_read,
    output logic [5:0] store_address,
    input gbuf_word_t store_data,
    // Write stream
    output logic out_valid,
    output gbuf_wr_req_t out_req,
    output logic out_last,
    output logic [SEQ_W-1:0] out_seq,
    input logic out_ready,
    output logic drain_done,  // last bank read of the item
    output logic store_released  // scale and middle words read, the store may be rewritten
);

  localparam int unsigned BANKS = 16;
  localparam int unsigned BANK_DEPTH = LANES;
  localparam int unsigned SEGMENT_W = 16;  // four INT4 keys of one lane
  localparam int unsigned SCALE_WORDS = 16;
  localparam int unsigned MIDDLE_WORDS = 16;
  localparam int unsigned STORE_WORDS = SCALE_WORDS + MIDDLE_WORDS;
  localparam int unsigned DRAIN_STEPS = STORE_WORDS + LANES;
  localparam int unsigned DRAIN_W = $clog2(DRAIN_STEPS);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic             last;
    gbuf_wr_req_t     req;
  } turn_out_t;

  // ROW HOLD
  // Four keys of a lane are gathered before a bank write, so every bank
  // entry is written whole and no write mask is needed.
  logic [7:0][2:0][15:0][3:0] hold_q;  // [block][key in segment][lane]
  logic segment_complete;

  assign segment_complete = in_row[1:0] == 2'd3;

  always_ff @(posedge clk) begin
    if (in_valid && !segment_complete) begin
      hold_q[in_block][in_row[1:0]] <= in_code;
    end
  end

  // BANK WRITE
  // Lane j of segment s goes to bank (s + j) mod 16 at address lane, so a
  // row beat hits every bank once and a lane read hits every bank once.
  logic [BANKS-1:0][SEGMENT_W-1:0] segment_by_lane;
  logic [BANKS-1:0][SEGMENT_W-1:0] segment_by_bank;
  logic [BANKS-1:0][6:0] write_address;
  logic [3:0] segment_index;

  assign segment_index = in_row[5:2];

  always_comb begin
    for (int lane = 0; lane < BANKS; lane++) begin
      segment_by_lane[lane] = {
        in_code[lane],
        hold_q[in_block][2][lane],
        hold_q[in_block][1][lane],
        hold_q[in_block][0][lane]
      };
    end
    segment_by_bank = (segment_by_lane << (SEGMENT_W * segment_index)) |
        (segment_by_lane >> (SEGMENT_W * (BANKS - 32'(segment_index))));
    for (int bank = 0; bank < BANKS; bank++) begin
      write_address[bank] = {in_block, 4'(4'(bank) - segment_index)};
    end
  end

  // DRAIN CONTROL
  logic drain_active_q;
  logic [DRAIN_W-1:0] drain_step_q;
  gbuf_addr_t drain_dest_q;
  logic [SEQ_W-1:0] drain_seq_q;
  logic drain_bank_q;
  logic drain_issue;
  logic drain_issue_lane;
  logic [6:0] lane_step;
  logic fetch_valid_q;
  logic fetch_lane_q;
  logic fetch_last_q;
  logic [DRAIN_W-1:0] fetch_step_q;
  logic [OUT_COUNT_W-1:0] out_count;
  // The issue credit keeps the queue from filling, so push_ready is not read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign drain_issue = drain_active_q && ((32'(out_count) + 32'(fetch_valid_q)) < OUT_DEPTH);
  // Scale and middle words go first so the next V item can start its scales early.
  assign drain_issue_lane = drain_step_q >= DRAIN_W'(STORE_WORDS);
  assign lane_step = 7'(drain_step_q - DRAIN_W'(STORE_WORDS));
  assign drain_done = drain_issue && (drain_step_q == DRAIN_W'(DRAIN_STEPS - 1));
  assign store_released = store_read && (store_address[4:0] == 5'(STORE_WORDS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_active_q <= 1'b0;
      drain_step_q   <= '0;
      drain_dest_q   <= '0;
      drain_seq_q    <= '0;
      drain_bank_q   <= 1'b0;
    end else begin
      if (in_valid && in_last) begin
        drain_active_q <= 1'b1;
        drain_step_q   <= '0;
        drain_dest_q   <= in_dest;
        drain_seq_q    <= in_seq;
        drain_bank_q   <= in_bank;
      end else if (drain_issue) begin
        drain_step_q <= drain_step_q + 1'b1;
        if (drain_step_q == DRAIN_W'(DRAIN_STEPS - 1)) begin
          drain_active_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_q <= 1'b0;
    end else begin
      fetch_valid_q <= drain_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (drain_issue) begin
      fetch_lane_q <= drain_issue_lane;
      fetch_last_q <= drain_step_q == DRAIN_W'(DRAIN_STEPS - 1);
      fetch_step_q <= drain_step_q;
    end
  end

  // BANKS
  // Every bank takes a write at its own address in a row beat, so banks cannot share a macro
  // word. Each bank sits on its own register file, three quarters of its width unused, because
  // that is still far smaller than 2,048 flops with their read multiplexer.
  logic [BANKS-1:0][SEGMENT_W-1:0] bank_data;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    cit_ram_1r1w #(
        .DEPTH        (BANK_DEPTH),
        .WIDTH        (SEGMENT_W),
        .FLOP_MAX_BITS(0)
    ) u_bank (
        .clk  (clk),
        .re   (drain_issue && drain_issue_lane),
        .raddr(lane_step),
        .rdata(bank_data[bank]),
        .we   (in_valid && segment_complete),
        .waddr(write_address[bank]),
        .wdata(segment_by_bank[bank])
    );
  end

  assign store_read    = drain_issue && !drain_issue_lane;
  assign store_address = {drain_bank_q, drain_step_q[4:0]};

  // LANE WORD
  logic [3:0] fetch_rotate;
  gbuf_word_t lane_word;
  turn_out_t push_entry;
  turn_out_t pop_entry;

  // Lane steps start at 32, so the low bits are the lane within its block.
  assign fetch_rotate = fetch_step_q[3:0];
  assign lane_word = (bank_data >> (SEGMENT_W * fetch_rotate)) |
      (bank_data << (SEGMENT_W * (BANKS - 32'(fetch_rotate))));

  always_comb begin
    push_entry.seq  = drain_seq_q;
    push_entry.last = fetch_last_q;
    if (fetch_lane_q) begin
      push_entry.req.addr = drain_dest_q + gbuf_addr_t'(V_OFFSET) +
          gbuf_addr_t'(DRAIN_W'(fetch_step_q - DRAIN_W'(STORE_WORDS)));
      push_entry.req.data = lane_word;
    end else if (fetch_step_q[4]) begin
      push_entry.req.addr = drain_dest_q + gbuf_addr_t'(V_MID_OFFSET) +
          gbuf_addr_t'(fetch_step_q[3:0]);
      push_entry.req.data = store_data;
    end else begin
      push_entry.req.addr = drain_dest_q + gbuf_addr_t'(V_SCALE_OFFSET) +
          gbuf_addr_t'(fetch_step_q[3:0]);
      push_entry.req.data = store_data;
    end
  end

  // OUTPUT QUEUE
  cit_fifo #(
      .WIDTH($bits(turn_out_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fetch_valid_q),
      .push_ready(out_push_ready),
      .push_data (push_entry),
      .pop_valid (out_valid),
      .pop_ready (out_ready),
      .pop_data  (pop_entry),
      .count     (out_count)
  );

  assign out_req  = pop_entry.req;
  assign out_last = pop_entry.last;
  assign out_seq  = pop_entry.seq;

endmodule
