// Types and constants shared by the core scheduler blocks.
package cit_sas_pkg;

  import cit_pkg::*;

  // LOCAL BUFFER GEOMETRY
  localparam int unsigned ROW_W = $clog2(BLOCK_ROWS);  // query row in a block
  localparam int unsigned RG_W = $clog2(NUM_ROW_GROUPS);
  localparam int unsigned DPU_W = $clog2(NUM_DPUS);
  localparam int unsigned KEY_W = $clog2(TILE_KEYS);
  localparam int unsigned SLOT_WORD_W = $clog2(KV_SLOT_WORDS);  // word offset inside a slot
  localparam int unsigned ACC_WORDS = NUM_ROW_GROUPS * HALF_LANES;
  localparam int unsigned ACC_ADDR_W = $clog2(ACC_WORDS);
  localparam int unsigned ACC_WORD_W = NUM_DPUS * 2 * 32;
  localparam int unsigned P_SCALE_W = 2 * 16;  // key groups 0 and 1 of one row half
  localparam int unsigned P_SUM_W = 2 * P_CODE_SUM_W;  // code sums of key groups 0 and 1
  localparam int unsigned P_WORD_W = PBUF_ROW_BITS + P_SCALE_W + P_SUM_W;
  localparam int unsigned RG_COUNT_W = $clog2(NUM_ROW_GROUPS + 1);
  localparam int unsigned NUM_TILE_TAGS = 1 << TILE_TAG_W;

  // Word offsets of the KV slot copy, K first so that QK can own its buffer early
  localparam int unsigned K_DATA_WORDS = TILE_KEYS * K_ROW_WORDS;
  localparam int unsigned K_SCALE_WORDS = TILE_KEYS / 4;
  localparam int unsigned V_DATA_WORDS = LANES;
  localparam int unsigned V_SCALE_WORDS = LANES / 8;
  localparam int unsigned V_MID_WORDS = LANES / 8;
  localparam int unsigned K_PHASE_WORDS = K_DATA_WORDS + K_SCALE_WORDS;

  localparam logic [RG_W-1:0] LAST_ROW_GROUP = RG_W'(NUM_ROW_GROUPS - 1);
  localparam logic [KEY_W-1:0] LAST_BEAT = KEY_W'(TILE_KEYS - 1);
  localparam logic [DPU_W-1:0] LAST_DPU = DPU_W'(NUM_DPUS - 1);
  localparam logic [RG_W-1:0] HALF_ROW_GROUPS = RG_W'(NUM_ROW_GROUPS / 2);

  // Query half 0 is row groups 0..7 and half 1 is 8..15.
  function automatic logic [RG_W-1:0] first_served_row_group(logic serves_half_0);
    return serves_half_0 ? '0 : HALF_ROW_GROUPS;
  endfunction

  function automatic logic [RG_W-1:0] last_served_row_group(logic serves_half_1);
    return serves_half_1 ? LAST_ROW_GROUP : HALF_ROW_GROUPS - RG_W'(1);
  endfunction

  typedef logic [SLOT_WORD_W-1:0] slot_word_t;
  typedef logic [ACC_ADDR_W-1:0] acc_addr_t;
  typedef logic [NUM_DPUS-1:0][1:0][31:0] acc_word_t;

  // Ownership of one local buffer
  typedef enum logic [1:0] {
    BUF_FREE  = 2'd0,
    BUF_FILL  = 2'd1,
    BUF_READY = 2'd2
  } buf_state_e;

  // Work handed from the intake to the dispatcher, in post order
  typedef struct packed {
    post_kind_e  kind;
    job_tag_t    job_tag;
    tile_tag_t   tile_tag;
    logic        bank;
    logic [1:0]  serve;         // query halves that use a KV tile
    logic [1:0]  first;
    logic [1:0]  last;
    logic        head_dim_128;
    group_e      group;
    logic [1:0]  half_valid;
    logic [63:0] key_valid;
    fp32_t       exp_alpha;
    logic [1:0]      qhalf_valid;
    out_half_t [1:0] out;
    logic [23:0]     token_stride;
    logic [31:0]     row_stride;
    logic [31:0]     plane_stride;
    logic            int8_out;
  } sas_entry_t;

  // One row-group operation: 8 shadow loads and 64 streamed beats
  typedef struct packed {
    mac_op_e         op;
    tile_tag_t       tag;
    logic [RG_W-1:0] row_group;
    logic            first_tile;    // of the row group's query half
    logic            last_tile;
    logic            tile_end;      // last row group of the tile's pass
    logic            block_end;     // QK: no later tile of the block, so Q can be freed
    logic            bank;
    logic            head_dim_128;
    logic [1:0]      half_valid;
    group_e          group;
    fp32_t           exp_alpha;
    logic [63:0]     key_valid;
  } sas_op_t;

  // Tile of a finished QK pass waiting for its PV pass
  typedef struct packed {
    tile_tag_t  tag;
    job_tag_t   job_tag;
    logic [1:0] serve;
    logic [1:0] first;
    logic [1:0] last;
    logic       bank;
    logic       head_dim_128;
    logic [1:0] half_valid;
    group_e     group;
    fp32_t      exp_alpha;
  } sas_pv_tile_t;

endpackage
