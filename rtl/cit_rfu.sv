// Online softmax, exp and output update on sixteen shared Sub-Mul-Add elements.
module cit_rfu
  import cit_pkg::*;
  import cit_fp_pkg::*;
#(
    parameter bit HAS_SKIP = 1
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   fmcu_rfu_result_valid,
    input  fmcu_result_t                           fmcu_rfu_result,
    input  logic                                   sas_rfu_oprev_valid,
    input  logic         [NUM_DPUS-1:0][1:0][31:0] sas_rfu_oprev,
    input  fp32_t                                  cmd_core_zero_threshold,
    output logic                                   rfu_sas_score_credit,
    output logic                                   rfu_pquant_p_valid,
    output rfu_p_t                                 rfu_pquant_p,
    output logic                                   rfu_sas_o_valid,
    output rfu_o_t                                 rfu_sas_o,
    output logic                                   rfu_post_o_valid,
    output rfu_o_t                                 rfu_post_o,
    output logic                                   rfu_post_l_valid,
    output rfu_l_t                                 rfu_post_l
);

  localparam int unsigned ENTRIES = NUM_DPUS * 2;  // row halves of a row group
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned NUM_ELEMENTS = 16;
  localparam int unsigned CHUNKS = TILE_KEYS / NUM_ELEMENTS;
  localparam int unsigned CHUNK_W = $clog2(CHUNKS);
  localparam int unsigned ML_DEPTH = 2 * NUM_ROW_GROUPS;  // bank and row group
  localparam int unsigned R_ADDR_W = TILE_TAG_W + 4;  // tag and row group
  localparam int unsigned WORD_W = ENTRIES * 32;

  typedef logic [ENTRIES-1:0][31:0] entry_word_t;

  // Row half on its way through the row-sum tree
  typedef struct packed {
    logic               slot;
    logic [ENTRY_W-1:0] entry;
    logic               last;
  } sum_context_t;

  // Two buffers and two processing slots alternate in step, so one index names both.
  if (RFU_SCORE_BUFS != 2) begin : g_bad_buffer_count
    $error("cit_rfu is written for two score buffers");
  end

  mac_side_t   side;
  entry_word_t result_word;
  logic        qk_beat;
  logic        pv_beat;

  assign side        = fmcu_rfu_result.side;
  assign result_word = fmcu_rfu_result.value;
  assign qk_beat     = fmcu_rfu_result_valid && (side.op == OP_QK);
  assign pv_beat     = fmcu_rfu_result_valid && (side.op == OP_PV);

  // SCORE BUFFERS
  logic        [          1:0] full;
  mac_side_t                   prep_side;
  entry_word_t                 prep_tile_max;
  logic        [TILE_KEYS-1:0] prep_key_valid;
  entry_word_t                 chunk_scores;  // keys of the chunk, one entry
  logic                        run_finish;
  logic                        run_buf_q;
  logic                        prep_buf_q;
  mac_side_t   [          1:0] buffer_side;
  logic                        chunk_read;
  logic        [  CHUNK_W-1:0] chunk_q;
  logic        [  ENTRY_W-1:0] chunk_entry;

  cit_rfu_scores u_scores (
      .clk(clk),
      .rst_n(rst_n),
      .qk_beat(qk_beat),
      .side(side),
      .result_word(result_word),
      .run_buf(run_buf_q),
      .run_release(run_finish),
      .chunk_read(chunk_read),
      .chunk_index(chunk_q),
      .chunk_entry(chunk_entry),
      .full(full),
      .view_buf(prep_buf_q),
      .view_side(prep_side),
      .buffer_side(buffer_side),
      .view_tile_max(prep_tile_max),
      .view_key_valid(prep_key_valid),
      .chunk_scores(chunk_scores)
  );

  // ROW STATE RAMS
  logic                               state_read;
  logic        [$clog2(ML_DEPTH)-1:0] state_raddr;
  entry_word_t                        m_rdata;
  entry_word_t                        l_rdata;
  logic                               m_write;
  logic        [$clog2(ML_DEPTH)-1:0] m_waddr;
  entry_word_t                        m_wdata;
  logic                               l_write;
  logic        [$clog2(ML_DEPTH)-1:0] l_waddr;
  entry_word_t                        l_wdata;

  cit_ram_1r1w #(
      .DEPTH(ML_DEPTH),
      .WIDTH(WORD_W)
  ) u_m_ram (
      .clk(clk),
      .re(state_read),
      .raddr(state_raddr),
      .rdata(m_rdata),
      .we(m_write),
      .waddr(m_waddr),
      .wdata(m_wdata)
  );

  cit_ram_1r1w #(
      .DEPTH(ML_DEPTH),
      .WIDTH(WORD_W)
  ) u_l_ram (
      .clk(clk),
      .re(state_read),
      .raddr(state_raddr),
      .rdata(l_rdata),
      .we(l_write),
      .waddr(l_waddr),
      .wdata(l_wdata)
  );

  // ROW GROUP PREPARATION
  // A full buffer reads its row state and fills its slot while the previous row group still
  // runs, so exp chunks of consecutive row groups follow without a gap.
  logic                      prep_read_q;
  logic      [          1:0] prepared_q;
  logic                      prep_begin;
  logic                      row_state_pending;
  logic      [          1:0] slot_busy_q;
  logic      [          1:0] slot_set_busy;
  logic      [          1:0] slot_clear_busy;

  mac_side_t                 slot_side_q       [2];
  logic      [TILE_KEYS-1:0] slot_key_valid_q  [2];
  fp32_t                     slot_m_old_q      [2] [ENTRIES];
  fp32_t                     slot_m_new_q      [2] [ENTRIES];
  fp32_t                     l_work_q          [2] [ENTRIES];

  // prep_buf_q steers every score and slot word of the buffer, so the start decision reads its
  // own copy of it and the buffer sides directly. Through the shared select it missed timing
  // into the state RAM read enable.
  logic                      prep_pick_q;

  // A row group waits while its previous tile's row sum is still on its way to the l RAM.
  assign row_state_pending = slot_busy_q[!prep_pick_q] &&
      (slot_side_q[!prep_pick_q].bank == buffer_side[prep_pick_q].bank) &&
      (slot_side_q[!prep_pick_q].row_group == buffer_side[prep_pick_q].row_group);
  assign prep_begin = !prep_read_q && full[prep_pick_q] && !slot_busy_q[prep_pick_q] &&
      !row_state_pending;
  assign state_read = prep_begin;
  assign state_raddr = {prep_side.bank, prep_side.row_group};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_buf_q  <= 1'b0;
      prep_pick_q <= 1'b0;
      prep_read_q <= 1'b0;
    end else begin
      prep_read_q <= prep_begin;
      if (prep_read_q) begin
        prep_buf_q  <= !prep_buf_q;
        prep_pick_q <= !prep_pick_q;
      end
    end
  end

  // EXP ISSUE
  logic             run_active_q;
  logic             run_next_buf;
  logic             run_start;
  logic [ENTRY_W:0] r_count_q;
  logic             chunk_pending_q;
  logic [      2:0] row_q;
  logic             half_q;
  logic             chunk_issue;
  logic             chunk_last;
  logic             credit_q;
  logic [      1:0] run_halves;
  logic [      1:0] next_halves;

  assign run_halves = slot_side_q[run_buf_q].half_valid;

  // A chunk reads its scores a cycle ahead of the elements, so it yields to an update beat
  // arriving now, which takes the elements in the next cycle.
  assign chunk_issue = run_active_q && chunk_pending_q && !pv_beat;
  assign chunk_read = chunk_issue;
  assign chunk_entry = {row_q, half_q};
  assign chunk_last = (chunk_q == CHUNK_W'(CHUNKS - 1)) && (row_q == 3'(NUM_DPUS - 1)) &&
      (half_q || !run_halves[1]);

  // The row group ends in the cycle of its last chunk and last rescale issue.
  assign run_finish = run_active_q && (r_count_q >= (ENTRY_W + 1)'(ENTRIES - 1)) &&
      (!chunk_pending_q || (chunk_issue && chunk_last));
  assign run_next_buf = run_active_q ? !run_buf_q : run_buf_q;
  assign run_start = prepared_q[run_next_buf] && (!run_active_q || run_finish);
  assign next_halves = slot_side_q[run_next_buf].half_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prepared_q      <= '0;
      run_active_q    <= 1'b0;
      run_buf_q       <= 1'b0;
      r_count_q       <= '0;
      chunk_pending_q <= 1'b0;
      row_q           <= '0;
      half_q          <= 1'b0;
      chunk_q         <= '0;
      credit_q        <= 1'b0;
    end else begin
      credit_q <= run_finish;
      if (prep_read_q) begin
        prepared_q[prep_buf_q] <= 1'b1;
      end
      if (run_active_q && (r_count_q != (ENTRY_W + 1)'(ENTRIES))) begin
        r_count_q <= r_count_q + 1'b1;
      end
      if (chunk_issue) begin
        chunk_q <= chunk_q + 1'b1;
        if (chunk_q == CHUNK_W'(CHUNKS - 1)) begin
          if (!half_q && run_halves[1] && run_halves[0]) begin
            half_q <= 1'b1;
          end else begin
            half_q <= !run_halves[0];
            row_q  <= row_q + 1'b1;
          end
        end
        if (chunk_last) begin
          chunk_pending_q <= 1'b0;
        end
      end
      if (run_finish) begin
        run_active_q <= 1'b0;
        run_buf_q    <= !run_buf_q;
      end
      if (run_start) begin
        prepared_q[run_next_buf] <= 1'b0;
        run_active_q             <= 1'b1;
        r_count_q                <= '0;
        chunk_pending_q          <= |next_halves;
        row_q                    <= '0;
        half_q                   <= !next_halves[0];
        chunk_q                  <= '0;
      end
    end
  end

  assign rfu_sas_score_credit = credit_q;

  // m_new and the slot copy of the buffer's context
  entry_word_t start_m_old;
  entry_word_t start_m_new;
  logic        start_now;
  logic        start_slot;

  assign start_now  = prep_read_q;
  assign start_slot = prep_buf_q;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      start_m_old[entry] = prep_side.first_tile ? FP32_NEG_INF : m_rdata[entry];
      if (prep_side.half_valid[entry%2]) begin
        start_m_new[entry] = fp32_max(start_m_old[entry], prep_tile_max[entry]);
      end else begin
        start_m_new[entry] = start_m_old[entry];
      end
      m_wdata[entry] = start_m_new[entry];
    end
  end

  assign m_write = start_now;
  assign m_waddr = {prep_side.bank, prep_side.row_group};

  // Slot flops
  logic                l_done_valid;
  logic                l_done_slot;
  logic  [ENTRY_W-1:0] l_done_entry;
  fp32_t               l_done_value;
  logic                r_done_valid;
  logic                r_done_slot;
  logic  [ENTRY_W-1:0] r_done_entry;
  fp32_t               r_done_value;

  always_ff @(posedge clk) begin
    if (start_now) begin
      slot_side_q[start_slot]      <= prep_side;
      slot_key_valid_q[start_slot] <= prep_key_valid;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        slot_m_old_q[start_slot][entry] <= start_m_old[entry];
        slot_m_new_q[start_slot][entry] <= start_m_new[entry];
        // A first tile starts from l = 0, so an idle head half reads 0 and not stale RAM.
        l_work_q[start_slot][entry] <= prep_side.first_tile ? FP32_ZERO : l_rdata[entry];
      end
    end
    if (l_done_valid) begin
      l_work_q[l_done_slot][l_done_entry] <= l_done_value;
    end
  end

  always_comb begin
    slot_set_busy = '0;
    slot_set_busy[prep_pick_q] = prep_begin;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q <= '0;
    end else begin
      slot_busy_q <= (slot_busy_q & ~slot_clear_busy) | slot_set_busy;
    end
  end

  // EXPONENT UNIT
  logic                        rescale_issue;
  logic         [ ENTRY_W-1:0] rescale_entry;
  logic                        r_write;
  logic         [R_ADDR_W-1:0] r_waddr;
  entry_word_t                 r_rdata;
  sum_context_t                sum_context;
  fp32_t                       sum_r;

  assign rescale_issue = run_active_q && (r_count_q != (ENTRY_W + 1)'(ENTRIES));
  assign rescale_entry = r_count_q[ENTRY_W-1:0];

  cit_rfu_rescale #(
      .HAS_SKIP(HAS_SKIP)
  ) u_rescale (
      .clk(clk),
      .rst_n(rst_n),
      .threshold(cmd_core_zero_threshold),
      .issue(rescale_issue),
      .issue_slot(run_buf_q),
      .issue_entry(rescale_entry),
      .issue_m_old(slot_m_old_q[run_buf_q][rescale_entry]),
      .issue_m_new(slot_m_new_q[run_buf_q][rescale_entry]),
      .issue_alpha(slot_side_q[run_buf_q].exp_alpha),
      .issue_tag(slot_side_q[run_buf_q].tag),
      .issue_row_group(slot_side_q[run_buf_q].row_group),
      .done_valid(r_done_valid),
      .done_slot(r_done_slot),
      .done_entry(r_done_entry),
      .done_value(r_done_value),
      .word_write(r_write),
      .word_addr(r_waddr),
      .lookup_slot(sum_context.slot),
      .lookup_entry(sum_context.entry),
      .lookup_r(sum_r),
      .update_read(pv_beat),
      .update_addr({side.tag, side.row_group}),
      .update_r(r_rdata)
  );

  // ELEMENT INPUT SELECT
  typedef struct packed {
    logic               slot;
    logic [2:0]         row;
    logic               half;
    logic [CHUNK_W-1:0] chunk;
    logic               last;
  } chunk_context_t;

  logic           chunk_valid_s1;
  chunk_context_t chunk_s1;

  typedef struct packed {
    tile_tag_t  tag;
    logic [3:0] row_group;
    logic [5:0] index;
    logic       last_beat;
    logic       first_tile;
    logic       last_tile;
    logic       bank;
    logic [1:0] half_valid;
    group_e     group;
  } update_side_t;

  logic         pv_valid_s1;
  update_side_t pv_side_s1;
  entry_word_t  pv_value_s1;
  entry_word_t  pv_old_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_valid_s1 <= 1'b0;
      pv_valid_s1    <= 1'b0;
    end else begin
      chunk_valid_s1 <= chunk_issue;
      pv_valid_s1    <= pv_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (chunk_issue) begin
      chunk_s1 <= '{
          slot: run_buf_q,
          row: row_q,
          half: half_q,
          chunk: chunk_q,
          last: chunk_last
      };
    end
    if (pv_beat) begin
      pv_side_s1 <= '{
          tag: side.tag,
          row_group: side.row_group,
          index: side.index,
          last_beat: side.last_beat,
          first_tile: side.first_tile,
          last_tile: side.last_tile,
          bank: side.bank,
          half_valid: side.half_valid,
          group: side.group
      };
      pv_value_s1 <= result_word;
    end
    // Old O is not sent on a first tile, so its flops keep their last value.
    if (pv_beat && sas_rfu_oprev_valid) begin
      pv_old_s1 <= sas_rfu_oprev;
    end
  end

  logic                     element_valid;
  logic                     element_exp;
  logic                     element_first;
  logic  [NUM_ELEMENTS-1:0] element_skip;
  logic  [NUM_ELEMENTS-1:0] element_force_zero;
  fp32_t                    element_a          [NUM_ELEMENTS];
  fp32_t                    element_b          [NUM_ELEMENTS];
  fp32_t                    element_c          [NUM_ELEMENTS];
  fp32_t                    element_e          [NUM_ELEMENTS];
  logic  [     ENTRY_W-1:0] chunk_entry_s1;
  logic  [   TILE_KEYS-1:0] chunk_key_valid_s1;
  fp32_t                    chunk_m_new_s1;

  assign chunk_entry_s1 = {chunk_s1.row, chunk_s1.half};
  assign chunk_key_valid_s1 = slot_key_valid_q[chunk_s1.slot];
  assign chunk_m_new_s1 = slot_m_new_q[chunk_s1.slot][chunk_entry_s1];

  // Lane a + 64 rescales with head half 1 only when that half is active (d = 64).
  always_comb begin
    element_valid = pv_valid_s1 || chunk_valid_s1;
    element_exp   = !pv_valid_s1;
    element_first = pv_valid_s1 && pv_side_s1.first_tile;
    for (int lane = 0; lane < NUM_ELEMENTS; lane++) begin
      if (pv_valid_s1) begin
        element_a[lane] = pv_old_s1[lane];
        element_b[lane] = FP32_ZERO;
        element_c[lane] = pv_side_s1.half_valid[1] ? r_rdata[lane] : r_rdata[lane&~1];
        element_e[lane] = pv_value_s1[lane];
        element_skip[lane] = element_c[lane] == FP32_ONE;
        element_force_zero[lane] = 1'b0;
      end else begin
        element_a[lane] = chunk_scores[lane];
        element_b[lane] = chunk_m_new_s1;
        element_c[lane] = slot_side_q[chunk_s1.slot].exp_alpha;
        element_e[lane] = FP32_EXP_BETA;
        element_skip[lane] = 1'b0;
        element_force_zero[lane] = !chunk_key_valid_s1[NUM_ELEMENTS*chunk_s1.chunk+lane];
      end
    end
  end

  // ELEMENTS
  // The elements run in lockstep, so lane 0's valid stands for all of them.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [NUM_ELEMENTS-1:0] element_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  entry_word_t                    element_y;

  for (genvar lane = 0; lane < NUM_ELEMENTS; lane++) begin : g_element
    cit_rfu_rfe #(
        .HAS_SKIP(HAS_SKIP)
    ) u_rfe (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(element_valid),
        .in_exp(element_exp),
        .in_skip_mul(element_skip[lane]),
        .in_first(element_first),
        .in_force_one(1'b0),
        .in_force_zero(element_force_zero[lane]),
        .in_a(element_a[lane]),
        .in_b(element_b[lane]),
        .in_c(element_c[lane]),
        .in_e(element_e[lane]),
        .threshold(cmd_core_zero_threshold),
        .out_valid(element_out_valid[lane]),
        .out_y(element_y[lane])
    );
  end

  // Context beside the elements
  typedef struct packed {
    logic           pv;
    tile_tag_t      tag;
    logic [3:0]     row_group;
    logic [5:0]     lane;
    logic           last_tile;
    logic           bank;
    logic           last_beat;
    chunk_context_t chunk;
    group_e         group;
  } element_context_t;

  element_context_t element_context_in;
  element_context_t element_context_q  [  1:RFE_LATENCY];
  logic             element_valid_q    [1:RFE_LATENCY-1];

  always_comb begin
    if (pv_valid_s1) begin
      element_context_in = '{
          pv: 1'b1,
          tag: pv_side_s1.tag,
          row_group: pv_side_s1.row_group,
          lane: pv_side_s1.index,
          last_tile: pv_side_s1.last_tile,
          bank: pv_side_s1.bank,
          last_beat: pv_side_s1.last_beat,
          chunk: chunk_s1,
          group: pv_side_s1.group
      };
    end else begin
      element_context_in = '{
          pv: 1'b0,
          tag: slot_side_q[chunk_s1.slot].tag,
          row_group: slot_side_q[chunk_s1.slot].row_group,
          lane: '0,
          last_tile: slot_side_q[chunk_s1.slot].last_tile,
          bank: slot_side_q[chunk_s1.slot].bank,
          last_beat: chunk_s1.last,
          chunk: chunk_s1,
          group: slot_side_q[chunk_s1.slot].group
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage < RFE_LATENCY; stage++) begin
        element_valid_q[stage] <= 1'b0;
      end
    end else begin
      element_valid_q[1] <= element_valid;
      for (int stage = 2; stage < RFE_LATENCY; stage++) begin
        element_valid_q[stage] <= element_valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (element_valid) begin
      element_context_q[1] <= element_context_in;
    end
    for (int stage = 2; stage <= RFE_LATENCY; stage++) begin
      if (element_valid_q[stage-1]) begin
        element_context_q[stage] <= element_context_q[stage-1];
      end
    end
  end

  // OUTPUTS
  element_context_t out_context;
  logic             out_valid;
  rfu_o_t           out_o;

  assign out_context = element_context_q[RFE_LATENCY];
  assign out_valid = element_out_valid[0];

  assign out_o = '{
          tag: out_context.tag,
          row_group: out_context.row_group,
          lane: out_context.lane,
          last_tile: out_context.last_tile,
          bank: out_context.bank,
          last_beat: out_context.last_beat,
          o: element_y
      };

  assign rfu_sas_o_valid = out_valid && out_context.pv && !out_context.last_tile;
  assign rfu_post_o_valid = out_valid && out_context.pv && out_context.last_tile;
  assign rfu_sas_o = out_o;
  assign rfu_post_o = out_o;

  assign rfu_pquant_p_valid = out_valid && !out_context.pv;
  assign rfu_pquant_p = '{
          tag: out_context.tag,
          row_group: out_context.row_group,
          row: out_context.chunk.row,
          half: out_context.chunk.half,
          chunk: out_context.chunk.chunk,
          last: out_context.chunk.last,
          group: out_context.group,
          p: element_y
      };

  // ROW SUM
  sum_context_t l_context;
  logic         sum_valid;
  logic         l_valid;
  fp32_t        l_new;

  cit_rfu_rowsum #(
      .CONTEXT_W($bits(sum_context_t))
  ) u_rowsum (
      .clk(clk),
      .rst_n(rst_n),
      .chunk_valid(rfu_pquant_p_valid),
      .chunk_index(out_context.chunk.chunk),
      .chunk_context({
        out_context.chunk.slot,
        out_context.chunk.row,
        out_context.chunk.half,
        out_context.chunk.last
      }),
      .chunk_p(element_y),
      .sum_valid(sum_valid),
      .sum_context(sum_context),
      .sum_l_old(l_work_q[sum_context.slot][sum_context.entry]),
      .sum_r(sum_r),
      .sum_first(slot_side_q[sum_context.slot].first_tile),
      .l_valid(l_valid),
      .l_context(l_context),
      .l_new(l_new)
  );

  assign l_done_valid = l_valid;
  assign l_done_slot  = l_context.slot;
  assign l_done_entry = l_context.entry;
  assign l_done_value = l_new;

  // Row group final: write l back and hand it to Post on the block's last tile.
  logic       l_final;
  logic       l_bank;
  logic [3:0] l_row_group;
  logic       l_last_tile;

  assign l_final     = l_valid && l_context.last;
  assign l_bank      = slot_side_q[l_context.slot].bank;
  assign l_row_group = slot_side_q[l_context.slot].row_group;
  assign l_last_tile = slot_side_q[l_context.slot].last_tile;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      l_wdata[entry] = l_work_q[l_context.slot][entry];
    end
    l_wdata[l_context.entry] = l_new;
  end

  assign l_write = l_final;
  assign l_waddr = {l_bank, l_row_group};

  always_comb begin
    slot_clear_busy = '0;
    slot_clear_busy[l_context.slot] = l_final;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rfu_post_l_valid <= 1'b0;
    end else begin
      rfu_post_l_valid <= l_final && l_last_tile;
    end
  end

  always_ff @(posedge clk) begin
    if (l_final) begin
      rfu_post_l <= '{bank: l_bank, row_group: l_row_group, l: l_wdata};
    end
  end

endmodule
