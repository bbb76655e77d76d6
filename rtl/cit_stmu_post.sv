// Post scheduler: slot hand-over after quantization and per-core post queues in tile order.
module cit_stmu_post
  import cit_pkg::*;
  import cit_stmu_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 48  // more than the Q and KV slots a core can hold
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // Job fields that posts repeat
    input  logic                       job_write,
    input  job_tag_t                   job_write_tag,
    input  post_job_t                  job_write_data,
    // Issued fetches, in work order
    input  logic                       pending_valid,
    output logic                       pending_ready,
    input  pending_t                   pending,
    input  logic                       kvq_stmu_done_valid,
    input  job_tag_t                   kvq_stmu_done_tag,
    // Slot operations
    output logic                       op_valid,
    output slot_op_t                   op,
    input  logic                       op_ready,
    // Counted posts of resident KV tiles
    output logic                       resid_add_valid,
    output logic       [  ENTRY_W-1:0] resid_add_entry,
    // Cores
    output logic       [NUM_CORES-1:0] stmu_core_post_valid,
    output core_post_t [NUM_CORES-1:0] stmu_core_post,
    input  logic       [NUM_CORES-1:0] core_stmu_post_ready,
    // Abort drain
    input  logic    [NUM_JOB_TAGS-1:0] cmd_unit_drain,
    output logic    [NUM_JOB_TAGS-1:0] holds
);

  localparam int unsigned PENDING_DEPTH = 32;
  localparam int unsigned DONE_W = $clog2(2 * PENDING_DEPTH + 1);
  localparam int unsigned Q_INDEX_W = $clog2(NUM_Q_SLOTS);
  localparam int unsigned KV_INDEX_W = $clog2(NUM_KV_SLOTS);
  localparam int unsigned HELD_W = $clog2(PENDING_DEPTH + NUM_CORES * (QUEUE_DEPTH + 1) + 1);

  typedef enum logic [2:0] {
    POST_IDLE,
    POST_ADD,
    POST_PUSH,
    POST_JOB_END,
    POST_RELEASE,
    POST_KEEP
  } post_state_e;

  typedef struct packed {
    logic      job_end;
    job_tag_t  tag;
    slot_id_t  slot;
    kv_flags_t flags;
  } queue_entry_t;

  typedef struct packed {
    slot_gen_t       gen;
    logic [1:0]      half_valid;
    logic [1:0]      qhalf_valid;
    out_half_t [1:0] out;
  } q_entry_t;

  // A resident tile is posted again with the same entry, so its per-core
  // flags travel in the queues.
  typedef struct packed {
    slot_gen_t  gen;
    logic [1:0] half_valid;
    logic [6:0] keys;
  } kv_entry_t;

  // JOB TABLE
  post_job_t [NUM_JOB_TAGS-1:0] job_table_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_table_q <= '0;
    end else if (job_write) begin
      job_table_q[job_write_tag] <= job_write_data;
    end
  end

  // PENDING FETCHES AND DONE COUNT
  logic head_valid;
  logic head_pop;
  pending_t head;
  // Fill levels are not needed; pushes wait on push_ready.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(PENDING_DEPTH+1)-1:0] pending_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_JOB_TAGS-1:0][DONE_W-1:0] done_count_q;
  logic item_start;
  logic head_drop;
  logic head_fetched;
  logic head_keep;

  // The queue sits on register-file macros, and its head is a register.
  cit_fifo_ram #(
      .WIDTH        ($bits(pending_t)),
      .DEPTH        (PENDING_DEPTH),
      .FLOP_MAX_BITS(0)
  ) u_pending_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(pending_valid),
      .push_ready(pending_ready),
      .push_data (pending),
      .pop_valid (head_valid),
      .pop_ready (head_pop),
      .pop_data  (head),
      .count     (pending_count)
  );

  // Each fetch ends with two done messages (both Q halves, or K and V), in work order within
  // its tag. The quantizer sends no done for a draining tag, so the count of a draining tag is
  // held at zero and its fetches are dropped without waiting.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_count_q <= '0;
    end else begin
      for (int t = 0; t < NUM_JOB_TAGS; t++) begin
        logic arrive;
        logic consume;
        arrive  = kvq_stmu_done_valid && (kvq_stmu_done_tag == job_tag_t'(t));
        consume = item_start && head_fetched && (head.fetch.tag == job_tag_t'(t));
        if (cmd_unit_drain[t]) begin
          done_count_q[t] <= '0;
        end else begin
          done_count_q[t] <= done_count_q[t] + DONE_W'(arrive) - (consume ? DONE_W'(2) : '0);
        end
      end
    end
  end

  // HAND-OVER STATE
  post_state_e state_q;
  logic [NUM_CORES-1:0] targets;
  logic [NUM_CORES-1:0] queue_push_ready;
  logic [NUM_CORES-1:0] queue_push;
  queue_entry_t [NUM_CORES-1:0] queue_push_entry;
  logic targets_ready;
  logic add_offered_q;
  logic add_withdrawn;
  logic all_ready;
  logic [1:0] half_valid;

  // A resident tile has no quantizer work to wait for, and its slot stays held.
  assign head_fetched = !head.fetch.hit;
  assign head_keep = head.fetch.windowed && head.fetch.is_kv;
  // A fetch of a draining tag leaves without an operation, and its slot stays held until the
  // drain releases it.
  assign head_drop = (state_q == POST_IDLE) && head_valid && cmd_unit_drain[head.fetch.tag];
  assign item_start = (state_q == POST_IDLE) && head_valid && !cmd_unit_drain[head.fetch.tag] &&
      (!head_fetched || (done_count_q[head.fetch.tag] >= DONE_W'(2)));
  // A hand-over is committed once it offers its add. One whose tag starts draining in the
  // cycle of its first offer offers none, and it leaves like a dropped fetch.
  assign add_withdrawn = (state_q == POST_ADD) && !add_offered_q && cmd_unit_drain[head.fetch.tag];
  assign head_pop = ((state_q == POST_RELEASE) && op_ready) || (state_q == POST_KEEP) ||
      head_drop || add_withdrawn;
  assign half_valid = head.fetch.head_dim_128 ? 2'b11 : {head.fetch.upper_active, 1'b1};

  always_comb begin
    targets = '0;
    if (head.fetch.is_kv && head.fetch.windowed) begin
      targets = head.fetch.core_mask;
    end else if (head.fetch.is_kv) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        targets[core] = 32'(core) < 32'(head.fetch.cores);
      end
    end else begin
      targets[head.fetch.core] = 1'b1;
    end
  end

  assign targets_ready = (targets & ~queue_push_ready) == '0;
  assign all_ready = queue_push_ready == '1;

  always_comb begin
    queue_push = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      queue_push_entry[core].job_end = state_q == POST_JOB_END;
      queue_push_entry[core].tag = head.fetch.tag;
      queue_push_entry[core].slot = head.slot.slot;
      if (head.fetch.windowed) begin
        queue_push_entry[core].flags = head.fetch.flags[core];
      end else begin
        queue_push_entry[core].flags = '{
            serve: 2'b11,
            first: {2{head.fetch.first}},
            last: {2{head.fetch.last}}
        };
      end
    end
    if ((state_q == POST_PUSH) && targets_ready) begin
      queue_push = targets;
    end else if ((state_q == POST_JOB_END) && all_ready) begin
      queue_push = '1;
    end
  end

  assign op_valid = ((state_q == POST_ADD) && !add_withdrawn) || (state_q == POST_RELEASE);
  assign op.op = (state_q == POST_RELEASE) ? SLOT_OP_RELEASE : SLOT_OP_ADD;
  assign op.slot = head.slot.slot;
  assign op.gen = head.slot.gen;
  assign op.count = head.fetch.is_kv ? REF_W'(head.fetch.cores) : REF_W'(1);
  assign resid_add_valid = (state_q == POST_ADD) && !add_withdrawn && op_ready && head_keep;
  assign resid_add_entry = head.fetch.entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= POST_IDLE;
      add_offered_q <= 1'b0;
    end else begin
      add_offered_q <= (state_q == POST_ADD) && op_valid && !op_ready;
      case (state_q)
        POST_IDLE: begin
          if (item_start) begin
            state_q <= POST_ADD;
          end
        end
        // The count is raised before any core sees the post, so no
        // decrement can reach the slot first.
        POST_ADD: begin
          if (add_withdrawn) begin
            state_q <= POST_IDLE;
          end else if (op_ready) begin
            state_q <= POST_PUSH;
          end
        end
        POST_PUSH: begin
          if (targets_ready) begin
            if (head.fetch.job_last) begin
              state_q <= POST_JOB_END;
            end else begin
              state_q <= head_keep ? POST_KEEP : POST_RELEASE;
            end
          end
        end
        POST_JOB_END: begin
          if (all_ready) begin
            state_q <= head_keep ? POST_KEEP : POST_RELEASE;
          end
        end
        POST_KEEP: begin
          state_q <= POST_IDLE;
        end
        default: begin
          if (op_ready) begin
            state_q <= POST_IDLE;
          end
        end
      endcase
    end
  end

  // SLOT TABLES
  q_entry_t [NUM_Q_SLOTS-1:0] q_table_q;
  kv_entry_t [NUM_KV_SLOTS-1:0] kv_table_q;
  logic [Q_INDEX_W-1:0] head_q_index;
  logic [KV_INDEX_W-1:0] head_kv_index;
  logic table_write;

  assign head_q_index  = Q_INDEX_W'(head.slot.slot - slot_id_t'(FIRST_Q_SLOT));
  assign head_kv_index = KV_INDEX_W'(head.slot.slot - slot_id_t'(FIRST_KV_SLOT));
  assign table_write   = (state_q == POST_PUSH) && targets_ready;

  // Output rows of the two query halves
  out_half_t [1:0] head_out;

  always_comb begin
    head_out[0].addr_lo = head.o_addr_lo;
    head_out[0].addr_hi = head.o_addr_hi;
    head_out[1].addr_lo = head.o_addr_lo_half;
    head_out[1].addr_hi = head.o_addr_hi_half;
    if (head.fetch.windowed) begin
      for (int half = 0; half < 2; half++) begin
        head_out[half].rows  = head.fetch.half_rows[half];
        head_out[half].run_w = head.fetch.extent[half].w;
        head_out[half].run_h = head.fetch.extent[half].h;
      end
    end else begin
      head_out[0].rows = (head.fetch.rows > 8'(HALF_LANES)) ? 7'(HALF_LANES) : head.fetch.rows[6:0];
      head_out[1].rows = (head.fetch.rows > 8'(HALF_LANES)) ?
          7'(head.fetch.rows - 8'(HALF_LANES)) : 7'd0;
      for (int half = 0; half < 2; half++) begin
        head_out[half].run_w = 7'(HALF_LANES);
        head_out[half].run_h = 7'd1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_table_q  <= '0;
      kv_table_q <= '0;
    end else if (table_write) begin
      if (head.fetch.is_kv) begin
        kv_table_q[head_kv_index] <= '{
            gen: head.slot.gen,
            half_valid: half_valid,
            keys: head.fetch.rows[6:0]
        };
      end else begin
        q_table_q[head_q_index] <= '{
            gen: head.slot.gen,
            half_valid: half_valid,
            qhalf_valid: head.fetch.windowed ? head.fetch.qhalf_valid : 2'b11,
            out: head_out
        };
      end
    end
  end

  // CORE QUEUES AND OUTPUT REGISTERS
  // A core that stalls only fills its own queue, so fetching runs on until
  // the slots run out.
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    logic entry_valid;
    logic entry_pop;
    queue_entry_t entry;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [$clog2(QUEUE_DEPTH+1)-1:0] entry_count;
    /* verilator lint_on UNUSEDSIGNAL */
    q_entry_t q_entry;
    kv_entry_t kv_entry;
    post_job_t job;
    core_post_t post_next;
    logic entry_is_q;

    cit_fifo #(
        .WIDTH($bits(queue_entry_t)),
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(queue_push[core]),
        .push_ready(queue_push_ready[core]),
        .push_data (queue_push_entry[core]),
        .pop_valid (entry_valid),
        .pop_ready (entry_pop),
        .pop_data  (entry),
        .count     (entry_count)
    );

    assign entry_pop = entry_valid && (!stmu_core_post_valid[core] || core_stmu_post_ready[core]);
    assign entry_is_q = entry.slot < slot_id_t'(FIRST_KV_SLOT);
    assign q_entry = q_table_q[Q_INDEX_W'(entry.slot-slot_id_t'(FIRST_Q_SLOT))];
    assign kv_entry = kv_table_q[KV_INDEX_W'(entry.slot-slot_id_t'(FIRST_KV_SLOT))];
    assign job = job_table_q[entry.tag];

    always_comb begin
      post_next = '0;
      post_next.tag = entry.tag;
      if (entry.job_end) begin
        post_next.kind = POST_JOBEND;
      end else if (entry_is_q) begin
        post_next.kind = POST_QBLOCK;
        post_next.slot = entry.slot;
        post_next.gen = q_entry.gen;
        post_next.head_dim_128 = job.head_dim_128;
        post_next.group = job.group;
        post_next.half_valid = q_entry.half_valid;
        post_next.qhalf_valid = q_entry.qhalf_valid;
        post_next.out = q_entry.out;
        post_next.token_stride = job.token_stride;
        post_next.row_stride = job.row_stride;
        post_next.plane_stride = job.plane_stride;
        post_next.int8_out = job.int8_out;
        post_next.exp_alpha = job.exp_alpha;
      end else begin
        post_next.kind = POST_KVTILE;
        post_next.slot = entry.slot;
        post_next.gen = kv_entry.gen;
        post_next.head_dim_128 = job.head_dim_128;
        post_next.group = job.group;
        post_next.half_valid = kv_entry.half_valid;
        post_next.key_valid = low_mask(kv_entry.keys);
        post_next.serve = entry.flags.serve;
        post_next.first = entry.flags.first;
        post_next.last = entry.flags.last;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stmu_core_post_valid[core] <= 1'b0;
        stmu_core_post[core] <= '0;
      end else if (!stmu_core_post_valid[core] || core_stmu_post_ready[core]) begin
        stmu_core_post_valid[core] <= entry_valid;
        if (entry_valid) begin
          stmu_core_post[core] <= post_next;
        end
      end
    end
  end

  // HELD ITEMS PER TAG
  // Pending fetches, queue entries and output registers, counted until a core takes them
  logic [NUM_JOB_TAGS-1:0][HELD_W-1:0] held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int t = 0; t < NUM_JOB_TAGS; t++) begin
        logic [HELD_W-1:0] up;
        logic [HELD_W-1:0] down;
        up   = '0;
        down = '0;
        if (pending_valid && pending_ready && (pending.fetch.tag == job_tag_t'(t))) begin
          up = up + 1'b1;
        end
        if (head_pop && (head.fetch.tag == job_tag_t'(t))) begin
          down = down + 1'b1;
        end
        for (int core = 0; core < NUM_CORES; core++) begin
          if (queue_push[core] && (head.fetch.tag == job_tag_t'(t))) begin
            up = up + 1'b1;
          end
          if (stmu_core_post_valid[core] && core_stmu_post_ready[core] &&
              (stmu_core_post[core].tag == job_tag_t'(t))) begin
            down = down + 1'b1;
          end
        end
        held_q[t] <= held_q[t] + up - down;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_JOB_TAGS; t++) begin
      holds[t] = held_q[t] != '0;
    end
  end

endmodule
