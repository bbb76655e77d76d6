// Online group quantizer: staged BF16 Q, K and V tiles to INT4 and INT8 slots with BF16 scales.
module cit_kvq
  import cit_pkg::*;
  import cit_fp_pkg::*;
  import cit_kvq_pkg::*;
#(
    parameter int unsigned READ_LATENCY = GBUF_RD_LATENCY
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // Work from the STMU
    input  logic                            stmu_kvq_work_valid,
    input  kvq_work_t                       stmu_kvq_work,
    output logic                            kvq_stmu_work_ready,
    output logic                            kvq_stmu_done_valid,
    output kvq_done_t                       kvq_stmu_done,
    // Landing snoop
    input  logic                            dma_kvq_land_valid,
    input  gbuf_wr_req_t                    dma_kvq_land,
    // Global buffer
    output logic                            kvq_gbuf_rd_valid,
    output gbuf_rd_req_t                    kvq_gbuf_rd_req,
    input  logic                            gbuf_kvq_rd_ready,
    input  logic                            gbuf_kvq_rdata_valid,
    input  gbuf_word_t                      gbuf_kvq_rdata,
    output logic                            kvq_gbuf_wr_valid,
    output gbuf_wr_req_t                    kvq_gbuf_wr_req,
    input  logic                            gbuf_kvq_wr_ready,
    output logic                            kvq_gbuf_dec_valid,
    output slot_ref_t                       kvq_gbuf_dec,
    input  logic                            gbuf_kvq_dec_ready,
    // Non-finite input seen, by job tag
    output logic         [NUM_JOB_TAGS-1:0] kvq_cmd_nonfinite,
    // Abort drain by job tag
    input  logic         [NUM_JOB_TAGS-1:0] cmd_unit_drain,
    output logic         [NUM_JOB_TAGS-1:0] kvq_stmu_drained
);

  // SIZES
  // The input queue covers the reads in flight, the row max-abs path and one group of words,
  // and leaves room for V words read ahead of their first inverse entries.
  localparam int unsigned MAXABS_LATENCY = 2 + FP_MUL_LATENCY + 1 + RECIP_LATENCY + 1;
  localparam int unsigned GROUP_WORDS = STAGE_ROW_WORDS;
  localparam int unsigned V_LEAD_WORDS = 17;
  // The read credit also covers the words inside the rotation.
  localparam int unsigned ROTATE_LATENCY = 23;
  localparam int unsigned DATA_DEPTH = READ_LATENCY + MAXABS_LATENCY + GROUP_WORDS + V_LEAD_WORDS +
      ROTATE_LATENCY;
  // A scale waits in its queue for the last word of its group, and groups are two words or more.
  localparam int unsigned SCALE_DEPTH = DATA_DEPTH / 2 + 8;
  localparam int unsigned DATA_COUNT_W = $clog2(DATA_DEPTH + 3);

  // WORK QUEUE, LANDING SNOOP AND DRAIN
  logic [NUM_STAGE_SLOTS-1:0][KVQ_BEAT_COUNT_W-1:0] landed_count;
  logic [KVQ_STAGE_SEL_W-1:0] vbound_slot;
  logic [2:0] vbound_block;
  kvq_bound_t [1:0][15:0] vbound_pair;
  logic prep_start;
  logic prep_start_bank;
  logic vscale_busy;
  logic bank_release_valid;
  logic bank_release;
  logic prep_valid;
  kvq_work_t prep_work;
  logic prep_bank;
  logic prep_take;
  logic main_valid;
  kvq_work_t main_work;
  logic main_bank;
  logic main_read_first;
  logic read_handshake;
  logic main_drop;
  logic dec_room;
  logic item_dec_valid;
  kvq_dec_entry_t item_dec;
  kvq_item_table_t item_table;
  kvq_seq_t issue_seq;
  kvq_seq_t done_seq;

  cit_kvq_work u_work (
      .clk                (clk),
      .rst_n              (rst_n),
      .stmu_kvq_work_valid(stmu_kvq_work_valid),
      .stmu_kvq_work      (stmu_kvq_work),
      .kvq_stmu_work_ready(kvq_stmu_work_ready),
      .dma_kvq_land_valid (dma_kvq_land_valid),
      .dma_kvq_land       (dma_kvq_land),
      .landed_count       (landed_count),
      .bound_slot         (vbound_slot),
      .bound_block        (vbound_block),
      .bound_pair         (vbound_pair),
      .prep_start         (prep_start),
      .prep_start_bank    (prep_start_bank),
      .vscale_busy        (vscale_busy),
      .bank_release_valid (bank_release_valid),
      .bank_release       (bank_release),
      .prep_valid         (prep_valid),
      .prep_work          (prep_work),
      .prep_bank          (prep_bank),
      .prep_take          (prep_take),
      .main_valid         (main_valid),
      .main_work          (main_work),
      .main_bank          (main_bank),
      .main_read_first    (main_read_first),
      .read_handshake     (read_handshake),
      .main_drop          (main_drop),
      .dec_room           (dec_room),
      .item_dec_valid     (item_dec_valid),
      .item_dec           (item_dec),
      .kvq_gbuf_dec_valid (kvq_gbuf_dec_valid),
      .kvq_gbuf_dec       (kvq_gbuf_dec),
      .gbuf_kvq_dec_ready (gbuf_kvq_dec_ready),
      .item_table         (item_table),
      .issue_seq          (issue_seq),
      .done_seq           (done_seq),
      .cmd_unit_drain     (cmd_unit_drain),
      .kvq_stmu_drained   (kvq_stmu_drained)
  );

  // V MIDDLE AND SCALE PREPARATION
  logic [KVQ_V_BANKS-1:0][KVQ_V_ENTRY_W-1:0] prepared;
  logic inverse_read;
  logic [4:0] inverse_address;
  fp32_t [KVQ_BLOCK_LANES-1:0] inverse_data;
  bf16_t [KVQ_BLOCK_LANES-1:0] middle_data;
  logic vstore_read;
  logic [5:0] vstore_address;
  gbuf_word_t vstore_data;

  cit_kvq_vscale u_vscale (
      .clk             (clk),
      .rst_n           (rst_n),
      .start_valid     (prep_start),
      .start_slot      (prep_work.stage_slot[KVQ_STAGE_SEL_W-1:0]),
      .start_half_valid(prep_work.half_valid),
      .start_one_group (prep_work.group != GROUP_32),
      .start_bank      (prep_start_bank),
      .busy            (vscale_busy),
      .prepared        (prepared),
      .bound_slot      (vbound_slot),
      .bound_block     (vbound_block),
      .bound_pair      (vbound_pair),
      .inverse_read    (inverse_read),
      .inverse_address (inverse_address),
      .inverse_data    (inverse_data),
      .middle_data     (middle_data),
      .store_read      (vstore_read),
      .store_address   (vstore_address),
      .store_data      (vstore_data)
  );

  // READ SEQUENCER
  logic [DATA_COUNT_W-1:0] data_count;
  logic [KVQ_ITEMS-1:0] item_head_dim_128;
  logic mask_push;
  kvq_data_entry_t mask_push_entry;
  logic [NUM_JOB_TAGS-1:0] read_nonfinite;
  logic data_push;
  kvq_data_entry_t data_push_entry;
  logic [NUM_JOB_TAGS-1:0] rotate_nonfinite;
  logic turn_done;

  cit_kvq_read #(
      .READ_LATENCY(READ_LATENCY),
      .DATA_DEPTH  (DATA_DEPTH)
  ) u_read (
      .clk              (clk),
      .rst_n            (rst_n),
      .prep_valid       (prep_valid),
      .prep_work        (prep_work),
      .prep_bank        (prep_bank),
      .prep_take        (prep_take),
      .landed_count     (landed_count),
      .main_valid       (main_valid),
      .main_work        (main_work),
      .main_bank        (main_bank),
      .main_read_first  (main_read_first),
      .read_handshake   (read_handshake),
      .main_drop        (main_drop),
      .dec_room         (dec_room),
      .item_table       (item_table),
      .item_head_dim_128(item_head_dim_128),
      .issue_seq        (issue_seq),
      .done_seq         (done_seq),
      .turn_done        (turn_done),
      .kvq_gbuf_rd_valid(kvq_gbuf_rd_valid),
      .kvq_gbuf_rd_req  (kvq_gbuf_rd_req),
      .gbuf_kvq_rd_ready(gbuf_kvq_rd_ready),
      .gbuf_kvq_rdata   (gbuf_kvq_rdata),
      .data_count       (data_count),
      .data_push        (data_push),
      .mask_push        (mask_push),
      .mask_push_entry  (mask_push_entry),
      .item_dec_valid   (item_dec_valid),
      .item_dec         (item_dec),
      .read_nonfinite   (read_nonfinite)
  );

  // ROTATION OF Q AND K
  cit_kvq_rotate #(
      .LATENCY(ROTATE_LATENCY)
  ) u_rotate (
      .clk              (clk),
      .rst_n            (rst_n),
      .item_table       (item_table),
      .item_head_dim_128(item_head_dim_128),
      .in_valid         (mask_push),
      .in_entry         (mask_push_entry),
      .out_valid        (data_push),
      .out_entry        (data_push_entry),
      .out_nonfinite    (rotate_nonfinite)
  );

  assign kvq_cmd_nonfinite = read_nonfinite | rotate_nonfinite;

  // MAX-ABS PATH AND INPUT QUEUE
  logic quant_room;
  logic word_valid;
  kvq_data_entry_t word;
  kvq_scale_entry_t word_scale;
  logic word_group_last;
  logic word_is_v;
  logic word_is_k;

  cit_kvq_match #(
      .DATA_DEPTH (DATA_DEPTH),
      .SCALE_DEPTH(SCALE_DEPTH)
  ) u_match (
      .clk            (clk),
      .rst_n          (rst_n),
      .item_table     (item_table),
      .data_push      (data_push),
      .data_push_entry(data_push_entry),
      .data_count     (data_count),
      .prepared       (prepared),
      .inverse_read   (inverse_read),
      .inverse_address(inverse_address),
      .quant_room     (quant_room),
      .word_valid     (word_valid),
      .word           (word),
      .word_scale     (word_scale),
      .word_group_last(word_group_last),
      .word_is_v      (word_is_v),
      .word_is_k      (word_is_k)
  );

  // QUANTIZER AND PACKING
  logic v_row_valid;
  logic [5:0] v_row;
  logic [2:0] v_block;
  logic [KVQ_BLOCK_LANES-1:0][3:0] v_code;
  logic v_last;
  kvq_seq_t v_seq;
  logic pack_valid;
  gbuf_wr_req_t pack_req;
  logic pack_last;
  kvq_seq_t pack_seq;
  logic pack_ready;

  cit_kvq_quant u_quant (
      .clk            (clk),
      .rst_n          (rst_n),
      .item_table     (item_table),
      .quant_room     (quant_room),
      .word_valid     (word_valid),
      .word           (word),
      .word_scale     (word_scale),
      .word_group_last(word_group_last),
      .word_is_v      (word_is_v),
      .word_is_k      (word_is_k),
      .inverse_data   (inverse_data),
      .middle_data    (middle_data),
      .v_row_valid    (v_row_valid),
      .v_row          (v_row),
      .v_block        (v_block),
      .v_code         (v_code),
      .v_last         (v_last),
      .v_seq          (v_seq),
      .pack_valid     (pack_valid),
      .pack_req       (pack_req),
      .pack_last      (pack_last),
      .pack_seq       (pack_seq),
      .pack_ready     (pack_ready)
  );

  // CORNER TURN AND WRITE ARBITER
  cit_kvq_write u_write (
      .clk                (clk),
      .rst_n              (rst_n),
      .item_table         (item_table),
      .v_row_valid        (v_row_valid),
      .v_row              (v_row),
      .v_block            (v_block),
      .v_code             (v_code),
      .v_last             (v_last),
      .v_seq              (v_seq),
      .store_read         (vstore_read),
      .store_address      (vstore_address),
      .store_data         (vstore_data),
      .bank_release_valid (bank_release_valid),
      .bank_release       (bank_release),
      .turn_done          (turn_done),
      .pack_valid         (pack_valid),
      .pack_req           (pack_req),
      .pack_last          (pack_last),
      .pack_seq           (pack_seq),
      .pack_ready         (pack_ready),
      .kvq_gbuf_wr_valid  (kvq_gbuf_wr_valid),
      .kvq_gbuf_wr_req    (kvq_gbuf_wr_req),
      .gbuf_kvq_wr_ready  (gbuf_kvq_wr_ready),
      .kvq_stmu_done_valid(kvq_stmu_done_valid),
      .kvq_stmu_done      (kvq_stmu_done),
      .done_seq           (done_seq),
      .cmd_unit_drain     (cmd_unit_drain)
  );

endmodule
