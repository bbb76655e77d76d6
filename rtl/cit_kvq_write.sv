// Quantizer write side: V corner turn, write arbiter and done messages in work order.
module cit_kvq_write
  import cit_pkg::*;
  import cit_kvq_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  kvq_item_table_t                            item_table,
    // Quantized V rows
    input  logic                                       v_row_valid,
    input  logic            [                5:0]      v_row,
    input  logic            [                2:0]      v_block,
    input  logic            [KVQ_BLOCK_LANES-1:0][3:0] v_code,
    input  logic                                       v_last,
    input  kvq_seq_t                                   v_seq,
    // V scale and middle words
    output logic                                       store_read,
    output logic            [                5:0]      store_address,
    input  gbuf_word_t                                 store_data,
    output logic                                       bank_release_valid,
    output logic                                       bank_release,
    output logic                                       turn_done,
    // Packed Q and K writes
    input  logic                                       pack_valid,
    input  gbuf_wr_req_t                               pack_req,
    input  logic                                       pack_last,
    input  kvq_seq_t                                   pack_seq,
    output logic                                       pack_ready,
    // Global buffer writes
    output logic                                       kvq_gbuf_wr_valid,
    output gbuf_wr_req_t                               kvq_gbuf_wr_req,
    input  logic                                       gbuf_kvq_wr_ready,
    // Done messages
    output logic                                       kvq_stmu_done_valid,
    output kvq_done_t                                  kvq_stmu_done,
    output kvq_seq_t                                   done_seq,
    input  logic            [   NUM_JOB_TAGS-1:0]      cmd_unit_drain
);

  // V CORNER TURN
  // Each pipeline point reads only some fields of its item.
  /* verilator lint_off UNUSEDSIGNAL */
  kvq_item_t v_item;
  kvq_item_t write_item;
  /* verilator lint_on UNUSEDSIGNAL */
  logic turn_valid;
  gbuf_wr_req_t turn_req;
  logic turn_last;
  kvq_seq_t turn_seq;
  logic turn_ready;

  assign v_item = item_table[v_seq];

  cit_kvq_turn #(
      .SEQ_W(KVQ_SEQ_W)
  ) u_turn (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (v_row_valid),
      .in_row        (v_row),
      .in_block      (v_block),
      .in_code       (v_code),
      .in_last       (v_last),
      .in_dest       (v_item.dest_base),
      .in_seq        (v_seq),
      .in_bank       (v_item.v_bank),
      .store_read    (store_read),
      .store_address (store_address),
      .store_data    (store_data),
      .out_valid     (turn_valid),
      .out_req       (turn_req),
      .out_last      (turn_last),
      .out_seq       (turn_seq),
      .out_ready     (turn_ready),
      .drain_done    (turn_done),
      .store_released(bank_release_valid)
  );

  assign bank_release = store_address[5];

  // WRITE ARBITER
  // The last write of an item waits for its turn in work order, so done messages leave in
  // order. Otherwise the packed queue goes first and the corner turn takes the other cycles.
  // Alternating would let the packed queue fill while a V item drains its 160 words, because
  // K writes come at 17 in 32 cycles, and the lanes would then stall the reads. The packed
  // writes leave the turn at least 15 cycles in 32, so a V item still drains well within the
  // reads of the item after it.
  logic pack_eligible;
  logic turn_eligible;
  logic select_turn;
  logic hold_q;
  logic hold_select_turn_q;
  logic write_handshake;
  logic write_is_last;
  kvq_seq_t write_seq;
  logic write_offer;
  logic write_drop;
  logic done_handshake;

  assign pack_eligible = pack_valid && (!pack_last || (pack_seq == done_seq));
  assign turn_eligible = turn_valid && (!turn_last || (turn_seq == done_seq));
  assign select_turn = hold_q ? hold_select_turn_q : (turn_eligible && !pack_eligible);

  // A write of a draining tag is consumed without a write, unless it was already offered and
  // stalled, which the handshake rule holds to completion.
  assign write_offer = hold_q || pack_eligible || turn_eligible;
  assign write_item = item_table[write_seq];
  assign write_drop = write_offer && !hold_q && cmd_unit_drain[write_item.tag];
  assign kvq_gbuf_wr_valid = write_offer && !write_drop;
  assign kvq_gbuf_wr_req = select_turn ? turn_req : pack_req;
  assign write_handshake = (kvq_gbuf_wr_valid && gbuf_kvq_wr_ready) || write_drop;
  assign turn_ready = write_handshake && select_turn;
  assign pack_ready = write_handshake && !select_turn;
  assign write_is_last = select_turn ? turn_last : pack_last;
  assign write_seq = select_turn ? turn_seq : pack_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
      hold_select_turn_q <= 1'b0;
    end else begin
      hold_q <= kvq_gbuf_wr_valid && !gbuf_kvq_wr_ready;
      hold_select_turn_q <= select_turn;
    end
  end

  // DONE
  assign done_handshake = write_handshake && write_is_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kvq_stmu_done_valid <= 1'b0;
      kvq_stmu_done <= '0;
      done_seq <= '0;
    end else begin
      kvq_stmu_done_valid <= done_handshake && !cmd_unit_drain[write_item.tag];
      if (done_handshake) begin
        kvq_stmu_done <= '{
            tag: write_item.tag,
            kind: write_item.kind,
            dest_slot: write_item.dest_slot
        };
        done_seq <= done_seq + 1'b1;
      end
    end
  end

endmodule
