// Tile manager with the slot allocator, flattened ports for the C++ testbench.
module cit_stmu_tb_top
  import cit_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    // Job fields
    input  logic                             job_valid,
    output logic                             job_ready,
    input  logic [JOB_TAG_W-1:0]             job_tag,
    input  logic                             job_windowed,
    input  logic                             job_head_dim_128,
    input  logic [  HEADS_W-1:0]             job_heads,
    input  logic [    LEN_W-1:0]             job_q_len,
    input  logic [    LEN_W-1:0]             job_kv_len,
    input  logic [         23:0]             job_grid,
    input  logic [          8:0]             job_tile_log2,
    input  logic [          8:0]             job_window,
    input  logic [          5:0]             job_group_log2,
    input  logic [         63:0]             job_q_base,
    input  logic [         63:0]             job_k_base,
    input  logic [         63:0]             job_v_base,
    input  logic [         63:0]             job_o_base,
    input  logic [         23:0]             job_token_stride,
    input  logic [         31:0]             job_q_head_stride,
    input  logic [         31:0]             job_kv_head_stride,
    input  logic [         31:0]             job_row_stride,
    input  logic [         31:0]             job_plane_stride,
    // DMA reads
    output logic                             rd_valid,
    input  logic                             rd_ready,
    output logic [         63:0]             rd_addr,
    output logic [          3:0]             rd_elem_beats,
    output logic [         20:0]             rd_counts,
    output logic [         95:0]             rd_strides,
    output logic [   SLOT_W-1:0]             rd_dest_slot,
    output logic [          2:0]             rd_dest_word_offset,
    // Quantizer
    output logic                             work_valid,
    input  logic                             work_ready,
    output logic [          1:0]             work_kind,
    output logic [   SLOT_W-1:0]             work_stage_slot,
    output logic [    GEN_W-1:0]             work_stage_gen,
    output logic [   SLOT_W-1:0]             work_dest_slot,
    output logic [          9:0]             work_stage_beats,
    output logic [         63:0]             work_row_valid,
    output logic                             work_dest_upper,
    input  logic                             done_valid,
    input  logic                             kvq_dec_valid,
    input  logic [   SLOT_W-1:0]             kvq_dec_slot,
    input  logic [    GEN_W-1:0]             kvq_dec_gen,
    // Cores
    output logic [NUM_CORES-1:0]             post_valid,
    input  logic [NUM_CORES-1:0]             post_ready,
    output logic [NUM_CORES-1:0][       1:0] post_kind,
    output logic [NUM_CORES-1:0][SLOT_W-1:0] post_slot,
    output logic [NUM_CORES-1:0][ GEN_W-1:0] post_gen,
    output logic [NUM_CORES-1:0][       1:0] post_qhalf_valid,
    output logic [NUM_CORES-1:0][       1:0] post_serve,
    output logic [NUM_CORES-1:0][       1:0] post_first,
    output logic [NUM_CORES-1:0][       1:0] post_last,
    output logic [NUM_CORES-1:0][      63:0] post_key_valid,
    output logic [NUM_CORES-1:0][      63:0] post_out0_lo,
    output logic [NUM_CORES-1:0][      63:0] post_out0_hi,
    output logic [NUM_CORES-1:0][      63:0] post_out1_lo,
    output logic [NUM_CORES-1:0][      63:0] post_out1_hi,
    output logic [NUM_CORES-1:0][      20:0] post_out0_shape,
    output logic [NUM_CORES-1:0][      20:0] post_out1_shape,
    input  logic [NUM_CORES-1:0]             core_dec_valid,
    input  logic [NUM_CORES-1:0][SLOT_W-1:0] core_dec_slot,
    input  logic [NUM_CORES-1:0][ GEN_W-1:0] core_dec_gen,
    // Slot state
    output logic [NUM_SLOTS-1:0]             slot_busy,
    // Stall cycles of the residency stage and of KV allocation
    output logic [31:0]                      wait_victim_cycles,
    output logic [31:0]                      wait_ungranted_cycles,
    output logic [31:0]                      wait_room_cycles,
    output logic [31:0]                      wait_alloc_cycles
);

  job_t job;
  logic stmu_gbuf_alloc_valid;
  slot_class_e stmu_gbuf_alloc_class;
  logic gbuf_stmu_alloc_ready;
  logic gbuf_stmu_grant_valid;
  slot_ref_t gbuf_stmu_grant;
  logic stmu_gbuf_grant_ready;
  logic stmu_gbuf_slot_valid;
  slot_op_t stmu_gbuf_slot_op;
  logic gbuf_stmu_slot_ready;
  logic [NUM_KV_SLOTS-1:0] gbuf_stmu_kv_idle;
  dma_rd_req_t rd_req;
  kvq_work_t work;
  core_post_t [NUM_CORES-1:0] post;
  slot_ref_t [NUM_CORES-1:0] core_dec;
  logic accept_enable;

  always_comb begin
    job = '0;
    job.tag = job_tag;
    job.windowed = job_windowed;
    job.head_dim_128 = job_head_dim_128;
    job.group = GROUP_64;
    job.heads = job_heads;
    job.q_len = job_q_len;
    job.kv_len = job_kv_len;
    job.q_base = job_q_base[AXI_ADDR_W-1:0];
    job.k_base = job_k_base[AXI_ADDR_W-1:0];
    job.v_base = job_v_base[AXI_ADDR_W-1:0];
    job.o_base = job_o_base[AXI_ADDR_W-1:0];
    job.token_stride = job_token_stride;
    job.q_head_stride = job_q_head_stride;
    job.kv_head_stride = job_kv_head_stride;
    job.exp_alpha = FP32_ONE;
    {job.grid_t, job.grid_h, job.grid_w} = job_grid;
    {job.tile_log2_t, job.tile_log2_h, job.tile_log2_w} = job_tile_log2;
    {job.window_t, job.window_h, job.window_w} = job_window;
    {job.group_log2_t, job.group_log2_h, job.group_log2_w} = job_group_log2;
    job.row_stride = job_row_stride;
    job.plane_stride = job_plane_stride;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_enable <= 1'b0;
    end else begin
      accept_enable <= 1'b1;
    end
  end

  cit_stmu #(
      .HAS_STA(1'b1)
  ) u_stmu (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cmd_stmu_job_valid   (job_valid),
      .cmd_stmu_job         (job),
      .stmu_cmd_job_ready   (job_ready),
      .stmu_gbuf_alloc_valid(stmu_gbuf_alloc_valid),
      .stmu_gbuf_alloc_class(stmu_gbuf_alloc_class),
      .gbuf_stmu_alloc_ready(gbuf_stmu_alloc_ready),
      .gbuf_stmu_grant_valid(gbuf_stmu_grant_valid),
      .gbuf_stmu_grant      (gbuf_stmu_grant),
      .stmu_gbuf_grant_ready(stmu_gbuf_grant_ready),
      .stmu_gbuf_slot_valid (stmu_gbuf_slot_valid),
      .stmu_gbuf_slot_op    (stmu_gbuf_slot_op),
      .gbuf_stmu_slot_ready (gbuf_stmu_slot_ready),
      .gbuf_stmu_kv_idle    (gbuf_stmu_kv_idle),
      .stmu_dma_rd_valid    (rd_valid),
      .stmu_dma_rd_req      (rd_req),
      .dma_stmu_rd_ready    (rd_ready),
      .stmu_kvq_work_valid  (work_valid),
      .stmu_kvq_work        (work),
      .kvq_stmu_work_ready  (work_ready),
      .kvq_stmu_done_valid  (done_valid),
      .kvq_stmu_done        ('{tag: job_tag, kind: KVQ_Q, dest_slot: '0}),
      .stmu_core_post_valid (post_valid),
      .stmu_core_post       (post),
      .core_stmu_post_ready (post_ready),
      .cmd_unit_drain       ('0),
      .core_stmu_drained    ('1),
      .kvq_stmu_drained     ('1),
      .dma_stmu_rd_idle     ('1),
      .stmu_cmd_drained     ()
  );

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    assign core_dec[core] = '{slot: core_dec_slot[core], gen: core_dec_gen[core]};
    assign post_kind[core] = post[core].kind;
    assign post_slot[core] = post[core].slot;
    assign post_gen[core] = post[core].gen;
    assign post_qhalf_valid[core] = post[core].qhalf_valid;
    assign post_serve[core] = post[core].serve;
    assign post_first[core] = post[core].first;
    assign post_last[core] = post[core].last;
    assign post_key_valid[core] = post[core].key_valid;
    assign post_out0_lo[core] = 64'(post[core].out[0].addr_lo);
    assign post_out0_hi[core] = 64'(post[core].out[0].addr_hi);
    assign post_out1_lo[core] = 64'(post[core].out[1].addr_lo);
    assign post_out1_hi[core] = 64'(post[core].out[1].addr_hi);
    assign post_out0_shape[core] = {
      post[core].out[0].rows, post[core].out[0].run_w, post[core].out[0].run_h
    };
    assign post_out1_shape[core] = {
      post[core].out[1].rows, post[core].out[1].run_w, post[core].out[1].run_h
    };
  end

  cit_gbuf_slots u_slots (
      .clk                  (clk),
      .rst_n                (rst_n),
      .accept_enable        (accept_enable),
      .stmu_gbuf_alloc_valid(stmu_gbuf_alloc_valid),
      .stmu_gbuf_alloc_class(stmu_gbuf_alloc_class),
      .gbuf_stmu_alloc_ready(gbuf_stmu_alloc_ready),
      .gbuf_stmu_grant_valid(gbuf_stmu_grant_valid),
      .gbuf_stmu_grant      (gbuf_stmu_grant),
      .stmu_gbuf_grant_ready(stmu_gbuf_grant_ready),
      .stmu_gbuf_slot_valid (stmu_gbuf_slot_valid),
      .stmu_gbuf_slot_op    (stmu_gbuf_slot_op),
      .gbuf_stmu_slot_ready (gbuf_stmu_slot_ready),
      .kvq_gbuf_dec_valid   (kvq_dec_valid),
      .kvq_gbuf_dec         ('{slot: kvq_dec_slot, gen: kvq_dec_gen}),
      .gbuf_kvq_dec_ready   (),
      .core_gbuf_dec_valid  (core_dec_valid),
      .core_gbuf_dec        (core_dec),
      .gbuf_core_dec_ready  (),
      .gbuf_stmu_kv_idle    (gbuf_stmu_kv_idle)
  );

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      slot_busy[slot] = u_slots.slot_held_q[slot] || (u_slots.slot_count_q[slot] != '0);
    end
  end

  // STALL PROBES
  logic wait_victim;
  logic wait_ungranted;
  logic wait_room;
  logic wait_alloc;

  assign wait_victim = u_stmu.g_window.u_resid.item_valid_q &&
      (u_stmu.g_window.u_resid.item_q.kind == cit_stmu_pkg::VISIT_KV) &&
      !u_stmu.g_window.u_resid.hit && !u_stmu.g_window.u_resid.free_any &&
      u_stmu.g_window.u_resid.out_load_ready && !u_stmu.g_window.u_resid.item_done;
  assign wait_ungranted = wait_victim && u_stmu.g_window.u_resid.settle_done &&
      u_stmu.g_window.u_resid.victim_eligible_q &&
      !u_stmu.g_window.u_resid.granted_q[u_stmu.g_window.u_resid.victim_entry_q];
  assign wait_room = u_stmu.g_window.u_resid.item_valid_q &&
      (u_stmu.g_window.u_resid.item_q.kind == cit_stmu_pkg::VISIT_KV) &&
      u_stmu.g_window.u_resid.hit && !u_stmu.g_window.u_resid.hit_room &&
      u_stmu.g_window.u_resid.out_load_ready;
  assign wait_alloc = stmu_gbuf_alloc_valid && (stmu_gbuf_alloc_class == SLOT_KV) &&
      !gbuf_stmu_alloc_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_victim_cycles <= '0;
      wait_ungranted_cycles <= '0;
      wait_room_cycles <= '0;
      wait_alloc_cycles <= '0;
    end else begin
      wait_victim_cycles <= wait_victim_cycles + 32'(wait_victim);
      wait_ungranted_cycles <= wait_ungranted_cycles + 32'(wait_ungranted);
      wait_room_cycles <= wait_room_cycles + 32'(wait_room);
      wait_alloc_cycles <= wait_alloc_cycles + 32'(wait_alloc);
    end
  end

  assign rd_addr = 64'(rd_req.addr);
  assign rd_elem_beats = rd_req.elem_beats;
  assign rd_counts = {rd_req.count2, rd_req.count1, rd_req.count0};
  assign rd_strides = {rd_req.stride2, rd_req.stride1, rd_req.stride0};
  assign rd_dest_slot = rd_req.dest_slot;
  assign rd_dest_word_offset = rd_req.dest_word_offset;
  assign work_kind = work.kind;
  assign work_stage_slot = work.stage_slot;
  assign work_stage_gen = work.stage_gen;
  assign work_dest_slot = work.dest_slot;
  assign work_stage_beats = work.stage_beats;
  assign work_row_valid = work.row_valid;
  assign work_dest_upper = work.dest_upper;

endmodule
