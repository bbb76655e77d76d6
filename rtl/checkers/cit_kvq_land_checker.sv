// Bound assertions for the quantizer's landing snoop.
module cit_kvq_land_checker
  import cit_pkg::*;
  import cit_fp_pkg::*;
  import cit_kvq_pkg::*;
#(
    parameter  int unsigned COUNT_W     = KVQ_BEAT_COUNT_W,
    localparam int unsigned BLOCKS      = STAGE_ROW_WORDS,
    localparam int unsigned BLOCK_LANES = KVQ_BLOCK_LANES,
    localparam int unsigned ENTRY_W     = KVQ_STAGE_SEL_W + 1 + $clog2(BLOCKS),
    localparam int unsigned HALF_W      = KVQ_STAGE_SEL_W + $clog2(BLOCKS)
) (
    input logic                                                          clk,
    input logic                                                          rst_n,
    input logic                                                          clear_valid,
    input logic       [KVQ_STAGE_SEL_W-1:0]                              clear_slot,
    input logic       [NUM_STAGE_SLOTS-1:0][    COUNT_W-1:0]             landed_count,
    input logic       [KVQ_STAGE_SEL_W-1:0]                              bound_slot,
    input logic       [                2:0]                              bound_block,
    input kvq_bound_t [                1:0][BLOCK_LANES-1:0]             bound_pair,
    // Capture and merge
    input logic                                                          land_valid_q,
    input logic       [        ENTRY_W-1:0]                              land_entry_q,
    input bf16_t      [    BLOCK_LANES-1:0]                              land_value_q,
    input logic       [NUM_STAGE_SLOTS-1:0][            1:0][BLOCKS-1:0] entry_valid_q,
    input logic                                                          merge_bypass_q,
    input kvq_bound_t [    BLOCK_LANES-1:0]                              merge_old,
    // RAM ports
    input logic                                                          merge_read,
    input logic       [        ENTRY_W-1:0]                              merge_read_address,
    input logic                                                          merge_write,
    input logic       [        ENTRY_W-1:0]                              merge_write_address,
    input logic       [                1:0]                              bound_write,
    input logic       [         HALF_W-1:0]                              bound_write_address,
    input logic       [         HALF_W-1:0]                              bound_read_address,
    input logic       [                1:0]                              bound_bypass_q
);

  localparam kvq_bound_t BOUND_CLEAR = '{hi: KVQ_BOUND_HI_CLEAR, lo: KVQ_BOUND_LO_CLEAR};

  typedef kvq_bound_t [BLOCK_LANES-1:0] block_bound_t;

  // disable iff reads the asynchronous reset, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */

  // SLOT CLEAR
  // A slot's words change only with a counted beat and are cleared with its count, so a slot
  // without beats holds no bound of an earlier tile.
  for (genvar slot = 0; slot < NUM_STAGE_SLOTS; slot++) begin : g_slot
    logic land_on_slot;

    assign land_on_slot = land_valid_q && (land_entry_q[ENTRY_W-1-:KVQ_STAGE_SEL_W] ==
        KVQ_STAGE_SEL_W'(slot));

    a_bounds_cleared_with_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        landed_count[slot] == '0 |-> entry_valid_q[slot] == '0)
    else $error("staging slot without landed beats holds V bounds");

    a_clear_wins :
    assert property (@(posedge clk) disable iff (!rst_n)
        clear_valid && (clear_slot == KVQ_STAGE_SEL_W'(slot)) && land_on_slot |=>
        (entry_valid_q[slot] == '0) && (landed_count[slot] == '0))
    else $error("beat of the old tile kept over a staging clear in the same cycle");
  end

  // RAM HAZARDS
  // The register files return X for a read of the word being written, so the bypass must be
  // taken after every such read and after no other.
  logic merge_collide_q;
  logic [1:0] bound_collide_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_collide_q <= 1'b0;
      bound_collide_q <= '0;
    end else begin
      merge_collide_q <= merge_read && merge_write && (merge_read_address == merge_write_address);
      for (int half = 0; half < 2; half++) begin
        bound_collide_q[half] <= bound_write[half] && (bound_write_address == bound_read_address);
      end
    end
  end

  a_merge_bypass_exact :
  assert property (@(posedge clk) disable iff (!rst_n) merge_bypass_q == merge_collide_q)
  else $error("merge bypass differs from a read of the word being written");

  a_bound_bypass_exact :
  assert property (@(posedge clk) disable iff (!rst_n) bound_bypass_q == bound_collide_q)
  else $error("bound port bypass differs from a read of the word being written");

  // FLOP TABLE MODEL
  // The bounds are kept here as a plain flop table, and the merge and the read port must
  // match it in every cycle, so no X of a colliding read reaches either.
  block_bound_t [NUM_STAGE_SLOTS-1:0][1:0][BLOCKS-1:0] model_bound_q;
  block_bound_t [1:0] model_pair_q;
  block_bound_t model_old;
  block_bound_t model_new;

  assign model_old = model_bound_q[land_entry_q[ENTRY_W-1-:KVQ_STAGE_SEL_W]]
      [land_entry_q[HALF_W-KVQ_STAGE_SEL_W]][land_entry_q[HALF_W-KVQ_STAGE_SEL_W-1:0]];

  always_comb begin
    for (int lane = 0; lane < BLOCK_LANES; lane++) begin
      model_new[lane].hi = kvq_bf16_lt(model_old[lane].hi, land_value_q[lane]) ?
          land_value_q[lane] : model_old[lane].hi;
      model_new[lane].lo = kvq_bf16_lt(land_value_q[lane], model_old[lane].lo) ?
          land_value_q[lane] : model_old[lane].lo;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_bound_q <= {(NUM_STAGE_SLOTS * 2 * BLOCKS * BLOCK_LANES) {BOUND_CLEAR}};
      model_pair_q  <= {(2 * BLOCK_LANES) {BOUND_CLEAR}};
    end else begin
      if (land_valid_q) begin
        model_bound_q[land_entry_q[ENTRY_W-1-:KVQ_STAGE_SEL_W]]
            [land_entry_q[HALF_W-KVQ_STAGE_SEL_W]]
            [land_entry_q[HALF_W-KVQ_STAGE_SEL_W-1:0]] <= model_new;
      end
      if (clear_valid) begin
        model_bound_q[clear_slot] <= {(2 * BLOCKS * BLOCK_LANES) {BOUND_CLEAR}};
      end
      model_pair_q[0] <= model_bound_q[bound_slot][0][bound_block];
      model_pair_q[1] <= model_bound_q[bound_slot][1][bound_block];
    end
  end

  a_merge_matches_model :
  assert property (@(posedge clk) disable iff (!rst_n) land_valid_q |-> merge_old == model_old)
  else $error("landing merge read a bound that differs from the flop table");

  a_bound_matches_model :
  assert property (@(posedge clk) disable iff (!rst_n) bound_pair == model_pair_q)
  else $error("bound port returned a bound that differs from the flop table");

  // The bypasses are reached in the streams.
  c_merge_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) merge_bypass_q);

  c_bound_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) bound_bypass_q != '0);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind cit_kvq_land cit_kvq_land_checker #(
    .COUNT_W(BEAT_COUNT_W)
) u_kvq_land_checker (
    .merge_read(u_merge_ram.re),
    .merge_read_address(u_merge_ram.raddr),
    .merge_write(u_merge_ram.we),
    .merge_write_address(u_merge_ram.waddr),
    .bound_write({g_half[1].u_bound_ram.we, g_half[0].u_bound_ram.we}),
    .bound_write_address(g_half[0].u_bound_ram.waddr),
    .bound_read_address(g_half[0].u_bound_ram.raddr),
    .*
);
