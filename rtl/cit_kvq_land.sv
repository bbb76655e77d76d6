// Landing snoop: beats landed per staging slot and the per-lane V bounds of each key half.
module cit_kvq_land
  import cit_pkg::*;
  import cit_fp_pkg::*;
  import cit_kvq_pkg::*;
#(
    parameter int unsigned BEAT_COUNT_W = 10
) (
    input logic clk,
    input logic rst_n,
    input logic dma_kvq_land_valid,
    input gbuf_wr_req_t dma_kvq_land,
    input logic clear_valid,
    input logic [$clog2(NUM_STAGE_SLOTS)-1:0] clear_slot,
    output logic [NUM_STAGE_SLOTS-1:0][BEAT_COUNT_W-1:0] landed_count,
    input logic [$clog2(NUM_STAGE_SLOTS)-1:0] bound_slot,
    input logic [2:0] bound_block,
    output kvq_bound_t [1:0][15:0] bound_pair  // [key half][lane]
);

  localparam int unsigned STAGE_SEL_W = $clog2(NUM_STAGE_SLOTS);
  localparam int unsigned BLOCKS = STAGE_ROW_WORDS;
  localparam int unsigned BLOCK_LANES = 16;
  localparam int unsigned ROW_W = $clog2(TILE_KEYS);

  typedef kvq_bound_t [BLOCK_LANES-1:0] block_bound_t;
  typedef bf16_t [BLOCK_LANES-1:0] block_value_t;

  localparam kvq_bound_t BOUND_CLEAR = '{hi: KVQ_BOUND_HI_CLEAR, lo: KVQ_BOUND_LO_CLEAR};

  // LANDING CAPTURE
  logic land_valid_q;
  logic [STAGE_SEL_W-1:0] land_slot_q;
  logic land_half_q;
  logic [2:0] land_block_q;
  block_value_t land_value_q;
  logic land_staging;

  assign land_staging = dma_kvq_land.addr < gbuf_addr_t'(Q_BASE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_valid_q <= 1'b0;
    end else begin
      land_valid_q <= dma_kvq_land_valid && land_staging;
    end
  end

  // Non-finite elements land as +0 and subnormals as a zero of their sign, so no landed value
  // is an infinity.
  always_ff @(posedge clk) begin
    if (dma_kvq_land_valid && land_staging) begin
      land_slot_q  <= STAGE_SEL_W'(dma_kvq_land.addr >> $clog2(STAGE_SLOT_WORDS));
      land_half_q  <= dma_kvq_land.addr[$clog2(STAGE_ROW_WORDS)+ROW_W-1];
      land_block_q <= dma_kvq_land.addr[2:0];
      for (int lane = 0; lane < BLOCK_LANES; lane++) begin
        if (bf16_is_nonfinite(dma_kvq_land.data[16*lane+:16])) begin
          land_value_q[lane] <= 16'h0000;
        end else if (dma_kvq_land.data[16*lane+7+:8] == 8'h00) begin
          land_value_q[lane] <= {dma_kvq_land.data[16*lane+15], 15'h0000};
        end else begin
          land_value_q[lane] <= dma_kvq_land.data[16*lane+:16];
        end
      end
    end
  end

  // LANDED BEATS
  // The count and bounds of a slot are cleared when the slot's staging decrement is taken.
  // Every landed slot has had its work reach the quantizer, which always decrements it, and
  // the slot is freed and granted again only after that decrement, so a new tile always lands
  // on a cleared slot. A clear wins over a beat of the old tile in the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landed_count <= '0;
    end else begin
      for (int slot = 0; slot < NUM_STAGE_SLOTS; slot++) begin
        if (clear_valid && (clear_slot == STAGE_SEL_W'(slot))) begin
          landed_count[slot] <= '0;
        end else if (land_valid_q && (land_slot_q == STAGE_SEL_W'(slot))) begin
          landed_count[slot] <= landed_count[slot] + 1'b1;
        end
      end
    end
  end

  // V BOUNDS PER LANE AND KEY HALF
  block_bound_t [NUM_STAGE_SLOTS-1:0][1:0][BLOCKS-1:0] lane_bound_q;
  block_bound_t merge_old;
  block_bound_t merge_new;

  assign merge_old = lane_bound_q[land_slot_q][land_half_q][land_block_q];

  always_comb begin
    for (int lane = 0; lane < BLOCK_LANES; lane++) begin
      merge_new[lane].hi = kvq_bf16_lt(merge_old[lane].hi, land_value_q[lane]) ?
          land_value_q[lane] : merge_old[lane].hi;
      merge_new[lane].lo = kvq_bf16_lt(land_value_q[lane], merge_old[lane].lo) ?
          land_value_q[lane] : merge_old[lane].lo;
    end
  end

  // Bounds are cleared with the slot, so they need the cleared value at reset too.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_bound_q <= {(NUM_STAGE_SLOTS * 2 * BLOCKS * BLOCK_LANES) {BOUND_CLEAR}};
    end else begin
      if (land_valid_q) begin
        lane_bound_q[land_slot_q][land_half_q][land_block_q] <= merge_new;
      end
      if (clear_valid) begin
        lane_bound_q[clear_slot] <= {(2 * BLOCKS * BLOCK_LANES) {BOUND_CLEAR}};
      end
    end
  end

  // READ PORT
  always_ff @(posedge clk) begin
    bound_pair[0] <= lane_bound_q[bound_slot][0][bound_block];
    bound_pair[1] <= lane_bound_q[bound_slot][1][bound_block];
  end

endmodule
