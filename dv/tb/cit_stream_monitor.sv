// Testbench monitor: passes every accepted transfer of the tile manager's streams to the C++ harness.
module cit_stream_monitor
  import cit_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             job_valid,
    input logic                             job_ready,
    input job_t                             job,
    input logic                             rd_valid,
    input logic                             rd_ready,
    input dma_rd_req_t                      rd_req,
    input logic                             work_valid,
    input logic                             work_ready,
    input kvq_work_t                        work,
    input logic                             done_valid,
    input kvq_done_t                        done,
    input logic                             land_valid,
    input gbuf_wr_req_t                     land,
    input logic                             slot_valid,
    input logic                             slot_ready,
    input slot_op_t                         slot_op,
    input logic       [NUM_CORES-1:0]       post_valid,
    input logic       [NUM_CORES-1:0]       post_ready,
    input core_post_t [NUM_CORES-1:0]       post,
    input logic       [NUM_CORES-1:0]       dec_valid,
    input logic       [NUM_CORES-1:0]       dec_ready,
    input slot_ref_t  [NUM_CORES-1:0]       dec,
    input logic       [NUM_JOB_TAGS-1:0]    unit_drain,
    input logic       [NUM_JOB_TAGS-1:0]    drain_settled
);

  import "DPI-C" function void cit_monitor_present();

  import "DPI-C" function void cit_monitor_job(
    input int     tag,
    input int     windowed,
    input int     head_dim_128,
    input int     heads,
    input longint q_base,
    input longint k_base,
    input longint v_base,
    input longint o_base,
    input int     int8_out
  );

  import "DPI-C" function void cit_monitor_read(
    input int     tag,
    input longint addr,
    input int     elem_beats,
    input int     count0,
    input longint stride0,
    input int     count1,
    input longint stride1,
    input int     count2,
    input longint stride2,
    input int     dest_slot,
    input int     dest_word_offset
  );

  import "DPI-C" function void cit_monitor_work(
    input int     tag,
    input int     kind,
    input int     head_dim_128,
    input int     stage_slot,
    input int     stage_beats,
    input longint row_valid,
    input int     half_valid,
    input int     dest_slot,
    input int     dest_upper
  );

  import "DPI-C" function void cit_monitor_done(
    input int kind,
    input int dest_slot,
    input int tag
  );

  import "DPI-C" function void cit_monitor_land(input int addr);

  import "DPI-C" function void cit_monitor_slot_add(
    input int slot,
    input int gen,
    input int count,
    input int waited
  );

  import "DPI-C" function void cit_monitor_slot_release(
    input int slot,
    input int gen
  );

  import "DPI-C" function void cit_monitor_slot_dec(
    input int slot,
    input int gen
  );

  import "DPI-C" function void cit_monitor_post(
    input int     core,
    input int     kind,
    input int     tag,
    input int     slot,
    input int     gen,
    input int     head_dim_128,
    input int     half_valid,
    input int     qhalf_valid,
    input longint key_valid,
    input int     serve,
    input int     first,
    input int     last,
    input int     int8_out
  );

  import "DPI-C" function void cit_monitor_drain(
    input int tags,
    input int settled
  );

  import "DPI-C" function void cit_monitor_offers(
    input int read_clean,
    input int work_clean,
    input int post_clean
  );

  initial cit_monitor_present();

  // OFFERS HELD FROM BEFORE A DRAIN
  // A sender keeps an item valid until its handshake, so an item offered before its tag's drain
  // began may still be taken afterwards. The clean flags mark such items for the harness.
  logic                    rd_held_q;
  logic                    rd_clean_q;
  logic                    work_held_q;
  logic                    work_clean_q;
  logic [   NUM_CORES-1:0] post_held_q;
  logic [   NUM_CORES-1:0] post_clean_q;
  logic                    slot_held_q;
  int unsigned             slot_waited_q;  // cycles the operation taken now was offered before

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_held_q     <= 1'b0;
      rd_clean_q    <= 1'b0;
      work_held_q   <= 1'b0;
      work_clean_q  <= 1'b0;
      post_held_q   <= '0;
      post_clean_q  <= '0;
      slot_held_q   <= 1'b0;
      slot_waited_q <= 0;
    end else begin
      slot_held_q <= slot_valid && !slot_ready;
      if (slot_valid && !slot_ready) begin
        slot_waited_q <= slot_held_q ? slot_waited_q + 1 : 1;
      end
      rd_held_q   <= rd_valid && !rd_ready;
      work_held_q <= work_valid && !work_ready;
      post_held_q <= post_valid & ~post_ready;
      if (rd_valid && !rd_held_q) begin
        rd_clean_q <= !unit_drain[rd_req.tag];
      end
      if (work_valid && !work_held_q) begin
        work_clean_q <= !unit_drain[work.tag];
      end
      for (int core = 0; core < NUM_CORES; core++) begin
        if (post_valid[core] && !post_held_q[core]) begin
          post_clean_q[core] <= !unit_drain[post[core].tag];
        end
      end
    end
  end

  // ACCEPTED TRANSFERS
  // The drain vector goes first, because the units see a drain bit in the cycle it rises
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cit_monitor_drain(int'(unit_drain), int'(drain_settled));
      cit_monitor_offers(int'(rd_held_q && rd_clean_q), int'(work_held_q && work_clean_q),
                         int'(post_held_q & post_clean_q));
      if (job_valid && job_ready) begin
        cit_monitor_job(int'(job.tag), int'(job.windowed), int'(job.head_dim_128), int'(job.heads),
                        longint'(job.q_base), longint'(job.k_base), longint'(job.v_base),
                        longint'(job.o_base), int'(job.int8_out));
      end
      if (work_valid && work_ready) begin
        cit_monitor_work(int'(work.tag), int'(work.kind), int'(work.head_dim_128),
                         int'(work.stage_slot), int'(work.stage_beats), longint'(work.row_valid),
                         int'(work.half_valid), int'(work.dest_slot), int'(work.dest_upper));
      end
      if (rd_valid && rd_ready) begin
        cit_monitor_read(int'(rd_req.tag), longint'(rd_req.addr), int'(rd_req.elem_beats),
                         int'(rd_req.count0), longint'(rd_req.stride0), int'(rd_req.count1),
                         longint'(rd_req.stride1), int'(rd_req.count2), longint'(rd_req.stride2),
                         int'(rd_req.dest_slot), int'(rd_req.dest_word_offset));
      end
      if (land_valid) cit_monitor_land(int'(land.addr));
      if (done_valid) cit_monitor_done(int'(done.kind), int'(done.dest_slot), int'(done.tag));

      // A post's count is raised before its pushes, so adds go ahead of the posts of the same cycle
      if (slot_valid && slot_ready && slot_op.op == SLOT_OP_ADD) begin
        cit_monitor_slot_add(int'(slot_op.slot), int'(slot_op.gen), int'(slot_op.count),
                             slot_held_q ? int'(slot_waited_q) : 0);
      end
      for (int core = 0; core < NUM_CORES; core++) begin
        if (dec_valid[core] && dec_ready[core]) begin
          cit_monitor_slot_dec(int'(dec[core].slot), int'(dec[core].gen));
        end
      end
      if (slot_valid && slot_ready && slot_op.op == SLOT_OP_RELEASE) begin
        cit_monitor_slot_release(int'(slot_op.slot), int'(slot_op.gen));
      end
      for (int core = 0; core < NUM_CORES; core++) begin
        if (post_valid[core] && post_ready[core]) begin
          cit_monitor_post(core, int'(post[core].kind), int'(post[core].tag), int'(post[core].slot),
                           int'(post[core].gen), int'(post[core].head_dim_128),
                           int'(post[core].half_valid), int'(post[core].qhalf_valid),
                           longint'(post[core].key_valid), int'(post[core].serve),
                           int'(post[core].first), int'(post[core].last),
                           int'(post[core].int8_out));
        end
      end
    end
  end

endmodule

bind cit_top cit_stream_monitor u_stream_monitor (
    .clk       (clk),
    .rst_n     (rst_n_sync),
    .job_valid (cmd_stmu_job_valid),
    .job_ready (stmu_cmd_job_ready),
    .job       (cmd_stmu_job),
    .rd_valid  (stmu_dma_rd_valid),
    .rd_ready  (dma_stmu_rd_ready),
    .rd_req    (stmu_dma_rd_req),
    .work_valid(stmu_kvq_work_valid),
    .work_ready(kvq_stmu_work_ready),
    .work      (stmu_kvq_work),
    .done_valid(kvq_stmu_done_valid),
    .done      (kvq_stmu_done),
    .land_valid(dma_kvq_land_valid),
    .land      (dma_gbuf_wr_req),
    .slot_valid(stmu_gbuf_slot_valid),
    .slot_ready(gbuf_stmu_slot_ready),
    .slot_op   (stmu_gbuf_slot_op),
    .post_valid(stmu_core_post_valid),
    .post_ready(core_stmu_post_ready),
    .post      (stmu_core_post),
    .dec_valid (core_gbuf_dec_valid),
    .dec_ready (gbuf_core_dec_ready),
    .dec       (core_gbuf_dec),
    .unit_drain(cmd_unit_drain),
    .drain_settled(stmu_cmd_drained)
);
