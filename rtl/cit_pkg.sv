// Shared parameters, types and inter-unit stream payloads.
package cit_pkg;

  // BUILD AND SIZE PARAMETERS
  localparam int unsigned NUM_CORES = 4;
  localparam int unsigned LANES = 128;  // datapath width in elements
  localparam int unsigned HALF_LANES = 64;
  localparam int unsigned TILE_KEYS = 64;  // keys per KV tile
  localparam int unsigned BLOCK_ROWS = 128;  // queries per query block
  localparam int unsigned ROW_GROUP_ROWS = 8;
  localparam int unsigned NUM_ROW_GROUPS = BLOCK_ROWS / ROW_GROUP_ROWS;
  localparam int unsigned NUM_DPUS = 8;

  // AXI
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 6;
  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned DMA_RD_TRACKERS = 32;
  localparam int unsigned DMA_WR_TRACKERS = 16;

  // Jobs and tiles
  localparam int unsigned JOB_TAG_W = 2;  // jobs in flight between cmd and the cores
  localparam int unsigned NUM_JOB_TAGS = 1 << JOB_TAG_W;
  localparam int unsigned TILE_TAG_W = 2;  // KV tile tag inside a core
  localparam int unsigned LEN_W = 17;  // token counts up to 32,768
  localparam int unsigned HEADS_W = 7;  // 1..64 heads
  // Abort of a started job by a drain of its tag; at 0 only descriptors not yet started are
  // aborted, and a started job runs to its own record.
  localparam bit ABORT_RUNNING_JOBS = 1'b1;

  // GLOBAL BUFFER MAP
  // Word addresses of 256-bit words; bank = word[3:0].
  localparam int unsigned GBUF_WORD_W = 256;
  localparam int unsigned GBUF_BANKS = 16;
  localparam int unsigned GBUF_BANK_WORDS = 1024;
  localparam int unsigned GBUF_WORDS = GBUF_BANKS * GBUF_BANK_WORDS;
  localparam int unsigned GBUF_ADDR_W = $clog2(GBUF_WORDS);
  localparam int unsigned GBUF_BANK_W = $clog2(GBUF_BANKS);

  localparam int unsigned NUM_STAGE_SLOTS = 4;
  localparam int unsigned NUM_Q_SLOTS = 4;
  localparam int unsigned NUM_KV_SLOTS = 30;
  localparam int unsigned NUM_SLOTS = NUM_STAGE_SLOTS + NUM_Q_SLOTS + NUM_KV_SLOTS;
  localparam int unsigned SLOT_W = $clog2(NUM_SLOTS);
  localparam int unsigned GEN_W = 4;  // grant generation
  localparam int unsigned REF_W = 3;  // refcount up to NUM_CORES

  localparam int unsigned STAGE_SLOT_WORDS = 512;  // 64 rows x 8 words of BF16
  localparam int unsigned Q_SLOT_WORDS = 288;
  localparam int unsigned KV_SLOT_WORDS = 432;
  localparam int unsigned STAGE_BASE = 0;
  localparam int unsigned Q_BASE = STAGE_BASE + NUM_STAGE_SLOTS * STAGE_SLOT_WORDS;
  localparam int unsigned KV_BASE = Q_BASE + NUM_Q_SLOTS * Q_SLOT_WORDS;
  localparam int unsigned GBUF_USED_WORDS = KV_BASE + NUM_KV_SLOTS * KV_SLOT_WORDS;

  localparam int unsigned FIRST_Q_SLOT = NUM_STAGE_SLOTS;
  localparam int unsigned FIRST_KV_SLOT = NUM_STAGE_SLOTS + NUM_Q_SLOTS;

  // Word offsets inside a slot
  localparam int unsigned STAGE_ROW_WORDS = 8;  // one token row of 128 BF16 lanes
  localparam int unsigned Q_ROW_WORDS = 2;  // 128 INT4 lanes
  localparam int unsigned Q_SCALE_OFFSET = 256;  // 4 rows per word, 4 BF16 groups per row
  localparam int unsigned K_ROW_WORDS = 4;  // 128 INT8 lanes
  localparam int unsigned V_OFFSET = 256;  // lane-major, 64 INT4 keys per word
  localparam int unsigned K_SCALE_OFFSET = 384;  // 4 tokens per word, 4 BF16 groups per token
  localparam int unsigned V_SCALE_OFFSET = 400;  // 8 lanes per word, 2 BF16 key groups per lane
  localparam int unsigned V_MID_OFFSET = 416;  // V middles, laid out as the V scales

  typedef logic [GBUF_ADDR_W-1:0] gbuf_addr_t;
  typedef logic [GBUF_WORD_W-1:0] gbuf_word_t;
  typedef logic [SLOT_W-1:0] slot_id_t;
  typedef logic [GEN_W-1:0] slot_gen_t;
  typedef logic [JOB_TAG_W-1:0] job_tag_t;
  typedef logic [TILE_TAG_W-1:0] tile_tag_t;
  typedef logic [AXI_ADDR_W-1:0] axi_addr_t;

  typedef enum logic [1:0] {
    SLOT_STAGE = 2'd0,
    SLOT_Q     = 2'd1,
    SLOT_KV    = 2'd2
  } slot_class_e;

  // Base word of a slot; constant multiplies only
  function automatic gbuf_addr_t slot_base(slot_id_t slot);
    int unsigned index;
    index = 32'(slot);
    if (index < FIRST_Q_SLOT) begin
      return gbuf_addr_t'(STAGE_BASE + index * STAGE_SLOT_WORDS);
    end else if (index < FIRST_KV_SLOT) begin
      return gbuf_addr_t'(Q_BASE + (index - FIRST_Q_SLOT) * Q_SLOT_WORDS);
    end
    return gbuf_addr_t'(KV_BASE + (index - FIRST_KV_SLOT) * KV_SLOT_WORDS);
  endfunction

  // NUMERIC FORMATS
  typedef logic [15:0] bf16_t;
  typedef logic [31:0] fp32_t;

  localparam fp32_t FP32_ZERO = 32'h0000_0000;
  localparam fp32_t FP32_ONE = 32'h3F80_0000;
  localparam fp32_t FP32_TWO = 32'h4000_0000;
  localparam fp32_t FP32_NEG_INF = 32'hFF80_0000;
  localparam fp32_t FP32_POS_INF = 32'h7F80_0000;
  localparam fp32_t FP32_QNAN = 32'h7FC0_0000;
  localparam fp32_t FP32_INV_7 = 32'h3E12_4925;
  localparam fp32_t FP32_INV_127 = 32'h3C01_0204;
  localparam fp32_t FP32_INV_255 = 32'h3B80_8081;
  localparam fp32_t FP32_LOG2E = 32'h3FB8_AA3B;
  localparam fp32_t FP32_EXP_BETA = 32'h4E7E_0000;  // 127 * 2^23
  localparam fp32_t FP32_TWO_POW_23 = 32'h4B00_0000;
  localparam fp32_t FP32_RSQRT_128 = 32'h3DB5_04F3;
  localparam fp32_t FP32_RSQRT_64 = 32'h3E00_0000;
  localparam fp32_t ZERO_THRESHOLD_DEFAULT = 32'h3B00_0000;  // 2^-9

  // Group size code of the descriptor
  typedef enum logic [1:0] {
    GROUP_32  = 2'd0,
    GROUP_64  = 2'd1,
    GROUP_128 = 2'd2
  } group_e;

  // REGISTER MAP (byte offsets on the AXI4-Lite port)
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_BUILD = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_BASE_LO = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_BASE_HI = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_SIZE = 12'h018;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_HEAD = 12'h01C;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_TAIL = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_COMP_BASE_LO = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] REG_COMP_BASE_HI = 12'h028;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 12'h030;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h034;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_STATUS = 12'h038;
  localparam logic [AXIL_ADDR_W-1:0] REG_ZERO_THRESHOLD = 12'h03C;
  localparam logic [AXIL_ADDR_W-1:0] REG_FAILED_RECORD = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] REG_FAILED_JOB_ID = 12'h044;
  localparam logic [AXIL_ADDR_W-1:0] REG_ABORT = 12'h048;
  localparam logic [AXIL_ADDR_W-1:0] REG_PERF_BUSY_LO = 12'h050;
  localparam logic [AXIL_ADDR_W-1:0] REG_PERF_BUSY_HI = 12'h054;
  localparam logic [AXIL_ADDR_W-1:0] REG_PERF_MAC_LO = 12'h058;
  localparam logic [AXIL_ADDR_W-1:0] REG_PERF_MAC_HI = 12'h05C;
  localparam logic [AXIL_ADDR_W-1:0] REG_PERF_RD_LO = 12'h060;
  localparam logic [AXIL_ADDR_W-1:0] REG_PERF_RD_HI = 12'h064;
  localparam logic [AXIL_ADDR_W-1:0] REG_PERF_WR_LO = 12'h068;
  localparam logic [AXIL_ADDR_W-1:0] REG_PERF_WR_HI = 12'h06C;

  localparam logic [31:0] CIT_ID_VALUE = 32'h4349_5430;  // "CIT0"

  // Completion status codes
  typedef enum logic [7:0] {
    STATUS_OK      = 8'd0,
    STATUS_INVALID = 8'd1,
    STATUS_BUS_ERR = 8'd2,
    STATUS_ABORTED = 8'd3
  } job_status_e;

  localparam int unsigned DESC_BYTES = 64;
  localparam int unsigned RECORD_BYTES = 32;

  // DECODED JOB (cit_cmd to cit_stmu)
  typedef struct packed {
    job_tag_t           tag;
    logic               fence;
    logic               windowed;
    logic               head_dim_128;    // 0 selects d = 64
    group_e             group;
    logic [HEADS_W-1:0] heads;
    logic [LEN_W-1:0]   q_len;
    logic [LEN_W-1:0]   kv_len;
    axi_addr_t          q_base;
    axi_addr_t          k_base;
    axi_addr_t          v_base;
    axi_addr_t          o_base;
    logic [23:0]        token_stride;
    logic [31:0]        q_head_stride;   // also the output head stride
    logic [31:0]        kv_head_stride;
    fp32_t              exp_alpha;       // softmax scale * log2(e) * 2^23
    logic               int8_out;
    // windowed mode
    logic [7:0]         grid_t;          // grid extents minus 1
    logic [7:0]         grid_h;
    logic [7:0]         grid_w;
    logic [2:0]         tile_log2_t;     // tile extents, log2
    logic [2:0]         tile_log2_h;
    logic [2:0]         tile_log2_w;
    logic [2:0]         window_t;        // window in tiles minus 1
    logic [2:0]         window_h;
    logic [2:0]         window_w;
    logic [1:0]         group_log2_t;    // query tile group extents, log2
    logic [1:0]         group_log2_h;
    logic [1:0]         group_log2_w;
    logic [31:0]        row_stride;      // W * token stride
    logic [31:0]        plane_stride;    // H * W * token stride
  } job_t;

  // DMA REQUESTS
  // Read of count2 x count1 x count0 elements, each elem_beats beats long.
  // Element n lands at staging row n, word dest_word_offset + beat.
  typedef struct packed {
    job_tag_t    tag;
    axi_addr_t   addr;
    logic [3:0]  elem_beats;        // 4 (one head at d = 64) or 8
    logic [6:0]  count0;
    logic [31:0] stride0;
    logic [6:0]  count1;
    logic [31:0] stride1;
    logic [6:0]  count2;
    logic [31:0] stride2;
    slot_id_t    dest_slot;
    logic [2:0]  dest_word_offset;
  } dma_rd_req_t;

  // Descriptor fetch by cit_cmd; data returns on its own stream
  typedef struct packed {
    axi_addr_t  addr;
    logic [3:0] beats;
  } dma_cmd_rd_req_t;

  typedef struct packed {
    gbuf_word_t data;
    logic       last;
    logic       error;
  } dma_cmd_rd_data_t;

  // One beat of a write burst; every beat repeats the burst header
  typedef struct packed {
    job_tag_t   tag;
    axi_addr_t  addr;   // burst start, 32-byte aligned
    logic [3:0] beats;  // burst length, 1..8
    logic       last;
    gbuf_word_t data;
  } dma_wr_beat_t;

  typedef struct packed {
    job_tag_t tag;
    logic     write;
  } dma_error_t;

  // GLOBAL BUFFER CLIENTS
  typedef struct packed {
    gbuf_addr_t addr;
    gbuf_word_t data;
  } gbuf_wr_req_t;

  typedef struct packed {gbuf_addr_t addr;} gbuf_rd_req_t;

  typedef enum logic [0:0] {
    SLOT_OP_ADD     = 1'b0,
    SLOT_OP_RELEASE = 1'b1
  } slot_op_e;

  typedef struct packed {
    slot_op_e         op;
    slot_id_t         slot;
    slot_gen_t        gen;
    logic [REF_W-1:0] count;
  } slot_op_t;

  typedef struct packed {
    slot_id_t  slot;
    slot_gen_t gen;
  } slot_ref_t;

  // QUANTIZER WORK (cit_stmu to cit_kvq)
  typedef enum logic [1:0] {
    KVQ_Q = 2'd0,
    KVQ_K = 2'd1,
    KVQ_V = 2'd2
  } kvq_kind_e;

  typedef struct packed {
    job_tag_t    tag;
    kvq_kind_e   kind;
    logic        head_dim_128;
    group_e      group;
    slot_id_t    stage_slot;
    slot_gen_t   stage_gen;
    logic [9:0]  stage_beats;   // beats that must land first; 0 for an empty half
    logic [63:0] row_valid;
    logic [1:0]  half_valid;    // lanes 0..63 and 64..127
    slot_id_t    dest_slot;
    logic        dest_upper;    // Q rows 64..127 of the block
  } kvq_work_t;

  typedef struct packed {
    job_tag_t  tag;
    kvq_kind_e kind;
    slot_id_t  dest_slot;
  } kvq_done_t;

  // Output rows of one query half. Row n of the half is the token at
  // (n / (run_w * run_h), (n / run_w) % run_h, n % run_w) of the half's box.
  typedef struct packed {
    axi_addr_t  addr_lo;  // row 0, lanes 0..63 (all lanes at d = 128)
    axi_addr_t  addr_hi;  // row 0, lanes 64..127 at d = 64
    logic [6:0] rows;     // valid rows, 0..64
    logic [6:0] run_w;    // tokens per W run, 1..64
    logic [6:0] run_h;    // W runs per T plane, 1..64
  } out_half_t;

  // CORE WORK (cit_stmu to cit_sas)
  typedef enum logic [1:0] {
    POST_QBLOCK = 2'd0,
    POST_KVTILE = 2'd1,
    POST_JOBEND = 2'd2
  } post_kind_e;

  typedef struct packed {
    post_kind_e  kind;
    job_tag_t    tag;
    slot_id_t    slot;
    slot_gen_t   gen;
    logic        head_dim_128;
    group_e      group;
    logic [1:0]  half_valid;    // lane halves, the two heads at d = 64
    // query block
    logic [1:0]      qhalf_valid;   // query halves that hold a query tile
    out_half_t [1:0] out;
    logic [23:0]     token_stride;
    logic [31:0]     row_stride;
    logic [31:0]     plane_stride;
    logic            int8_out;
    fp32_t           exp_alpha;
    // KV tile
    logic [63:0] key_valid;
    logic [1:0]  serve;         // query halves that use the tile
    logic [1:0]  first;         // first tile of each query half's window
    logic [1:0]  last;          // last tile of each query half's window
  } core_post_t;

  // PIPELINE LATENCIES
  localparam int unsigned FP_MUL_LATENCY = 2;
  localparam int unsigned FP_ADD_LATENCY = 2;
  localparam int unsigned RECIP_LATENCY = 13;  // seed and two Newton steps
  localparam int unsigned GBUF_RD_LATENCY = 5;  // request handshake to read data
  localparam int unsigned GBUF_REQ_DEPTH = 2;  // request queue entries per crossbar client
  localparam int unsigned FMCU_LATENCY = 14;  // beat to result
  localparam int unsigned RFU_UPDATE_LATENCY = 12;  // PV result to updated O
  localparam int unsigned RFE_LATENCY = 11;  // Sub-Mul-Add element input to result
  localparam int unsigned RFU_SCORE_BUFS = 2;  // QK row groups held by the RFU
  localparam int unsigned POST_RG_BUFS = 2;  // final row groups held by cit_post

  // CORE DATAPATH
  localparam int unsigned PBUF_ROW_BITS = HALF_LANES * 8;
  localparam int unsigned P_CODE_SUM_W = 14;  // sum of the 8-bit P codes of one key group
  localparam int unsigned DPU_GROUPS = 4;  // 32-lane group terms of one DPU

  typedef enum logic [0:0] {
    OP_QK = 1'b0,
    OP_PV = 1'b1
  } mac_op_e;

  // Passes through the FMCU untouched, aligned with its result
  typedef struct packed {
    mac_op_e    op;
    tile_tag_t  tag;
    logic [3:0] row_group;
    logic [5:0] index;       // key for QK, lane (and lane + 64) for PV
    logic       last_beat;   // last beat of the row group operation
    logic       first_tile;
    logic       last_tile;
    logic       bank;        // query block parity
    logic [1:0] half_valid;
    logic       key_valid;
    group_e     group;
    fp32_t      exp_alpha;
  } mac_side_t;

  // Stationary row loaded into one DPU's shadow registers
  typedef struct packed {
    mac_op_e          op;
    logic [2:0]       dpu;
    logic [1023:0]    data;    // QK: 128 INT4 in bits 511:0; PV: 2 x 64 unsigned 8-bit P
    logic [3:0][15:0] scales;  // QK: Q groups 0..3; PV: {hi g1, hi g0, lo g1, lo g0}
    logic [3:0][P_CODE_SUM_W-1:0] sums;  // PV: P code sums, ordered as the scales
  } fmcu_load_t;

  // Streamed operand; swap moves the shadow rows into use
  typedef struct packed {
    logic swap;
    logic head_dim_128;
    logic [1023:0] data;  // QK: 128 INT8 K; PV: V lane a in 255:0, lane a + 64 in 511:256
    logic [3:0][15:0] scales;  // QK: K groups 0..3; PV: {a+64 g1, a+64 g0, a g1, a g0}
    logic [3:0][15:0] mids;  // PV: V middles, ordered as the scales
    mac_side_t side;
  } fmcu_beat_t;

  typedef struct packed {
    mac_side_t side;
    logic [NUM_DPUS-1:0][1:0][31:0] value;  // [dpu][half]
  } fmcu_result_t;

  // RFU outputs
  typedef struct packed {
    tile_tag_t         tag;
    logic [3:0]        row_group;
    logic [2:0]        row;
    logic              half;
    logic [1:0]        chunk;      // 16 keys each
    logic              last;       // last chunk of the row group
    group_e            group;
    logic [15:0][31:0] p;
  } rfu_p_t;

  typedef struct packed {
    tile_tag_t                      tag;
    logic [3:0]                     row_group;
    logic [5:0]                     lane;
    logic                           last_tile;
    logic                           bank;
    logic                           last_beat;
    logic [NUM_DPUS-1:0][1:0][31:0] o;
  } rfu_o_t;

  typedef struct packed {
    logic                           bank;
    logic [3:0]                     row_group;
    logic [NUM_DPUS-1:0][1:0][31:0] l;
  } rfu_l_t;

  // P quantizer to the P buffer: one row half of 64 keys
  typedef struct packed {
    tile_tag_t                tag;
    logic [3:0]               row_group;
    logic [2:0]               row;
    logic                     half;
    logic                     last;       // last row half of the row group
    logic [PBUF_ROW_BITS-1:0] data;
    logic [1:0][15:0]         scales;     // key groups 0 and 1
    logic [1:0][P_CODE_SUM_W-1:0] sums;   // code sums of key groups 0 and 1
  } pquant_row_t;

  // Query block handed to cit_post ahead of its final updates
  typedef struct packed {
    logic            job_end;
    job_tag_t        tag;
    logic            bank;
    logic            head_dim_128;
    logic [1:0]      half_valid;
    logic [23:0]     token_stride;
    logic [1:0]      qhalf_valid;
    out_half_t [1:0] out;
    logic [31:0]     row_stride;
    logic [31:0]     plane_stride;
    logic            int8_out;
    group_e          group;
  } post_block_t;

endpackage
