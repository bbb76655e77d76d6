// Formal harness for the slot allocator and reference counts of cit_gbuf_slots.
module cit_gbuf_slots_formal
  import cit_pkg::*;
(
    input logic                        clk,
    input logic                        accept_enable,
    input logic                        stmu_gbuf_alloc_valid,
    input slot_class_e                 stmu_gbuf_alloc_class,
    input logic                        stmu_gbuf_grant_ready,
    input logic                        stmu_gbuf_slot_valid,
    input slot_op_t                    stmu_gbuf_slot_op,
    input logic                        kvq_gbuf_dec_valid,
    input slot_ref_t                   kvq_gbuf_dec,
    input logic        [NUM_CORES-1:0] core_gbuf_dec_valid,
    input slot_ref_t   [NUM_CORES-1:0] core_gbuf_dec
);

  localparam int unsigned NUM_DECS = 1 + NUM_CORES;
  localparam int unsigned COUNT_MAX = (1 << REF_W) - 1;
  localparam int unsigned WIDE_W = REF_W + 2;

  typedef logic [NUM_SLOTS-1:0] slot_mask_t;
  typedef logic [REF_W-1:0] count_t;
  typedef logic [WIDE_W-1:0] wide_t;

  // RESET
  logic reset_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    reset_q <= 1'b0;
  end

  assign rst_n = !reset_q;

  // UNIT UNDER PROOF
  logic                      gbuf_stmu_alloc_ready;
  logic                      gbuf_stmu_grant_valid;
  slot_ref_t                 gbuf_stmu_grant;
  logic                      gbuf_stmu_slot_ready;
  logic                      gbuf_kvq_dec_ready;
  logic      [NUM_CORES-1:0] gbuf_core_dec_ready;

  cit_gbuf_slots u_dut (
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
      .kvq_gbuf_dec_valid   (kvq_gbuf_dec_valid),
      .kvq_gbuf_dec         (kvq_gbuf_dec),
      .gbuf_kvq_dec_ready   (gbuf_kvq_dec_ready),
      .core_gbuf_dec_valid  (core_gbuf_dec_valid),
      .core_gbuf_dec        (core_gbuf_dec),
      .gbuf_core_dec_ready  (gbuf_core_dec_ready)
  );

  // ACCEPTED TRAFFIC
  logic                      alloc_fire;
  logic                      grant_fire;
  logic                      op_fire;
  logic       [NUM_DECS-1:0] dec_fire;
  slot_ref_t  [NUM_DECS-1:0] dec_ref;
  logic       [NUM_DECS-1:0] dec_fire_q;  // applied a cycle after the handshake
  slot_ref_t  [NUM_DECS-1:0] dec_ref_q;
  slot_mask_t                class_slots;
  slot_mask_t                pick;

  assign alloc_fire = stmu_gbuf_alloc_valid && gbuf_stmu_alloc_ready;
  assign grant_fire = gbuf_stmu_grant_valid && stmu_gbuf_grant_ready;
  assign op_fire = stmu_gbuf_slot_valid && gbuf_stmu_slot_ready;
  assign dec_fire = {
    core_gbuf_dec_valid & gbuf_core_dec_ready, kvq_gbuf_dec_valid && gbuf_kvq_dec_ready
  };
  assign pick = u_dut.alloc_pick;

  always_ff @(posedge clk) begin
    dec_fire_q <= rst_n ? dec_fire : '0;
    dec_ref_q  <= dec_ref;
  end

  always_comb begin
    dec_ref[0] = kvq_gbuf_dec;
    for (int core = 0; core < NUM_CORES; core++) begin
      dec_ref[1+core] = core_gbuf_dec[core];
    end
    case (stmu_gbuf_alloc_class)
      SLOT_STAGE: class_slots = slot_mask_t'((64'd1 << NUM_STAGE_SLOTS) - 64'd1);
      SLOT_Q: class_slots = slot_mask_t'(((64'd1 << NUM_Q_SLOTS) - 64'd1) << FIRST_Q_SLOT);
      SLOT_KV: class_slots = slot_mask_t'(((64'd1 << NUM_KV_SLOTS) - 64'd1) << FIRST_KV_SLOT);
      default: class_slots = '0;
    endcase
  end

  // WATCHED SLOT
  // The watched slot is any slot, picked by the solver and held for the whole trace, so a pass
  // covers every slot while the model stays one slot wide.
  slot_id_t watch_q;

  always_ff @(posedge clk) begin
    watch_q <= watch_q;
  end

  // REFERENCE MODEL
  // The count is kept wider than the unit's, so a wrap shows as a mismatch. A decrement is
  // applied the cycle after its handshake. The tile manager keeps the count within REF_W bits
  // with the decrements still in the input register.
  logic      model_held_q;
  wide_t     model_count_q;
  slot_gen_t model_gen_q;
  logic      model_free;
  logic      live_q;  // granted and not free since
  logic      delivered_q;  // grant taken by the tile manager
  logic      op_hit;
  wide_t     add_count;
  wide_t     dec_count;
  wide_t     new_count;
  logic      model_held_next;
  wide_t     model_count_next;
  logic      watch_pick;

  always_comb begin
    watch_pick = pick[watch_q];
    model_free = !model_held_q && model_count_q == '0;
    op_hit = op_fire && stmu_gbuf_slot_op.slot == watch_q && stmu_gbuf_slot_op.gen == model_gen_q;
    add_count = (op_hit && stmu_gbuf_slot_op.op == SLOT_OP_ADD) ?
        wide_t'(stmu_gbuf_slot_op.count) : '0;
    dec_count = '0;
    new_count = '0;
    for (int dec = 0; dec < NUM_DECS; dec++) begin
      if (dec_fire_q[dec] && dec_ref_q[dec].slot == watch_q && dec_ref_q[dec].gen == model_gen_q)
      begin
        dec_count = dec_count + wide_t'(1);
      end
      if (dec_fire[dec] && dec_ref[dec].slot == watch_q && dec_ref[dec].gen == model_gen_q) begin
        new_count = new_count + wide_t'(1);
      end
    end
    model_held_next  = model_held_q && !(op_hit && stmu_gbuf_slot_op.op == SLOT_OP_RELEASE);
    model_count_next = model_count_q + add_count - dec_count;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_held_q  <= 1'b0;
      model_count_q <= '0;
      model_gen_q   <= '0;
      live_q        <= 1'b0;
      delivered_q   <= 1'b0;
    end else begin
      model_held_q  <= model_held_next;
      model_count_q <= model_count_next;
      if (!model_held_next && model_count_next == '0) begin
        live_q <= 1'b0;
      end
      if (grant_fire && gbuf_stmu_grant.slot == watch_q) begin
        delivered_q <= 1'b1;
      end
      if (alloc_fire && watch_pick) begin
        model_held_q  <= 1'b1;
        model_count_q <= '0;
        model_gen_q   <= model_gen_q + slot_gen_t'(1);
        live_q        <= 1'b1;
        delivered_q   <= 1'b0;
      end
    end
  end

  // ENVIRONMENT
  // Only the owner of a delivered grant adds or releases, and readers never give back more
  // than was added. An alloc names one of the three classes, and one refused by the registered
  // ready stays offered with its class, as the bound checker of the port requires.
  logic        alloc_stalled_q;
  slot_class_e alloc_class_q;

  always_ff @(posedge clk) begin
    alloc_stalled_q <= rst_n && stmu_gbuf_alloc_valid && !gbuf_stmu_alloc_ready;
    alloc_class_q   <= stmu_gbuf_alloc_class;
  end

  always_comb begin
    assume (32'(watch_q) < NUM_SLOTS);
    if (rst_n) begin
      assume (!stmu_gbuf_alloc_valid || class_slots != '0);
      assume (!alloc_stalled_q || (stmu_gbuf_alloc_valid && stmu_gbuf_alloc_class == alloc_class_q));
      assume (!op_hit || (delivered_q && model_held_q));
      assume (dec_count + new_count <= model_count_q);
      assume (model_count_q + add_count - dec_count <= wide_t'(COUNT_MAX));
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      // grants
      assert (!alloc_fire || (pick != '0 && (pick & (pick - slot_mask_t'(1))) == '0));
      assert (!alloc_fire || (pick & ~class_slots) == '0);
      assert (!(alloc_fire && watch_pick) || model_free);
      assert (!(alloc_fire && watch_pick) || !live_q);
      assert (!gbuf_stmu_grant_valid || 32'(gbuf_stmu_grant.slot) < NUM_SLOTS);
      if (gbuf_stmu_grant_valid && gbuf_stmu_grant.slot == watch_q) begin
        assert (gbuf_stmu_grant.gen == model_gen_q);
        assert (!delivered_q);
        assert (model_held_q);
      end

      // slot state
      assert (u_dut.slot_held_q[watch_q] == model_held_q);
      assert (wide_t'(u_dut.slot_count_q[watch_q]) == model_count_q);
      assert (u_dut.slot_gen_q[watch_q] == model_gen_q);
      assert (u_dut.slot_free[watch_q] == model_free);
      assert (live_q == !model_free);

      // decrement input register
      assert (u_dut.dec_valid_q == dec_fire_q);
      for (int dec = 0; dec < NUM_DECS; dec++) begin
        assert (!dec_fire_q[dec] || u_dut.dec_ref_q[dec] == dec_ref_q[dec]);
      end
      assert (dec_count <= model_count_q);
    end
  end

  // ONE-STEP CHECK
  // A slot that no alloc, current-generation op or decrement touches keeps its state, and a
  // touched one moves by exactly the accepted adds and decrements.
  logic      step_valid_q = 1'b0;
  logic      step_held_q;
  wide_t     step_count_q;
  slot_gen_t step_gen_q;
  logic      dut_op_hit;
  wide_t     dut_add;
  wide_t     dut_dec;

  always_comb begin
    dut_op_hit = op_fire && stmu_gbuf_slot_op.slot == watch_q &&
        stmu_gbuf_slot_op.gen == u_dut.slot_gen_q[watch_q];
    dut_add = (dut_op_hit && stmu_gbuf_slot_op.op == SLOT_OP_ADD) ?
        wide_t'(stmu_gbuf_slot_op.count) : '0;
    dut_dec = '0;
    for (int dec = 0; dec < NUM_DECS; dec++) begin
      if (dec_fire_q[dec] && dec_ref_q[dec].slot == watch_q &&
          dec_ref_q[dec].gen == u_dut.slot_gen_q[watch_q]) begin
        dut_dec = dut_dec + wide_t'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    step_valid_q <= rst_n && !(alloc_fire && watch_pick);
    step_held_q <= u_dut.slot_held_q[watch_q] &&
        !(dut_op_hit && stmu_gbuf_slot_op.op == SLOT_OP_RELEASE);
    step_count_q <= wide_t'(u_dut.slot_count_q[watch_q]) + dut_add - dut_dec;
    step_gen_q <= u_dut.slot_gen_q[watch_q];
  end

  always_comb begin
    if (rst_n && step_valid_q) begin
      assert (u_dut.slot_held_q[watch_q] == step_held_q);
      assert (wide_t'(u_dut.slot_count_q[watch_q]) == step_count_q);
      assert (u_dut.slot_gen_q[watch_q] == step_gen_q);
    end
  end

`ifdef FORMAL_COVER
  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      cover (model_count_q == wide_t'(NUM_CORES) && dec_count >= wide_t'(3));
      cover (op_fire && stmu_gbuf_slot_op.slot == watch_q && !op_hit && model_held_q);
      cover (alloc_fire && watch_pick && model_gen_q == slot_gen_t'(2));
      cover (alloc_fire && alloc_stalled_q);
    end
  end
`endif

endmodule
