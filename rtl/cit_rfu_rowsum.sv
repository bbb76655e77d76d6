// Pairwise row sum of P over a 64-key row half, and the running row-sum update.
module cit_rfu_rowsum
  import cit_pkg::*;
#(
    parameter int unsigned CONTEXT_W  = 8,
    parameter int unsigned CHUNK_KEYS = 16  // keys per chunk, a power of two
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // one chunk; chunks of a row half arrive in order 0..3
    input  logic                         chunk_valid,
    input  logic  [           1:0]       chunk_index,
    input  logic  [ CONTEXT_W-1:0]       chunk_context,
    input  logic  [CHUNK_KEYS-1:0][31:0] chunk_p,
    // row-half sum, looked up against its context by the parent
    output logic                         sum_valid,
    output logic  [ CONTEXT_W-1:0]       sum_context,
    input  fp32_t                        sum_l_old,
    input  fp32_t                        sum_r,
    input  logic                         sum_first,
    // updated row sum
    output logic                         l_valid,
    output logic  [ CONTEXT_W-1:0]       l_context,
    output fp32_t                        l_new
);

  localparam int unsigned TREE_LEVELS = $clog2(CHUNK_KEYS);
  localparam fp32_t FP32_NEG_ZERO = 32'h8000_0000;

  typedef struct packed {
    logic [1:0]           index;
    logic [CONTEXT_W-1:0] owner;
  } chunk_tag_t;

  // CHUNK TREE
  // Level k holds CHUNK_KEYS >> k partial sums; each level is one two-stage adder row.
  logic       level_valid_q[0:2*TREE_LEVELS];
  chunk_tag_t level_tag_q  [0:2*TREE_LEVELS];
  fp32_t      leaf_q       [     CHUNK_KEYS];
  fp32_t      level_value  [  0:TREE_LEVELS] [CHUNK_KEYS];

  for (genvar key = 0; key < CHUNK_KEYS; key++) begin : g_leaf
    assign level_value[0][key] = leaf_q[key];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage <= 2 * TREE_LEVELS; stage++) begin
        level_valid_q[stage] <= 1'b0;
      end
    end else begin
      level_valid_q[0] <= chunk_valid;
      for (int stage = 1; stage <= 2 * TREE_LEVELS; stage++) begin
        level_valid_q[stage] <= level_valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (chunk_valid) begin
      level_tag_q[0] <= '{index: chunk_index, owner: chunk_context};
      for (int key = 0; key < CHUNK_KEYS; key++) begin
        leaf_q[key] <= chunk_p[key];
      end
    end
    for (int stage = 1; stage <= 2 * TREE_LEVELS; stage++) begin
      if (level_valid_q[stage-1]) begin
        level_tag_q[stage] <= level_tag_q[stage-1];
      end
    end
  end

  for (genvar level = 1; level <= TREE_LEVELS; level++) begin : g_level
    for (genvar node = 0; node < (CHUNK_KEYS >> level); node++) begin : g_node
      cit_fp32_add u_add (
          .clk(clk),
          .rst_n(rst_n),
          .en(level_valid_q[2*level-2] || level_valid_q[2*level-1]),
          .a(level_value[level-1][2*node]),
          .b(level_value[level-1][2*node+1]),
          .y(level_value[level][node])
      );
    end
    for (genvar node = CHUNK_KEYS >> level; node < CHUNK_KEYS; node++) begin : g_unused
      assign level_value[level][node] = FP32_ZERO;
    end
  end

  logic       chunk_sum_valid;
  chunk_tag_t chunk_sum_tag;
  fp32_t      chunk_sum;

  assign chunk_sum_valid = level_valid_q[2*TREE_LEVELS];
  assign chunk_sum_tag   = level_tag_q[2*TREE_LEVELS];
  assign chunk_sum       = level_value[TREE_LEVELS][0];

  // CHUNK PAIRS
  // Chunks 0 and 1, then 2 and 3, share the fifth level adder.
  fp32_t                 even_sum_q;
  logic                  pair_valid_q  [1:2];
  logic                  pair_upper_q  [1:2];
  logic  [CONTEXT_W-1:0] pair_context_q[1:2];
  fp32_t                 pair_sum;
  logic                  pair_issue;

  assign pair_issue = chunk_sum_valid && chunk_sum_tag.index[0];

  always_ff @(posedge clk) begin
    if (chunk_sum_valid && !chunk_sum_tag.index[0]) begin
      even_sum_q <= chunk_sum;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_q[1] <= 1'b0;
      pair_valid_q[2] <= 1'b0;
    end else begin
      pair_valid_q[1] <= pair_issue;
      pair_valid_q[2] <= pair_valid_q[1];
    end
  end

  always_ff @(posedge clk) begin
    if (pair_issue) begin
      pair_upper_q[1]   <= chunk_sum_tag.index[1];
      pair_context_q[1] <= chunk_sum_tag.owner;
    end
    if (pair_valid_q[1]) begin
      pair_upper_q[2]   <= pair_upper_q[1];
      pair_context_q[2] <= pair_context_q[1];
    end
  end

  cit_fp32_add u_pair_add (
      .clk(clk),
      .rst_n(rst_n),
      .en(pair_issue || pair_valid_q[1]),
      .a(even_sum_q),
      .b(chunk_sum),
      .y(pair_sum)
  );

  // ROW HALF
  fp32_t                 lower_pair_q;
  logic                  half_issue;
  logic                  half_valid_q  [1:2];
  logic  [CONTEXT_W-1:0] half_context_q[1:2];
  fp32_t                 half_sum;

  assign half_issue = pair_valid_q[2] && pair_upper_q[2];

  always_ff @(posedge clk) begin
    if (pair_valid_q[2] && !pair_upper_q[2]) begin
      lower_pair_q <= pair_sum;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_valid_q[1] <= 1'b0;
      half_valid_q[2] <= 1'b0;
    end else begin
      half_valid_q[1] <= half_issue;
      half_valid_q[2] <= half_valid_q[1];
    end
  end

  always_ff @(posedge clk) begin
    if (half_issue) begin
      half_context_q[1] <= pair_context_q[2];
    end
    if (half_valid_q[1]) begin
      half_context_q[2] <= half_context_q[1];
    end
  end

  cit_fp32_add u_half_add (
      .clk(clk),
      .rst_n(rst_n),
      .en(half_issue || half_valid_q[1]),
      .a(lower_pair_q),
      .b(pair_sum),
      .y(half_sum)
  );

  assign sum_valid   = half_valid_q[2];
  assign sum_context = half_context_q[2];

  // ROW-SUM UPDATE
  // The first tile adds -0 to the tile sum, which returns it unchanged.
  logic                  update_valid_q  [1:4];
  logic  [CONTEXT_W-1:0] update_context_q[1:4];
  logic                  first_q         [1:2];
  fp32_t                 tile_sum_q      [1:2];
  fp32_t                 scaled;
  fp32_t                 addend;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= 4; stage++) begin
        update_valid_q[stage] <= 1'b0;
      end
    end else begin
      update_valid_q[1] <= sum_valid;
      for (int stage = 2; stage <= 4; stage++) begin
        update_valid_q[stage] <= update_valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid) begin
      update_context_q[1] <= sum_context;
      first_q[1]          <= sum_first;
      tile_sum_q[1]       <= half_sum;
    end
    if (update_valid_q[1]) begin
      update_context_q[2] <= update_context_q[1];
      first_q[2]          <= first_q[1];
      tile_sum_q[2]       <= tile_sum_q[1];
    end
    for (int stage = 3; stage <= 4; stage++) begin
      if (update_valid_q[stage-1]) begin
        update_context_q[stage] <= update_context_q[stage-1];
      end
    end
  end

  cit_fp32_mul u_scale_mul (
      .clk(clk),
      .rst_n(rst_n),
      .en(sum_valid || update_valid_q[1]),
      .a(sum_l_old),
      .b(sum_r),
      .y(scaled)
  );

  assign addend = first_q[2] ? FP32_NEG_ZERO : scaled;

  cit_fp32_add u_sum_add (
      .clk(clk),
      .rst_n(rst_n),
      .en(update_valid_q[2] || update_valid_q[3]),
      .a(addend),
      .b(tile_sum_q[2]),
      .y(l_new)
  );

  assign l_valid   = update_valid_q[4];
  assign l_context = update_context_q[4];

endmodule
