// Types shared by the tile manager's traversal, address, issue and post stages.
package cit_stmu_pkg;

  import cit_pkg::*;

  localparam int unsigned UNIT_W = HEADS_W;  // work unit, one head or a head pair
  localparam int unsigned PASS_W = 7;  // up to 64 passes
  localparam int unsigned BLOCK_W = 8;  // up to 256 query blocks
  localparam int unsigned TILE_W = 9;  // up to 512 KV tiles
  localparam int unsigned INDEX_W = TILE_W;
  localparam int unsigned CORE_W = $clog2(NUM_CORES);
  localparam int unsigned CORES_W = $clog2(NUM_CORES + 1);
  localparam int unsigned COORD_W = 8;  // tile index or token offset in one grid dimension
  localparam int unsigned EXTENT_W = 7;  // valid tokens of a tile in one dimension, 1..64
  localparam int unsigned KV_RESERVE = 2;  // KV slots outside residency
  localparam int unsigned RESID_ENTRIES = NUM_KV_SLOTS - KV_RESERVE;
  localparam int unsigned RELEASE_RECORDS = 2;  // evicted slots waiting for their counts
  localparam int unsigned ENTRY_W = $clog2(RESID_ENTRIES);  // residency entry
  localparam int unsigned PENDING_W = REF_W + 1;  // uncounted posts of an entry's last two tiles

  // Grid position, T-major
  typedef struct packed {
    logic [COORD_W-1:0] t;
    logic [COORD_W-1:0] h;
    logic [COORD_W-1:0] w;
  } coord_t;

  typedef struct packed {
    logic [EXTENT_W-1:0] t;
    logic [EXTENT_W-1:0] h;
    logic [EXTENT_W-1:0] w;
  } extent_t;

  // Per query half of one core
  typedef struct packed {
    logic [1:0] serve;
    logic [1:0] first;
    logic [1:0] last;
  } kv_flags_t;

  // One fetch: a query block for one core, or a KV tile for the pass
  typedef struct packed {
    logic                      is_kv;
    job_tag_t                  tag;
    logic                      head_dim_128;
    group_e                    group;
    logic                      upper_active;  // d = 64 pair with both heads
    logic [CORE_W-1:0]         core;          // query block owner
    logic [CORES_W-1:0]        cores;         // cores in the pass
    logic [7:0]                rows;          // valid query rows, or valid keys
    logic                      first;
    logic                      last;
    logic                      job_last;      // last fetch of the job
    // windowed mode
    logic                      windowed;
    logic                      hit;           // KV tile resident, nothing to fetch
    logic [ENTRY_W-1:0]        entry;         // residency entry of a KV tile
    logic [1:0]                qhalf_valid;
    extent_t [1:0]             extent;        // per query half; a KV tile uses 0
    logic [1:0][6:0]           half_rows;
    logic [NUM_CORES-1:0]      core_mask;     // cores served by a KV tile
    kv_flags_t [NUM_CORES-1:0] flags;
  } fetch_t;

  // Operands of the address pipeline
  typedef struct packed {
    logic [HEADS_W-1:0] head;          // lower head of the unit
    logic [INDEX_W-1:0] index;         // query block or KV tile
    axi_addr_t          first_base;    // Q or K
    axi_addr_t          second_base;   // O or V
    logic [31:0]        head_stride;
    logic [23:0]        token_stride;
    logic               windowed;
    logic [31:0]        row_stride;
    logic [31:0]        plane_stride;
    coord_t [1:0]       start;         // token offsets of the tiles of query halves 0 and 1
  } agen_in_t;

  // Fetch with its row-0 addresses
  typedef struct packed {
    fetch_t      fetch;
    logic [23:0] token_stride;
    logic [31:0] row_stride;
    logic [31:0] plane_stride;
    axi_addr_t   first_lo;        // Q or K, lower head, rows 0..63
    axi_addr_t   first_hi;        // upper head
    axi_addr_t   first_lo_half;   // Q rows 64..127
    axi_addr_t   first_hi_half;
    axi_addr_t   second_lo;       // O or V
    axi_addr_t   second_hi;
    axi_addr_t   second_lo_half;  // O rows 64..127
    axi_addr_t   second_hi_half;
  } fetch_addr_t;

  // Issued fetch waiting for its two quantizer done messages
  typedef struct packed {
    fetch_t    fetch;
    slot_ref_t slot;
    axi_addr_t o_addr_lo;
    axi_addr_t o_addr_hi;
    axi_addr_t o_addr_lo_half;
    axi_addr_t o_addr_hi_half;
  } pending_t;

  // Per-job fields that posts repeat
  typedef struct packed {
    logic        head_dim_128;
    group_e      group;
    logic [23:0] token_stride;
    logic [31:0] row_stride;
    logic [31:0] plane_stride;
    logic        int8_out;
    fp32_t       exp_alpha;
  } post_job_t;

  // Windowed traversal to residency
  typedef enum logic [1:0] {
    VISIT_Q,
    VISIT_KV,
    VISIT_UNIT_END
  } visit_kind_e;

  typedef struct packed {
    visit_kind_e kind;
    coord_t      tile;      // KV tile
    coord_t      group;     // group being walked
    fetch_t      fetch;
    agen_in_t    operands;
  } visit_t;

  // Static job shape for the next-use keys
  typedef struct packed {
    coord_t          last_tile;   // tiles per dimension minus 1
    coord_t          window;      // window minus 1, in tiles
    logic [2:0][1:0] group_log2;  // T, H, W
  } resid_job_t;

  function automatic logic [63:0] low_mask(logic [6:0] count);
    return (count >= 7'd64) ? '1 : ((64'd1 << count) - 64'd1);
  endfunction

endpackage
