// V middles, scales and inverse scales per lane and key group, four lanes a step, in two stores.
module cit_kvq_vscale
  import cit_pkg::*;
  import cit_fp_pkg::*;
  import cit_kvq_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                start_valid,
    input  logic       [KVQ_STAGE_SEL_W-1:0]                    start_slot,
    input  logic       [                1:0]                    start_half_valid,
    input  logic                                                start_one_group,   // kw = 64
    input  logic                                                start_bank,
    output logic                                                busy,
    // Inverse entries written so far, per store
    output logic       [    KVQ_V_BANKS-1:0][KVQ_V_ENTRY_W-1:0] prepared,
    // Landed bounds
    output logic       [KVQ_STAGE_SEL_W-1:0]                    bound_slot,
    output logic       [                2:0]                    bound_block,
    input  kvq_bound_t [                1:0][             15:0] bound_pair,
    // Inverse scales and middles, entry {store, key group, block}
    input  logic                                                inverse_read,
    input  logic       [                4:0]                    inverse_address,
    output fp32_t      [               15:0]                    inverse_data,
    output bf16_t      [               15:0]                    middle_data,
    // Scale and middle words, entry {store, middle, word}
    input  logic                                                store_read,
    input  logic       [                5:0]                    store_address,
    output gbuf_word_t                                          store_data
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

  assign bound_slot  = slot_q;
  assign bound_block = step_q.block;

  // BOUND SELECT
  logic select_valid_q;
  tag_t select_tag_q;
  kvq_bound_t [STEP_LANES-1:0] bound_next;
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

  // At kw = 64 the halves merge as stored, so an empty half (-inf and +inf) takes no part. A
  // group that is still empty after that saw no key and reads as +0.
  always_comb begin
    for (int lane = 0; lane < STEP_LANES; lane++) begin
      kvq_bound_t low_half;
      kvq_bound_t high_half;
      low_half = bound_pair[0][STEP_LANES*select_tag_q.step.quad+lane];
      high_half = bound_pair[1][STEP_LANES*select_tag_q.step.quad+lane];
      bound_next[lane] = select_tag_q.step.key_group ? high_half : low_half;
      if (one_group_q) begin
        bound_next[lane].hi = kvq_bf16_lt(low_half.hi, high_half.hi) ? high_half.hi : low_half.hi;
        bound_next[lane].lo = kvq_bf16_lt(high_half.lo, low_half.lo) ? high_half.lo : low_half.lo;
      end
      if (!lane_active || kvq_bf16_lt(bound_next[lane].hi, bound_next[lane].lo)) begin
        bound_next[lane] = '0;
      end
    end
  end

  logic bound_valid_q;
  tag_t bound_tag_q;
  kvq_bound_t [STEP_LANES-1:0] bound_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_valid_q <= 1'b0;
    end else begin
      bound_valid_q <= select_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (select_valid_q) begin
      bound_q <= bound_next;
      bound_tag_q <= select_tag_q;
    end
  end

  // MIDDLE AND SCALE PIPELINES
  // The pipelines run in step, so the first one's valid and tag stand for all four.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [STEP_LANES-1:0] result_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  bf16_t [STEP_LANES-1:0] result_middle;
  bf16_t [STEP_LANES-1:0] result_scale;
  fp32_t [STEP_LANES-1:0] result_inverse;
  tag_t result_tag;

  for (genvar lane = 0; lane < STEP_LANES; lane++) begin : g_scale
    /* verilator lint_off UNUSEDSIGNAL */
    tag_t lane_tag;
    /* verilator lint_on UNUSEDSIGNAL */

    cit_kvq_vmid #(
        .META_W($bits(tag_t))
    ) u_vmid (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (bound_valid_q),
        .in_hi      (bound_q[lane].hi),
        .in_lo      (bound_q[lane].lo),
        .in_meta    (bound_tag_q),
        .out_valid  (result_valid[lane]),
        .out_mid    (result_middle[lane]),
        .out_scale  (result_scale[lane]),
        .out_inverse(result_inverse[lane]),
        .out_meta   (lane_tag)
    );

    if (lane == 0) begin : g_tag
      assign result_tag = lane_tag;
    end
  end

  // ENTRY ASSEMBLY
  // An inverse or middle entry holds the 16 lanes of one block and key group. A step gives a
  // quarter of a scale or middle word (4 of its 16 fields), and two steps fill the 8 fields of
  // one key group, which is written whole into the RAM of that key group.
  logic result_any;
  fp32_t [KVQ_BLOCK_LANES-1:0] inverse_collect_q;
  fp32_t [KVQ_BLOCK_LANES-1:0] inverse_collect_next;
  bf16_t [KVQ_BLOCK_LANES-1:0] middle_collect_q;
  bf16_t [KVQ_BLOCK_LANES-1:0] middle_collect_next;
  bf16_t [STEP_LANES-1:0] scale_collect_q;
  logic inverse_write;
  logic half_write;
  logic [4:0] inverse_write_address;
  logic [4:0] half_write_address;
  logic [2*STEP_LANES-1:0][15:0] scale_half_word;
  logic [2*STEP_LANES-1:0][15:0] middle_half_word;

  assign result_any = result_valid[0];

  always_comb begin
    inverse_collect_next = inverse_collect_q;
    middle_collect_next  = middle_collect_q;
    for (int lane = 0; lane < STEP_LANES; lane++) begin
      inverse_collect_next[STEP_LANES*result_tag.step.quad+lane] = result_inverse[lane];
      middle_collect_next[STEP_LANES*result_tag.step.quad+lane]  = result_middle[lane];
    end
  end

  always_ff @(posedge clk) begin
    if (result_any) begin
      inverse_collect_q <= inverse_collect_next;
      middle_collect_q  <= middle_collect_next;
      scale_collect_q   <= result_scale;
    end
  end

  assign inverse_write = result_any && (result_tag.step.quad == 2'(QUADS - 1));
  assign inverse_write_address = {
    result_tag.bank, result_tag.step.key_group, result_tag.step.block
  };
  assign half_write = result_any && result_tag.step.quad[0];
  assign half_write_address = {result_tag.bank, result_tag.step.block, result_tag.step.quad[1]};
  assign scale_half_word = {result_scale, scale_collect_q};
  assign middle_half_word = {
    result_middle, middle_collect_q[STEP_LANES*{result_tag.step.quad[1], 1'b0}+:STEP_LANES]
  };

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

  cit_ram_1r1w #(
      .DEPTH(KVQ_V_BANKS * KVQ_V_ENTRIES),
      .WIDTH(KVQ_BLOCK_LANES * 16)
  ) u_middle_ram (
      .clk  (clk),
      .re   (inverse_read),
      .raddr(inverse_address),
      .rdata(middle_data),
      .we   (inverse_write),
      .waddr(inverse_write_address),
      .wdata(middle_collect_next)
  );

  // WORD RAMS
  // A step writes the scale and middle halves of one key group, and a word read takes one kind
  // for both key groups. RAM 0 holds the scale halves of key group 0 and the middle halves of
  // key group 1, RAM 1 the other two, with the kind as the upper address bit. Each RAM then
  // takes one write and one read per cycle, and its 8,192 bits fill two 64-word macros.
  localparam int unsigned WORD_ENTRIES = 2 * KVQ_V_BANKS * KVQ_V_ENTRIES;
  localparam int unsigned HALF_W = 2 * STEP_LANES * 16;

  logic [1:0][HALF_W-1:0] word_ram_data;  // [RAM]
  logic [1:0][2*STEP_LANES-1:0][15:0] half_data;  // [key group] of the kind read
  logic write_group;
  logic read_middle;

  assign write_group = result_tag.step.key_group;
  assign read_middle = store_address[4];

  for (genvar ram = 0; ram < 2; ram++) begin : g_word_ram
    logic write_middle;

    assign write_middle = write_group ^ 1'(ram);

    cit_ram_1r1w #(
        .DEPTH(WORD_ENTRIES),
        .WIDTH(HALF_W)
    ) u_word_ram (
        .clk  (clk),
        .re   (store_read),
        .raddr({read_middle, store_address[5], store_address[3:0]}),
        .rdata(word_ram_data[ram]),
        .we   (half_write),
        .waddr({write_middle, half_write_address}),
        .wdata(write_middle ? middle_half_word : scale_half_word)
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

  // SCALE AND MIDDLE WORDS
  // Each word holds 8 lanes with both key groups side by side. With one key group the second
  // field of every lane is 0.
  logic word_one_group_q;
  logic word_middle_q;

  always_ff @(posedge clk) begin
    if (store_read) begin
      word_one_group_q <= one_group_bank_q[store_address[5]];
      word_middle_q <= store_address[4];
    end
  end

  // Key group g of the kind read comes from RAM g ^ kind.
  assign half_data[0] = word_ram_data[word_middle_q];
  assign half_data[1] = word_ram_data[!word_middle_q];

  always_comb begin
    for (int lane = 0; lane < 2 * STEP_LANES; lane++) begin
      store_data[32*lane+:16] = half_data[0][lane];
      store_data[32*lane+16+:16] = word_one_group_q ? 16'h0000 : half_data[1][lane];
    end
  end

endmodule
