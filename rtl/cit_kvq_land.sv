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
  localparam int unsigned BLOCK_W = $clog2(BLOCKS);
  localparam int unsigned BLOCK_LANES = 16;
  localparam int unsigned ROW_W = $clog2(TILE_KEYS);
  localparam int unsigned ENTRIES = NUM_STAGE_SLOTS * 2 * BLOCKS;
  localparam int unsigned HALF_ENTRIES = NUM_STAGE_SLOTS * BLOCKS;
  localparam int unsigned HALF_ENTRY_W = STAGE_SEL_W + BLOCK_W;

  typedef kvq_bound_t [BLOCK_LANES-1:0] block_bound_t;
  typedef bf16_t [BLOCK_LANES-1:0] block_value_t;

  // One word of bounds: 16 lanes of one block and key half
  typedef struct packed {
    logic [STAGE_SEL_W-1:0] slot;
    logic                   half;
    logic [BLOCK_W-1:0]     block;
  } bound_entry_t;

  localparam kvq_bound_t BOUND_CLEAR = '{hi: KVQ_BOUND_HI_CLEAR, lo: KVQ_BOUND_LO_CLEAR};
  localparam block_bound_t BLOCK_CLEAR = {BLOCK_LANES{BOUND_CLEAR}};

  // LANDING CAPTURE
  logic land_staging;
  logic land_take;
  bound_entry_t land_entry;
  logic land_valid_q;
  bound_entry_t land_entry_q;
  block_value_t land_value_q;

  assign land_staging = dma_kvq_land.addr < gbuf_addr_t'(Q_BASE);
  assign land_take = dma_kvq_land_valid && land_staging;
  assign land_entry = '{
          slot: STAGE_SEL_W'(dma_kvq_land.addr >> $clog2(STAGE_SLOT_WORDS)),
          half: dma_kvq_land.addr[$clog2(STAGE_ROW_WORDS)+ROW_W-1],
          block: dma_kvq_land.addr[BLOCK_W-1:0]
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_valid_q <= 1'b0;
    end else begin
      land_valid_q <= land_take;
    end
  end

  // Non-finite elements land as +0 and subnormals as a zero of their sign, so no landed value
  // is an infinity.
  always_ff @(posedge clk) begin
    if (land_take) begin
      land_entry_q <= land_entry;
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
        end else if (land_valid_q && (land_entry_q.slot == STAGE_SEL_W'(slot))) begin
          landed_count[slot] <= landed_count[slot] + 1'b1;
        end
      end
    end
  end

  // WORD VALID BITS
  // A clear resets only these bits, so a whole slot clears in one cycle and a word whose bit is
  // low reads as the cleared bound, whatever its RAM word holds.
  logic [NUM_STAGE_SLOTS-1:0][1:0][BLOCKS-1:0] entry_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
    end else begin
      for (int slot = 0; slot < NUM_STAGE_SLOTS; slot++) begin
        if (clear_valid && (clear_slot == STAGE_SEL_W'(slot))) begin
          entry_valid_q[slot] <= '0;
        end else if (land_valid_q && (land_entry_q.slot == STAGE_SEL_W'(slot))) begin
          entry_valid_q[slot][land_entry_q.half][land_entry_q.block] <= 1'b1;
        end
      end
    end
  end

  // MERGE COPY
  // The beat's word is read as it is accepted and merged in the capture cycle. A beat on the
  // word written by the beat before it reads X from the RAM, so it takes that write's data
  // from a register instead.
  logic merge_collide;
  logic merge_bypass_q;
  logic merge_entry_valid;
  block_bound_t merge_ram_data;
  block_bound_t merge_new_q;
  block_bound_t merge_old;
  block_bound_t merge_new;

  assign merge_collide = land_take && land_valid_q && (land_entry == land_entry_q);
  assign merge_entry_valid = entry_valid_q[land_entry_q.slot][land_entry_q.half][land_entry_q.block];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_bypass_q <= 1'b0;
    end else begin
      merge_bypass_q <= merge_collide;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_collide) begin
      merge_new_q <= merge_new;
    end
  end

  always_comb begin
    if (!merge_entry_valid) begin
      merge_old = BLOCK_CLEAR;
    end else if (merge_bypass_q) begin
      merge_old = merge_new_q;
    end else begin
      merge_old = merge_ram_data;
    end
  end

  always_comb begin
    for (int lane = 0; lane < BLOCK_LANES; lane++) begin
      merge_new[lane].hi = kvq_bf16_lt(merge_old[lane].hi, land_value_q[lane]) ?
          land_value_q[lane] : merge_old[lane].hi;
      merge_new[lane].lo = kvq_bf16_lt(land_value_q[lane], merge_old[lane].lo) ?
          land_value_q[lane] : merge_old[lane].lo;
    end
  end

  cit_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH($bits(block_bound_t))
  ) u_merge_ram (
      .clk  (clk),
      .re   (land_take),
      .raddr(land_entry),
      .rdata(merge_ram_data),
      .we   (land_valid_q),
      .waddr(land_entry_q),
      .wdata(merge_new)
  );

  // READ PORT COPY
  // One RAM per key half, so the port reads both halves of a block at once. A read of the
  // word being merged returns the bound before the merge, as the flop table did, so it takes
  // the merge's old bound from a register.
  logic [HALF_ENTRY_W-1:0] bound_read_address;
  logic [HALF_ENTRY_W-1:0] bound_write_address;
  logic [1:0] bound_write;
  logic [1:0] bound_collide;
  block_bound_t [1:0] bound_ram_data;
  logic [1:0] bound_valid_q;
  logic [1:0] bound_bypass_q;
  block_bound_t bound_old_q;

  assign bound_read_address  = {bound_slot, bound_block};
  assign bound_write_address = {land_entry_q.slot, land_entry_q.block};

  for (genvar half = 0; half < 2; half++) begin : g_half
    assign bound_write[half]   = land_valid_q && (land_entry_q.half == 1'(half));
    assign bound_collide[half] = bound_write[half] && (bound_write_address == bound_read_address);

    cit_ram_1r1w #(
        .DEPTH(HALF_ENTRIES),
        .WIDTH($bits(block_bound_t))
    ) u_bound_ram (
        .clk  (clk),
        .re   (1'b1),
        .raddr(bound_read_address),
        .rdata(bound_ram_data[half]),
        .we   (bound_write[half]),
        .waddr(bound_write_address),
        .wdata(merge_new)
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_valid_q  <= '0;
      bound_bypass_q <= '0;
    end else begin
      bound_valid_q[0] <= entry_valid_q[bound_slot][0][bound_block];
      bound_valid_q[1] <= entry_valid_q[bound_slot][1][bound_block];
      bound_bypass_q   <= bound_collide;
    end
  end

  always_ff @(posedge clk) begin
    if (bound_collide != '0) begin
      bound_old_q <= merge_old;
    end
  end

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      if (bound_bypass_q[half]) begin
        bound_pair[half] = bound_old_q;
      end else if (!bound_valid_q[half]) begin
        bound_pair[half] = BLOCK_CLEAR;
      end else begin
        bound_pair[half] = bound_ram_data[half];
      end
    end
  end

endmodule
