// V scales and inverse scales per lane and key group, four lanes a step, into one of two stores.
module cit_kvq_vscale
  import cit_pkg::*;
  import cit_fp_pkg::*;
  import cit_kvq_pkg::*;
(
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      start_valid,
    input  logic       [KVQ_STAGE_SEL_W-1:0]                          start_slot,
    input  logic       [                1:0]                          start_half_valid,
    input  logic                                                      start_one_group,   // kw = 64
    input  logic                                                      start_bank,
    output logic                                                      busy,
    // Inverse entries written so far, per store
    output logic       [    KVQ_V_BANKS-1:0][KVQ_V_ENTRY_W-1:0]       prepared,
    // Landed maxima
    output logic       [KVQ_STAGE_SEL_W-1:0]                          max_slot,
    output logic       [                2:0]                          max_block,
    input  logic       [                1:0][             15:0][14:0] max_pair,
    // Inverse scales, entry {store, key group, block}
    input  logic                                                      inverse_read,
    input  logic       [                4:0]                          inverse_address,
    output fp32_t      [               15:0]                          inverse_data,
    // Scale words, entry {store, word past V_SCALE_OFFSET}
    input  logic                                                      scale_read,
    input  logic       [                4:0]                          scale_address,
    output gbuf_word_t                                                scale_data
);

  localparam int unsigned STEP_LANES = 4;
  localparam int unsigned QUADS = KVQ_BLOCK_LANES / STEP_LANES;

  // Key group 0 of every block goes first, so V words of the first key group can leave the
  // input queue after a quarter of the steps.
  typedef struct packed {
    logic       key_group;
    logic [2:0] block;
    logic [1:0] quad;
  } step_t;

  typedef struct packed {
    logic  bank;
    step_t step;
  } tag_t;

  // STEP COUNTER
  logic busy_q;
  step_t step_q;
  logic bank_q;
  logic [KVQ_STAGE_SEL_W-1:0] slot_q;
  logic [1:0] half_valid_q;
  logic one_group_q;
  logic last_step;

  // One key group needs only the first half of the steps.
  assign last_step = (step_q.block == 3'd7) && (step_q.quad == 2'(QUADS - 1)) &&
      (step_q.key_group || one_group_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      step_q <= '0;
      bank_q <= 1'b0;
      slot_q <= '0;
      half_valid_q <= '0;
      one_group_q <= 1'b0;
    end else if (start_valid) begin
      busy_q <= 1'b1;
      step_q <= '0;
      bank_q <= start_bank;
      slot_q <= start_slot;
      half_valid_q <= start_half_valid;
      one_group_q <= start_one_group;
    end else if (busy_q) begin
      step_q <= step_q + 1'b1;
      if (last_step) begin
        busy_q <= 1'b0;
      end
    end
  end

  assign max_slot  = slot_q;
  assign max_block = step_q.block;

  // MAGNITUDE SELECT
  logic select_valid_q;
  tag_t select_tag_q;
  logic [STEP_LANES-1:0][14:0] magnitude_next;
  logic lane_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_valid_q <= 1'b0;
    end else begin
      select_valid_q <= busy_q;
    end
  end

  always_ff @(posedge clk) begin
    if (busy_q) begin
      select_tag_q <= '{bank: bank_q, step: step_q};
    end
  end

  assign lane_active = select_tag_q.step.block[2] ? half_valid_q[1] : half_valid_q[0];

  always_comb begin
    for (int lane = 0; lane < STEP_LANES; lane++) begin
      logic [14:0] low_max;
      logic [14:0] high_max;
      low_max = max_pair[0][STEP_LANES*select_tag_q.step.quad+lane];
      high_max = max_pair[1][STEP_LANES*select_tag_q.step.quad+lane];
      magnitude_next[lane] = select_tag_q.step.key_group ? high_max : low_max;
      if (one_group_q) begin
        magnitude_next[lane] = (high_max > low_max) ? high_max : low_max;
      end
      if (!lane_active) begin
        magnitude_next[lane] = '0;
      end
    end
  end

  logic magnitude_valid_q;
  tag_t magnitude_tag_q;
  logic [STEP_LANES-1:0][14:0] magnitude_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      magnitude_valid_q <= 1'b0;
    end else begin
      magnitude_valid_q <= select_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (select_valid_q) begin
      magnitude_q <= magnitude_next;
      magnitude_tag_q <= select_tag_q;
    end
  end

  // SCALE PIPELINES
  // The pipelines run in step, so the first one's valid and tag stand for all four.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [STEP_LANES-1:0] result_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  bf16_t [STEP_LANES-1:0] result_scale;
  fp32_t [STEP_LANES-1:0] result_inverse;
  tag_t result_tag;

  for (genvar lane = 0; lane < STEP_LANES; lane++) begin : g_scale
    /* verilator lint_off UNUSEDSIGNAL */
    tag_t lane_tag;
    /* verilator lint_on UNUSEDSIGNAL */

    cit_kvq_scale #(
        .META_W($bits(tag_t))
    ) u_scale (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid    (magnitude_valid_q),
        .in_magnitude(magnitude_q[lane]),
        .in_cinv     (FP32_INV_7),
        .in_meta     (magnitude_tag_q),
        .out_valid   (result_valid[lane]),
        .out_scale   (result_scale[lane]),
        .out_inverse (result_inverse[lane]),
        .out_meta    (lane_tag)
    );

    if (lane == 0) begin : g_tag
      assign result_tag = lane_tag;
    end
  end

  // ENTRY ASSEMBLY
  // An inverse entry holds the 16 lanes of one block and key group. A scale half word holds
  // 8 lanes of one key group, and the two key groups sit in separate RAMs.
  logic result_any;
  fp32_t [KVQ_BLOCK_LANES-1:0] inverse_collect_q;
  fp32_t [KVQ_BLOCK_LANES-1:0] inverse_collect_next;
  bf16_t [STEP_LANES-1:0] scale_collect_q;
  logic inverse_write;
  logic scale_write;
  logic [4:0] inverse_write_address;
  logic [4:0] scale_write_address;
  logic [2*STEP_LANES-1:0][15:0] scale_half_word;

  assign result_any = result_valid[0];

  always_comb begin
    inverse_collect_next = inverse_collect_q;
    for (int lane = 0; lane < STEP_LANES; lane++) begin
      inverse_collect_next[STEP_LANES*result_tag.step.quad+lane] = result_inverse[lane];
    end
  end

  always_ff @(posedge clk) begin
    if (result_any) begin
      inverse_collect_q <= inverse_collect_next;
      scale_collect_q   <= result_scale;
    end
  end

  assign inverse_write = result_any && (result_tag.step.quad == 2'(QUADS - 1));
  assign inverse_write_address = {
    result_tag.bank, result_tag.step.key_group, result_tag.step.block
  };
  assign scale_write = result_any && result_tag.step.quad[0];
  assign scale_write_address = {result_tag.bank, result_tag.step.block, result_tag.step.quad[1]};
  assign scale_half_word = {result_scale, scale_collect_q};

  cit_ram_1r1w #(
      .DEPTH(KVQ_V_BANKS * KVQ_V_ENTRIES),
      .WIDTH(KVQ_BLOCK_LANES * 32)
  ) u_inverse_ram (
      .clk  (clk),
      .re   (inverse_read),
      .raddr(inverse_address),
      .rdata(inverse_data),
      .we   (inverse_write),
      .waddr(inverse_write_address),
      .wdata(inverse_collect_next)
  );

  logic [1:0][2*STEP_LANES-1:0][15:0] scale_half_data;

  for (genvar group = 0; group < 2; group++) begin : g_scale_ram
    cit_ram_1r1w #(
        .DEPTH(KVQ_V_BANKS * KVQ_V_ENTRIES),
        .WIDTH(2 * STEP_LANES * 16)
    ) u_scale_ram (
        .clk  (clk),
        .re   (scale_read),
        .raddr(scale_address),
        .rdata(scale_half_data[group]),
        .we   (scale_write && (result_tag.step.key_group == 1'(group))),
        .waddr(scale_write_address),
        .wdata(scale_half_word)
    );
  end

  // PREPARED ENTRIES
  logic [KVQ_V_BANKS-1:0] one_group_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prepared <= '0;
      one_group_bank_q <= '0;
    end else begin
      for (int bank = 0; bank < KVQ_V_BANKS; bank++) begin
        if (start_valid && (start_bank == 1'(bank))) begin
          prepared[bank] <= '0;
          one_group_bank_q[bank] <= start_one_group;
        end else if (inverse_write && (result_tag.bank == 1'(bank))) begin
          prepared[bank] <= prepared[bank] + 1'b1;
        end
      end
    end
  end

  // The unit stays busy until the last entry of its item is written.
  logic running_q;
  logic final_write;

  assign final_write = inverse_write && (result_tag.step.block == 3'd7) &&
      (result_tag.step.key_group || one_group_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else if (start_valid) begin
      running_q <= 1'b1;
    end else if (final_write) begin
      running_q <= 1'b0;
    end
  end

  assign busy = running_q;

  // SCALE WORD
  // Each word holds 8 lanes with both key groups side by side; with one key group the second
  // field of every lane is 0.
  logic scale_one_group_q;

  always_ff @(posedge clk) begin
    if (scale_read) begin
      scale_one_group_q <= one_group_bank_q[scale_address[4]];
    end
  end

  always_comb begin
    for (int lane = 0; lane < 2 * STEP_LANES; lane++) begin
      scale_data[32*lane+:16] = scale_half_data[0][lane];
      scale_data[32*lane+16+:16] = scale_one_group_q ? 16'h0000 : scale_half_data[1][lane];
    end
  end

endmodule
