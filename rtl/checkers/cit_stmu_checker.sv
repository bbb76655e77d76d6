// Bound assertions for the tile manager.
module cit_stmu_checker
  import cit_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           cmd_stmu_job_valid,
    input job_t                           cmd_stmu_job,
    input logic                           stmu_cmd_job_ready,
    input logic                           stmu_gbuf_alloc_valid,
    input slot_class_e                    stmu_gbuf_alloc_class,
    input logic                           gbuf_stmu_alloc_ready,
    input logic                           gbuf_stmu_grant_valid,
    input slot_ref_t                      gbuf_stmu_grant,
    input logic                           stmu_gbuf_grant_ready,
    input logic                           stmu_gbuf_slot_valid,
    input slot_op_t                       stmu_gbuf_slot_op,
    input logic                           gbuf_stmu_slot_ready,
    input logic                           stmu_dma_rd_valid,
    input dma_rd_req_t                    stmu_dma_rd_req,
    input logic                           dma_stmu_rd_ready,
    input logic                           stmu_kvq_work_valid,
    input kvq_work_t                      stmu_kvq_work,
    input logic                           kvq_stmu_work_ready,
    input logic        [   NUM_CORES-1:0] stmu_core_post_valid,
    input core_post_t  [   NUM_CORES-1:0] stmu_core_post,
    input logic        [   NUM_CORES-1:0] core_stmu_post_ready,
    input logic        [NUM_KV_SLOTS-1:0] gbuf_stmu_kv_idle,
    input logic                           resid_op_valid,
    input logic                           resid_op_ready,
    input logic                           resid_op_evict,
    // Only the slot of a release is checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_op_t                       resid_op,
    /* verilator lint_on UNUSEDSIGNAL */
    // Abort drain
    input logic        [NUM_JOB_TAGS-1:0] cmd_unit_drain,
    input logic        [NUM_JOB_TAGS-1:0] stmu_cmd_drained,
    input job_tag_t                       alloc_tag,
    input logic                           issue_hold_write,
    input slot_ref_t                      issue_hold_slot,
    input job_tag_t                       issue_hold_tag,
    input logic                           issue_op_valid,
    input logic                           issue_op_ready,
    input logic                           drain_op_valid,
    input logic                           drain_op_ready,
    // The count of a release is not used.
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_op_t                       drain_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input job_tag_t                       drain_op_tag
);

  // disable iff reads the asynchronous reset, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */

  // HANDSHAKES
  cit_hs_checker #(
      .WIDTH($bits(job_t))
  ) u_job_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (cmd_stmu_job_valid),
      .ready  (stmu_cmd_job_ready),
      .payload(cmd_stmu_job)
  );

  cit_hs_checker #(
      .WIDTH($bits(slot_class_e))
  ) u_alloc_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (stmu_gbuf_alloc_valid),
      .ready  (gbuf_stmu_alloc_ready),
      .payload(stmu_gbuf_alloc_class)
  );

  cit_hs_checker #(
      .WIDTH($bits(slot_ref_t))
  ) u_grant_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (gbuf_stmu_grant_valid),
      .ready  (stmu_gbuf_grant_ready),
      .payload(gbuf_stmu_grant)
  );

  cit_hs_checker #(
      .WIDTH($bits(slot_op_t))
  ) u_slot_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (stmu_gbuf_slot_valid),
      .ready  (gbuf_stmu_slot_ready),
      .payload(stmu_gbuf_slot_op)
  );

  cit_hs_checker #(
      .WIDTH($bits(dma_rd_req_t))
  ) u_read_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (stmu_dma_rd_valid),
      .ready  (dma_stmu_rd_ready),
      .payload(stmu_dma_rd_req)
  );

  cit_hs_checker #(
      .WIDTH($bits(kvq_work_t))
  ) u_work_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (stmu_kvq_work_valid),
      .ready  (kvq_stmu_work_ready),
      .payload(stmu_kvq_work)
  );

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_post_hs
    cit_hs_checker #(
        .WIDTH($bits(core_post_t))
    ) u_post_hs (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (stmu_core_post_valid[core]),
        .ready  (core_stmu_post_ready[core]),
        .payload(stmu_core_post[core])
    );
  end

  a_op_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      stmu_gbuf_slot_valid |-> stmu_gbuf_slot_op.count <= REF_W'(NUM_CORES))
  else $error("slot count above the core count");

  // JOBS BY TAG
  job_t job_table[NUM_JOB_TAGS];

  always_ff @(posedge clk) begin
    if (cmd_stmu_job_valid && stmu_cmd_job_ready) begin
      job_table[cmd_stmu_job.tag] <= cmd_stmu_job;
    end
  end

  // True when [addr, addr + rows) lies on whole token rows of one head of the tensor.
  localparam longint ADDRESS_MASK = (longint'(1) << AXI_ADDR_W) - 1;

  function automatic bit in_tensor(axi_addr_t base, logic [31:0] head_stride, int heads,
                                   logic [23:0] token_stride, int length, axi_addr_t addr,
                                   int rows);
    longint relative;
    longint row;
    relative = longint'(addr) - longint'(base);
    for (int head = 0; head < heads; head++) begin
      // Addresses are taken modulo 2^40, so a tensor may wrap past the top of the space
      row = (relative - longint'(head) * longint'(head_stride)) & ADDRESS_MASK;
      if (row >= 0 && (row % longint'(token_stride)) == 0 &&
          (row / longint'(token_stride)) + longint'(rows) <= longint'(length)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // WORK BEFORE READS
  // A read must land in a staging slot whose work went out and still expects beats. A drain can
  // leave a slot open with beats that are never read, so the slot is closed when the drain of its
  // work's tag ends, and a later read on it must again follow a work item of its own.
  logic [NUM_STAGE_SLOTS-1:0] stage_open_q;
  logic [NUM_STAGE_SLOTS-1:0][10:0] stage_beats_q;
  job_tag_t [NUM_STAGE_SLOTS-1:0] stage_tag_q;
  logic [NUM_JOB_TAGS-1:0] drain_prev_q;
  logic [NUM_JOB_TAGS-1:0] drain_ended;

  assign drain_ended = drain_prev_q & ~cmd_unit_drain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_open_q  <= '0;
      stage_beats_q <= '0;
      stage_tag_q   <= '0;
      drain_prev_q  <= '0;
    end else begin
      drain_prev_q <= cmd_unit_drain;
      for (int slot = 0; slot < NUM_STAGE_SLOTS; slot++) begin
        if (drain_ended[stage_tag_q[slot]]) begin
          stage_open_q[slot] <= 1'b0;
        end
      end
      if (stmu_dma_rd_valid && dma_stmu_rd_ready) begin
        automatic int slot = int'(stmu_dma_rd_req.dest_slot);
        automatic
        int
        beats = int'(stmu_dma_rd_req.count0) * int'(stmu_dma_rd_req.count1) *
            int'(stmu_dma_rd_req.count2) * int'(stmu_dma_rd_req.elem_beats);
        // Only the tensor geometry of the job is read.
        /* verilator lint_off UNUSEDSIGNAL */
        automatic job_t job = job_table[stmu_dma_rd_req.tag];
        /* verilator lint_on UNUSEDSIGNAL */
        automatic int heads = int'(job.heads);
        automatic int row_beats = job.head_dim_128 ? 8 : 4;
        a_read_in_staging :
        assert (slot < NUM_STAGE_SLOTS)
        else $error("read outside the staging slots");
        if (slot < NUM_STAGE_SLOTS) begin
          a_read_after_work :
          assert (stage_open_q[slot] && (int'(stage_beats_q[slot]) >= beats))
          else $error("read without an earlier work item for its staging slot");
          stage_beats_q[slot] <= stage_beats_q[slot] - 11'(beats);
          if (int'(stage_beats_q[slot]) == beats) begin
            stage_open_q[slot] <= 1'b0;
          end
        end
        a_read_beats :
        assert (int'(stmu_dma_rd_req.elem_beats) == row_beats)
        else $error("element length does not match the head dimension");
        if (!job.windowed) begin
          a_read_in_tensor :
          assert (in_tensor(
              job.q_base,
              job.q_head_stride,
              heads,
              job.token_stride,
              int'(job.q_len),
              stmu_dma_rd_req.addr,
              int'(stmu_dma_rd_req.count0)
          ) || in_tensor(
              job.k_base,
              job.kv_head_stride,
              heads,
              job.token_stride,
              int'(job.kv_len),
              stmu_dma_rd_req.addr,
              int'(stmu_dma_rd_req.count0)
          ) || in_tensor(
              job.v_base,
              job.kv_head_stride,
              heads,
              job.token_stride,
              int'(job.kv_len),
              stmu_dma_rd_req.addr,
              int'(stmu_dma_rd_req.count0)
          ))
          else $error("read outside the rows of its tensor");
        end else begin
          // First and last element of the box, each one token row of the grid
          automatic
          int
          tokens = (int'(job.grid_t) + 1) * (int'(job.grid_h) + 1) * (int'(job.grid_w) + 1);
          automatic
          axi_addr_t
          last = stmu_dma_rd_req.addr +
              axi_addr_t'((longint'(stmu_dma_rd_req.count0) - 1) * longint'(stmu_dma_rd_req.stride0)) +
              axi_addr_t'((longint'(stmu_dma_rd_req.count1) - 1) * longint'(stmu_dma_rd_req.stride1)) +
              axi_addr_t'((longint'(stmu_dma_rd_req.count2) - 1) * longint'(stmu_dma_rd_req.stride2));
          a_window_read_in_tensor :
          assert ((in_tensor(
              job.q_base,
              job.q_head_stride,
              heads,
              job.token_stride,
              tokens,
              stmu_dma_rd_req.addr,
              1
          ) && in_tensor(
              job.q_base, job.q_head_stride, heads, job.token_stride, tokens, last, 1
          )) || (in_tensor(
              job.k_base,
              job.kv_head_stride,
              heads,
              job.token_stride,
              tokens,
              stmu_dma_rd_req.addr,
              1
          ) && in_tensor(
              job.k_base, job.kv_head_stride, heads, job.token_stride, tokens, last, 1
          )) || (in_tensor(
              job.v_base,
              job.kv_head_stride,
              heads,
              job.token_stride,
              tokens,
              stmu_dma_rd_req.addr,
              1
          ) && in_tensor(
              job.v_base, job.kv_head_stride, heads, job.token_stride, tokens, last, 1
          )))
          else $error("windowed read outside the tokens of its tensor");
        end
      end
      if (stmu_kvq_work_valid && kvq_stmu_work_ready &&
          (int'(stmu_kvq_work.stage_slot) < NUM_STAGE_SLOTS)) begin
        stage_open_q[2'(stmu_kvq_work.stage_slot)]  <= stmu_kvq_work.stage_beats != '0;
        stage_beats_q[2'(stmu_kvq_work.stage_slot)] <= 11'(stmu_kvq_work.stage_beats);
        stage_tag_q[2'(stmu_kvq_work.stage_slot)]   <= stmu_kvq_work.tag;
      end
    end
  end

  // POST ORDER PER CORE
  // Dense: each KV fetch gets a sequence number when its K work leaves, and
  // every core must see its tiles with rising numbers. Windowed: each query
  // half sees its first tile before any other and its last tile closes it.
  int tile_seq_q;
  int slot_seq_q[NUM_SLOTS];
  int core_seq_q[NUM_CORES];
  logic [NUM_CORES-1:0] in_block_q;
  logic [NUM_CORES-1:0] expect_first_q;
  logic [NUM_CORES-1:0][1:0] half_open_q;
  logic [NUM_CORES-1:0][1:0] half_first_q;
  logic [NUM_CORES-1:0][NUM_SLOTS-1:0] block_slots_q;
  slot_gen_t block_gens_q[NUM_CORES][NUM_SLOTS];
  job_tag_t block_tag_q[NUM_CORES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_seq_q <= 0;
      in_block_q <= '0;
      expect_first_q <= '0;
      half_open_q <= '0;
      half_first_q <= '0;
      block_slots_q <= '0;
      for (int core = 0; core < NUM_CORES; core++) core_seq_q[core] <= -1;
    end else begin
      if (stmu_kvq_work_valid && kvq_stmu_work_ready && (stmu_kvq_work.kind == KVQ_K)) begin
        slot_seq_q[stmu_kvq_work.dest_slot] <= tile_seq_q;
        tile_seq_q <= tile_seq_q + 1;
      end
      // A drained job's open block is given up, and the posts of a draining tag that were
      // queued before the drain reach the cores out of their usual order.
      for (int core = 0; core < NUM_CORES; core++) begin
        if (cmd_unit_drain[block_tag_q[core]]) begin
          in_block_q[core] <= 1'b0;
          half_open_q[core] <= '0;
        end
      end
      for (int core = 0; core < NUM_CORES; core++) begin
        if (stmu_core_post_valid[core] && core_stmu_post_ready[core] &&
            !cmd_unit_drain[stmu_core_post[core].tag]) begin
          // Only the mode of the post's job is read.
          /* verilator lint_off UNUSEDSIGNAL */
          automatic job_t job = job_table[stmu_core_post[core].tag];
          automatic core_post_t post = stmu_core_post[core];
          /* verilator lint_on UNUSEDSIGNAL */
          block_tag_q[core] <= post.tag;
          case (post.kind)
            POST_QBLOCK: begin
              a_block_closed :
              assert (!in_block_q[core] && (half_open_q[core] == '0))
              else $error("query block posted before the last tile of the previous one");
              a_qhalf_zero_valid :
              assert (post.qhalf_valid[0])
              else $error("query block without a tile in half 0");
              if (job.windowed) begin
                half_open_q[core]   <= post.qhalf_valid;
                half_first_q[core]  <= post.qhalf_valid;
                block_slots_q[core] <= '0;
              end else begin
                in_block_q[core] <= 1'b1;
                expect_first_q[core] <= 1'b1;
              end
            end
            POST_KVTILE: begin
              if (job.windowed) begin
                a_window_tile_served :
                assert ((post.serve != '0) && ((post.serve & ~half_open_q[core]) == '0))
                else $error("KV tile serves no open query half");
                a_window_flags_served :
                assert (((post.first | post.last) & ~post.serve) == '0)
                else $error("first or last flag on a half the tile does not serve");
                a_window_first :
                assert ((post.first & post.serve) == (half_first_q[core] & post.serve))
                else $error("first flag does not match the window position");
                // A slot can hold a second tile of the block after an eviction.
                a_window_tile_once :
                assert (!block_slots_q[core][post.slot] ||
                        (block_gens_q[core][post.slot] != post.gen))
                else $error("KV tile posted twice to one query block");
                block_slots_q[core][post.slot] <= 1'b1;
                block_gens_q[core][post.slot] <= post.gen;
                half_first_q[core] <= half_first_q[core] & ~post.serve;
                half_open_q[core] <= half_open_q[core] & ~post.last;
              end else begin
                a_tile_in_block :
                assert (in_block_q[core])
                else $error("KV tile posted outside a query block");
                a_first_flag :
                assert (post.first[0] == expect_first_q[core])
                else $error("first flag does not match the tile position");
                a_tile_order :
                assert (slot_seq_q[post.slot] > core_seq_q[core])
                else $error("KV tiles out of order for a core");
                core_seq_q[core] <= slot_seq_q[post.slot];
                expect_first_q[core] <= 1'b0;
                if (post.last[0]) begin
                  in_block_q[core] <= 1'b0;
                end
              end
            end
            default: begin
              a_job_end_closed :
              assert (!in_block_q[core] && (half_open_q[core] == '0))
              else $error("job end posted inside a query block");
            end
          endcase
        end
      end
    end
  end

  // REFERENCE COUNTS
  // Every count the tile manager adds to a Q or KV slot is one post, and a
  // slot is granted again only after all of them have left.
  int posts_owed_q[NUM_SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) posts_owed_q[slot] <= 0;
    end else begin
      for (int slot = NUM_STAGE_SLOTS; slot < NUM_SLOTS; slot++) begin
        automatic int owed = posts_owed_q[slot];
        if (stmu_gbuf_slot_valid && gbuf_stmu_slot_ready && (stmu_gbuf_slot_op.op == SLOT_OP_ADD)
            && (int'(stmu_gbuf_slot_op.slot) == slot)) begin
          owed = owed + int'(stmu_gbuf_slot_op.count);
        end
        for (int core = 0; core < NUM_CORES; core++) begin
          if (stmu_core_post_valid[core] && core_stmu_post_ready[core] &&
              (stmu_core_post[core].kind != POST_JOBEND) &&
              (int'(stmu_core_post[core].slot) == slot)) begin
            owed = owed - 1;
          end
        end
        a_post_counted :
        assert (owed >= 0)
        else $error("slot posted to more cores than its count");
        if (gbuf_stmu_grant_valid && stmu_gbuf_grant_ready && (int'(gbuf_stmu_grant.slot) == slot))
        begin
          a_count_posted :
          assert (owed == 0)
          else $error("slot granted again with counted posts not sent");
        end
        posts_owed_q[slot] <= owed;
      end
    end
  end

  // RELEASE AFTER THE LAST COUNT
  // A released slot is freed by the global buffer once its count is zero, so no count may be
  // added to it afterwards. An evicted KV slot is released while cores may still read it.
  logic [NUM_SLOTS-1:0] released_q;
  slot_gen_t released_gen_q[NUM_SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_q <= '0;
    end else begin
      if (stmu_gbuf_slot_valid && gbuf_stmu_slot_ready &&
          (stmu_gbuf_slot_op.op == SLOT_OP_RELEASE)) begin
        released_q[stmu_gbuf_slot_op.slot] <= 1'b1;
        released_gen_q[stmu_gbuf_slot_op.slot] <= stmu_gbuf_slot_op.gen;
      end
      if (gbuf_stmu_grant_valid && stmu_gbuf_grant_ready) begin
        released_q[gbuf_stmu_grant.slot] <= 1'b0;
      end
    end
  end

  a_add_before_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      stmu_gbuf_slot_valid && (stmu_gbuf_slot_op.op == SLOT_OP_ADD) |->
      !(released_q[stmu_gbuf_slot_op.slot] &&
        (released_gen_q[stmu_gbuf_slot_op.slot] == stmu_gbuf_slot_op.gen)))
  else $error("count added to a slot after its release");

  a_evict_kv :
  assert property (@(posedge clk) disable iff (!rst_n)
      resid_op_valid && resid_op_ready && resid_op_evict |->
      (resid_op.slot >= slot_id_t'(FIRST_KV_SLOT)))
  else $error("evicted a slot outside the KV class");

  // IDLE AFTER AN ADD
  // The residency stage's zero test relies on the idle flag of a KV slot falling in the cycle
  // after an add to it is taken. Decrements cannot undo the add in that cycle, because no core
  // has seen its post yet.
  for (genvar slot = 0; slot < NUM_KV_SLOTS; slot++) begin : g_idle_after_add
    a_idle_after_add :
    assert property (@(posedge clk) disable iff (!rst_n)
        stmu_gbuf_slot_valid && gbuf_stmu_slot_ready && (stmu_gbuf_slot_op.op == SLOT_OP_ADD) &&
        (stmu_gbuf_slot_op.count != '0) &&
        (stmu_gbuf_slot_op.slot == slot_id_t'(FIRST_KV_SLOT + slot)) |=>
        !gbuf_stmu_kv_idle[slot])
    else $error("KV slot idle in the cycle after an add");
  end

  // COUNT ROOM
  // Counts added to a KV slot since it was last seen at zero bound the slot count, which must
  // stay within REF_W bits.
  localparam int COUNT_MAX = (1 << REF_W) - 1;
  int added_q[NUM_KV_SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < NUM_KV_SLOTS; slot++) added_q[slot] <= 0;
    end else begin
      for (int slot = 0; slot < NUM_KV_SLOTS; slot++) begin
        automatic int base = gbuf_stmu_kv_idle[slot] ? 0 : added_q[slot];
        if (stmu_gbuf_slot_valid && gbuf_stmu_slot_ready &&
            (stmu_gbuf_slot_op.op == SLOT_OP_ADD) &&
            (int'(stmu_gbuf_slot_op.slot) == FIRST_KV_SLOT + slot)) begin
          a_count_room :
          assert (base + int'(stmu_gbuf_slot_op.count) <= COUNT_MAX)
          else $error("slot count may overflow: %0d added since it was last zero",
                      base + int'(stmu_gbuf_slot_op.count));
          added_q[slot] <= base + int'(stmu_gbuf_slot_op.count);
        end else begin
          added_q[slot] <= base;
        end
      end
    end
  end

  // STAGING COUNT WITH ITS WORK
  a_work_with_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      stmu_kvq_work_valid |-> kvq_stmu_work_ready && issue_op_valid && issue_op_ready &&
      (stmu_gbuf_slot_op.op == SLOT_OP_ADD) && (stmu_gbuf_slot_op.slot == stmu_kvq_work.stage_slot)
      && (stmu_gbuf_slot_op.gen == stmu_kvq_work.stage_gen))
  else $error("work offered without its staging count in the same cycle");

  // ABORT DRAIN
  // Once the tag is reported drained, nothing of it leaves until its drain ends.
  logic [NUM_JOB_TAGS-1:0] drained_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained_seen_q <= '0;
    end else begin
      drained_seen_q <= (drained_seen_q | (cmd_unit_drain & stmu_cmd_drained)) & cmd_unit_drain;
    end
  end

  a_drained_no_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
      stmu_gbuf_alloc_valid |-> !(drained_seen_q[alloc_tag] && cmd_unit_drain[alloc_tag]))
  else $error("allocation for a drained tag");

  a_drained_no_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      stmu_dma_rd_valid |->
      !(drained_seen_q[stmu_dma_rd_req.tag] && cmd_unit_drain[stmu_dma_rd_req.tag]))
  else $error("read for a drained tag");

  a_drained_no_work :
  assert property (@(posedge clk) disable iff (!rst_n)
      stmu_kvq_work_valid |->
      !(drained_seen_q[stmu_kvq_work.tag] && cmd_unit_drain[stmu_kvq_work.tag]))
  else $error("quantizer work for a drained tag");

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_drained_post
    a_drained_no_post :
    assert property (@(posedge clk) disable iff (!rst_n)
        stmu_core_post_valid[core] |->
        !(drained_seen_q[stmu_core_post[core].tag] && cmd_unit_drain[stmu_core_post[core].tag]))
    else $error("post for a drained tag");
  end

  // Slots held by the tile manager, by tag and generation
  logic [NUM_SLOTS-1:0] owned_q;
  job_tag_t owner_tag_q[NUM_SLOTS];
  slot_gen_t owner_gen_q[NUM_SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else begin
      if (stmu_gbuf_slot_valid && gbuf_stmu_slot_ready &&
          (stmu_gbuf_slot_op.op == SLOT_OP_RELEASE) &&
          (owner_gen_q[stmu_gbuf_slot_op.slot] == stmu_gbuf_slot_op.gen)) begin
        owned_q[stmu_gbuf_slot_op.slot] <= 1'b0;
      end
      if (issue_hold_write) begin
        owned_q[issue_hold_slot.slot] <= 1'b1;
        owner_tag_q[issue_hold_slot.slot] <= issue_hold_tag;
        owner_gen_q[issue_hold_slot.slot] <= issue_hold_slot.gen;
      end
    end
  end

  a_drain_release_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_op_valid && drain_op_ready |->
      (drain_op.op == SLOT_OP_RELEASE) && cmd_unit_drain[drain_op_tag] &&
      owned_q[drain_op.slot] && (owner_tag_q[drain_op.slot] == drain_op_tag) &&
      (owner_gen_q[drain_op.slot] == drain_op.gen))
  else $error("drain release of a slot not held for its tag");

  a_drain_release_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_op_valid |-> !stmu_cmd_drained[drain_op_tag])
  else $error("tag reported drained with a release outstanding");

  // RESERVE
  // Residency holds at most RESID_ENTRIES KV slots of live windowed jobs. One more may be
  // granted while the release of a reused entry still waits in the residency output register.
  // Slots of a draining tag are left out, because the sweep frees their entries first.
  int windowed_kv_held;

  always_comb begin
    windowed_kv_held = 0;
    for (int slot = FIRST_KV_SLOT; slot < NUM_SLOTS; slot++) begin
      if (owned_q[slot] && job_table[owner_tag_q[slot]].windowed &&
          !cmd_unit_drain[owner_tag_q[slot]]) begin
        windowed_kv_held++;
      end
    end
  end

  a_reserve_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      windowed_kv_held <= int'(cit_stmu_pkg::RESID_ENTRIES) + int'(cit_stmu_pkg::RELEASE_RECORDS) +
      int'(resid_op_valid))
  else $error("residency holds more KV slots than its entries");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind cit_stmu cit_stmu_checker u_stmu_checker (.*);

bind cit_stmu_wtrav cit_hs_checker #(
    .WIDTH($bits(out_visit))
) u_visit_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (out_valid),
    .ready  (out_ready),
    .payload(out_visit)
);
