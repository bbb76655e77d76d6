// Row max-abs path for Q and K, and the input queue that holds each word until its scale is known.
module cit_kvq_match
  import cit_pkg::*;
  import cit_kvq_pkg::*;
#(
    parameter  int unsigned DATA_DEPTH   = 48,
    parameter  int unsigned SCALE_DEPTH  = 32,
    localparam int unsigned DATA_COUNT_W = $clog2(DATA_DEPTH + 3)
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  kvq_item_table_t                                        item_table,
    // Masked words
    input  logic                                                   data_push,
    input  kvq_data_entry_t                                        data_push_entry,
    output logic             [DATA_COUNT_W-1:0]                    data_count,
    // V inverse entries ready per store, and their read port
    input  logic             [ KVQ_V_BANKS-1:0][KVQ_V_ENTRY_W-1:0] prepared,
    output logic                                                   inverse_read,
    output logic             [             4:0]                    inverse_address,
    // Words leaving for the quantizer lanes
    input  logic                                                   quant_room,
    output logic                                                   word_valid,
    output kvq_data_entry_t                                        word,
    output kvq_scale_entry_t                                       word_scale,
    output logic                                                   word_group_last,
    output logic                                                   word_is_v,
    output logic                                                   word_is_k
);

  localparam int unsigned SCALE_COUNT_W = $clog2(SCALE_DEPTH + 1);

  // ROW MAX-ABS PATH
  // Each pipeline point reads only some fields of its item.
  /* verilator lint_off UNUSEDSIGNAL */
  kvq_item_t push_item;
  kvq_item_t head_item;
  // The credit of the read sequencer bounds the scale queue, so its ready and fill are only
  // checked.
  logic scale_push_ready;
  logic [SCALE_COUNT_W-1:0] scale_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic scale_push_valid;
  kvq_scale_entry_t scale_push;
  logic scale_pop_valid;
  logic scale_pop_ready;

  assign push_item = item_table[data_push_entry.meta.seq];

  cit_kvq_rowmax u_rowmax (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (data_push && (push_item.kind != KVQ_V)),
      .in_data       (data_push_entry.data),
      .in_block      (data_push_entry.meta.block),
      .in_group_shift(push_item.group_shift),
      .in_key        (push_item.kind == KVQ_K),
      .out_valid     (scale_push_valid),
      .out_scale     (scale_push.scale),
      .out_inverse   (scale_push.inverse)
  );

  cit_fifo_ram #(
      .WIDTH        ($bits(kvq_scale_entry_t)),
      .DEPTH        (SCALE_DEPTH),
      .FLOP_MAX_BITS(0)
  ) u_scale_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(scale_push_valid),
      .push_ready(scale_push_ready),
      .push_data (scale_push),
      .pop_valid (scale_pop_valid),
      .pop_ready (scale_pop_ready),
      .pop_data  (word_scale),
      .count     (scale_count)
  );

  // INPUT QUEUE
  logic data_pop_valid;
  logic [4:0] head_entry;
  logic inverse_ready;

  cit_kvq_wordq #(
      .WIDTH($bits(kvq_data_entry_t)),
      .DEPTH(DATA_DEPTH)
  ) u_data_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(data_push),
      .push_data (data_push_entry),
      .pop_valid (data_pop_valid),
      .pop_ready (word_valid),
      .pop_data  (word),
      .count     (data_count)
  );

  // A V word leaves once the inverse entry of its key group and block has been written.
  assign head_item = item_table[word.meta.seq];
  assign word_is_v = head_item.kind == KVQ_V;
  assign word_is_k = head_item.kind == KVQ_K;
  assign word_group_last = kvq_group_last(word.meta.block, head_item.group_shift);
  assign head_entry = {1'b0, !head_item.one_key_group && word.meta.row[5], word.meta.block};
  assign inverse_ready = prepared[head_item.v_bank] > KVQ_V_ENTRY_W'(head_entry);

  assign word_valid = data_pop_valid && quant_room && (word_is_v ? inverse_ready : scale_pop_valid);
  assign scale_pop_ready = word_valid && !word_is_v && word_group_last;
  assign inverse_read = word_valid && word_is_v;
  assign inverse_address = {head_item.v_bank, head_entry[3:0]};

endmodule
