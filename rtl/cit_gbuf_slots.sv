// Slot allocator with hold flags, reference counts and grant generations.
module cit_gbuf_slots
  import cit_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic accept_enable,

    input  logic        stmu_gbuf_alloc_valid,
    input  slot_class_e stmu_gbuf_alloc_class,
    output logic        gbuf_stmu_alloc_ready,
    output logic        gbuf_stmu_grant_valid,
    output slot_ref_t   gbuf_stmu_grant,
    input  logic        stmu_gbuf_grant_ready,

    input  logic     stmu_gbuf_slot_valid,
    input  slot_op_t stmu_gbuf_slot_op,
    output logic     gbuf_stmu_slot_ready,

    input  logic      kvq_gbuf_dec_valid,
    input  slot_ref_t kvq_gbuf_dec,
    output logic      gbuf_kvq_dec_ready,

    input  logic      [NUM_CORES-1:0] core_gbuf_dec_valid,
    input  slot_ref_t [NUM_CORES-1:0] core_gbuf_dec,
    output logic      [NUM_CORES-1:0] gbuf_core_dec_ready,

    output logic [NUM_KV_SLOTS-1:0] gbuf_stmu_kv_idle
);

  localparam int unsigned NUM_DECS = 1 + NUM_CORES;

  typedef logic [NUM_SLOTS-1:0] slot_mask_t;
  typedef logic [REF_W-1:0] count_t;

  localparam slot_mask_t STAGE_SLOTS = slot_mask_t'((64'd1 << NUM_STAGE_SLOTS) - 64'd1);
  localparam slot_mask_t Q_SLOTS = slot_mask_t'(((64'd1 << NUM_Q_SLOTS) - 64'd1) << FIRST_Q_SLOT);
  localparam slot_mask_t KV_SLOTS =
      slot_mask_t'(((64'd1 << NUM_KV_SLOTS) - 64'd1) << FIRST_KV_SLOT);

  slot_mask_t                 slot_held_q;
  count_t     [NUM_SLOTS-1:0] slot_count_q;
  slot_gen_t  [NUM_SLOTS-1:0] slot_gen_q;
  slot_mask_t                 slot_held_next;
  count_t     [NUM_SLOTS-1:0] slot_count_next;
  slot_gen_t  [NUM_SLOTS-1:0] slot_gen_next;
  slot_mask_t                 slot_update;
  slot_mask_t                 slot_zero_next;
  slot_gen_t                  alloc_gen;

  slot_mask_t                 slot_free;
  slot_mask_t                 class_slots;
  slot_mask_t                 alloc_candidates;
  slot_mask_t                 alloc_pick;
  slot_id_t                   alloc_slot;
  logic                       alloc_fire;
  logic                       grant_valid_q;
  slot_ref_t                  grant_q;

  slot_mask_t                 slot_free_next;
  logic                       stage_free_next;
  logic                       q_free_next;
  logic                       kv_free_next;
  logic                       offered_free_next;
  logic                       grant_valid_next;
  logic                       alloc_ready_next;
  logic                       alloc_ready_q;

  logic                       op_valid;
  slot_mask_t                 op_target;
  logic       [ NUM_DECS-1:0] dec_valid_in;
  slot_ref_t  [ NUM_DECS-1:0] dec_ref_in;
  logic       [ NUM_DECS-1:0] dec_valid_q;
  slot_ref_t  [ NUM_DECS-1:0] dec_ref_q;
  slot_mask_t [ NUM_DECS-1:0] dec_target;

  // Lowest set bit by prefix OR
  function automatic slot_mask_t lowest_one(slot_mask_t request);
    slot_mask_t below;
    below = request << 1;
    for (int shift = 1; shift < NUM_SLOTS; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return request & ~below;
  endfunction

  // FREE SLOT PICK
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      slot_free[slot] = !slot_held_q[slot] && (slot_count_q[slot] == '0);
    end

    unique case (stmu_gbuf_alloc_class)
      SLOT_STAGE: class_slots = STAGE_SLOTS;
      SLOT_Q:     class_slots = Q_SLOTS;
      SLOT_KV:    class_slots = KV_SLOTS;
      default:    class_slots = '0;
    endcase

    alloc_candidates = slot_free & class_slots;
    alloc_pick = lowest_one(alloc_candidates);
    alloc_slot = '0;
    alloc_gen = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      alloc_slot = alloc_slot | (slot_id_t'(slot) & {SLOT_W{alloc_pick[slot]}});
      alloc_gen  = alloc_gen | (slot_gen_q[slot] & {GEN_W{alloc_pick[slot]}});
    end
  end

  // ALLOC READY
  // The ready is a flop and cannot see the class offered in its own cycle. It rises when every
  // class will have a free slot, or for a request still offered from the cycle before, whose
  // class is held by the handshake rule. It also waits for an empty grant register, so a fresh
  // request waits a cycle when a class is full and allocs come at most every other cycle.
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      slot_free_next[slot] = !slot_held_next[slot] && slot_zero_next[slot];
    end
    stage_free_next = |(slot_free_next & STAGE_SLOTS);
    q_free_next = |(slot_free_next & Q_SLOTS);
    kv_free_next = |(slot_free_next & KV_SLOTS);
    offered_free_next = stmu_gbuf_alloc_valid && !alloc_fire && (|(slot_free_next & class_slots));
    grant_valid_next = alloc_fire || (grant_valid_q && !stmu_gbuf_grant_ready);
    alloc_ready_next = !grant_valid_next
        && ((stage_free_next && q_free_next && kv_free_next) || offered_free_next);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ready_q <= 1'b0;
    end else begin
      alloc_ready_q <= alloc_ready_next;
    end
  end

  assign gbuf_stmu_alloc_ready = alloc_ready_q;
  assign alloc_fire = stmu_gbuf_alloc_valid && alloc_ready_q;

  // GRANT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid_q <= 1'b0;
    end else begin
      grant_valid_q <= grant_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_fire) begin
      grant_q.slot <= alloc_slot;
      grant_q.gen  <= alloc_gen + slot_gen_t'(1);
    end
  end

  assign gbuf_stmu_grant_valid = grant_valid_q;
  assign gbuf_stmu_grant       = grant_q;

  // KV slots without readers, held or not
  always_comb begin
    for (int slot = 0; slot < NUM_KV_SLOTS; slot++) begin
      gbuf_stmu_kv_idle[slot] = slot_count_q[FIRST_KV_SLOT+slot] == '0;
    end
  end

  // OPS AND DECREMENTS
  // Every stream is accepted each cycle, so any mix of them on one slot is
  // summed into a single count update. The readies are the reset flop alone.
  assign gbuf_stmu_slot_ready = accept_enable;
  assign gbuf_kvq_dec_ready   = accept_enable;
  assign gbuf_core_dec_ready  = {NUM_CORES{accept_enable}};

  always_comb begin
    dec_valid_in  = {core_gbuf_dec_valid, kvq_gbuf_dec_valid} & {NUM_DECS{accept_enable}};
    dec_ref_in[0] = kvq_gbuf_dec;
    for (int core = 0; core < NUM_CORES; core++) begin
      dec_ref_in[1+core] = core_gbuf_dec[core];
    end
  end

  // DECREMENT INPUT REGISTER
  // The decrement ports arrive late in the cycle, so they are registered before
  // the count update and a freed slot is free one cycle later. A decrement of the
  // current generation in this register means its count is at least one, so the
  // slot is neither free nor idle until it is applied.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_q <= '0;
    end else begin
      dec_valid_q <= dec_valid_in;
    end
  end

  always_ff @(posedge clk) begin
    for (int dec = 0; dec < NUM_DECS; dec++) begin
      if (dec_valid_in[dec]) begin
        dec_ref_q[dec] <= dec_ref_in[dec];
      end
    end
  end

  // Each slot compares the ids and generations itself, which keeps the
  // generation lookup off the count path. An id past the last slot decodes
  // to no slot and is dropped.
  always_comb begin
    for (int dec = 0; dec < NUM_DECS; dec++) begin
      dec_target[dec] = slot_mask_t'(1) << dec_ref_q[dec].slot;
    end
    op_valid  = stmu_gbuf_slot_valid && accept_enable;
    op_target = slot_mask_t'(1) << stmu_gbuf_slot_op.slot;
  end

  // SLOT STATE UPDATE
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      logic   [NUM_DECS-1:0] dec_hit;
      count_t                dec_count;
      count_t                base_count;
      count_t                add_count;
      logic                  op_hit;
      for (int dec = 0; dec < NUM_DECS; dec++) begin
        dec_hit[dec] = dec_valid_q[dec] && dec_target[dec][slot]
            && (dec_ref_q[dec].gen == slot_gen_q[slot]);
      end
      dec_count = count_t'($countones(dec_hit));
      op_hit = op_valid && op_target[slot] && (stmu_gbuf_slot_op.gen == slot_gen_q[slot]);
      add_count = (op_hit && stmu_gbuf_slot_op.op == SLOT_OP_ADD) ?
          count_t'(stmu_gbuf_slot_op.count) : '0;

      slot_held_next[slot] = slot_held_q[slot]
          && !(op_hit && stmu_gbuf_slot_op.op == SLOT_OP_RELEASE);
      // The zero test skips the add, so the op port stays off the adder on the way to the
      // allocation ready. The count less its registered decrements comes from flops, and an
      // add can only keep it from zero.
      base_count = slot_count_q[slot] - dec_count;
      slot_count_next[slot] = base_count + add_count;
      slot_zero_next[slot] = (base_count == '0) && (add_count == '0);
      slot_gen_next[slot] = slot_gen_q[slot];
      slot_update[slot] = op_hit || (|dec_hit);
      if (alloc_fire && alloc_pick[slot]) begin
        slot_held_next[slot]  = 1'b1;
        slot_count_next[slot] = '0;
        slot_zero_next[slot]  = 1'b1;
        slot_gen_next[slot]   = slot_gen_q[slot] + slot_gen_t'(1);
        slot_update[slot]     = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_held_q  <= '0;
      slot_count_q <= '0;
      slot_gen_q   <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (slot_update[slot]) begin
          slot_held_q[slot]  <= slot_held_next[slot];
          slot_count_q[slot] <= slot_count_next[slot];
          slot_gen_q[slot]   <= slot_gen_next[slot];
        end
      end
    end
  end

endmodule
