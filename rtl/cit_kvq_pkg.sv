// Types shared by the quantizer's units.
package cit_kvq_pkg;
  import cit_pkg::*;

  // SIZES
  localparam int unsigned KVQ_SEQ_W = 3;
  localparam int unsigned KVQ_ITEMS = 1 << KVQ_SEQ_W;
  localparam int unsigned KVQ_BLOCK_LANES = 16;
  localparam int unsigned KVQ_TILE_WORDS = TILE_KEYS * STAGE_ROW_WORDS;  // 512 reads per item
  localparam int unsigned KVQ_STAGE_SEL_W = $clog2(NUM_STAGE_SLOTS);
  localparam int unsigned KVQ_BEAT_COUNT_W = 10;
  localparam int unsigned KVQ_V_BANKS = 2;  // V scale stores
  localparam int unsigned KVQ_V_ENTRIES = 16;  // inverse entries per store, {key group, block}
  localparam int unsigned KVQ_V_ENTRY_W = $clog2(KVQ_V_ENTRIES + 1);

  typedef logic [KVQ_SEQ_W-1:0] kvq_seq_t;

  // Per-item state kept by sequence number
  typedef struct packed {
    job_tag_t   tag;
    kvq_kind_e  kind;
    logic [1:0] group_shift;    // log2 of words per Q or K group
    logic       one_key_group;  // kw = 64
    logic [1:0] half_valid;
    logic       v_bank;
    slot_id_t   dest_slot;
    gbuf_addr_t dest_base;
    logic       dest_upper;
    slot_ref_t  stage;
  } kvq_item_t;

  typedef kvq_item_t [KVQ_ITEMS-1:0] kvq_item_table_t;

  typedef struct packed {
    kvq_seq_t   seq;
    logic [5:0] row;
    logic [2:0] block;
    logic       row_active;
    logic       last;        // last word of the item
  } kvq_word_meta_t;

  typedef struct packed {
    kvq_word_meta_t meta;
    gbuf_word_t     data;
  } kvq_data_entry_t;

  typedef struct packed {
    bf16_t scale;
    fp32_t inverse;
  } kvq_scale_entry_t;

  typedef struct packed {
    job_tag_t  tag;
    slot_ref_t stage;
  } kvq_dec_entry_t;

  // Largest and smallest landed V element of one lane and key half
  typedef struct packed {
    bf16_t hi;
    bf16_t lo;
  } kvq_bound_t;

  localparam bf16_t KVQ_BOUND_HI_CLEAR = 16'hFF80;  // -inf
  localparam bf16_t KVQ_BOUND_LO_CLEAR = 16'h7F80;  // +inf

  // Sign-magnitude order of BF16 as an unsigned key, -0 below +0
  function automatic logic [15:0] kvq_bf16_key(bf16_t x);
    return x[15] ? ~x : {1'b1, x[14:0]};
  endfunction

  function automatic logic kvq_bf16_lt(bf16_t a, bf16_t b);
    return kvq_bf16_key(a) < kvq_bf16_key(b);
  endfunction

  function automatic logic [1:0] kvq_group_shift(group_e group, logic head_dim_128);
    case (group)
      GROUP_32: return 2'd1;
      GROUP_64: return 2'd2;
      default:  return head_dim_128 ? 2'd3 : 2'd2;
    endcase
  endfunction

  function automatic logic kvq_group_last(logic [2:0] block, logic [1:0] group_shift);
    logic [2:0] position_mask;
    position_mask = 3'((4'd1 << group_shift) - 4'd1);
    return (block & position_mask) == position_mask;
  endfunction

endpackage
