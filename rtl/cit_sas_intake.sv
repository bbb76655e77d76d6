// Post intake: copies Q and KV slots from the global buffer into the local buffers.
module cit_sas_intake
  import cit_pkg::*;
  import cit_sas_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic       stmu_core_post_valid,
    input  core_post_t stmu_core_post,
    output logic       core_stmu_post_ready,

    output logic         core_gbuf_rd_valid,
    output gbuf_rd_req_t core_gbuf_rd_req,
    input  logic         gbuf_core_rd_ready,
    input  logic         gbuf_core_rdata_valid,
    input  gbuf_word_t   gbuf_core_rdata,

    output logic      core_gbuf_dec_valid,
    output slot_ref_t core_gbuf_dec,
    input  logic      gbuf_core_dec_ready,

    output logic       intake_dispatch_entry_valid,
    output sas_entry_t intake_dispatch_entry,
    input  logic       dispatch_intake_entry_ready,

    input  logic      [1:0] flow_intake_q_free,
    input  logic      [1:0] flow_intake_k_free,
    input  logic      [1:0] flow_intake_v_free,
    output logic            intake_flow_q_claim_valid,
    output logic            intake_flow_k_claim_valid,
    output logic            intake_flow_v_claim_valid,
    output logic            intake_flow_q_loaded_valid,
    output logic            intake_flow_kv_loaded_valid,
    output logic            intake_flow_bank,
    output tile_tag_t       intake_flow_tile_tag,

    // Abort drain
    input  logic [NUM_JOB_TAGS-1:0] cmd_unit_drain,
    output logic [NUM_JOB_TAGS-1:0] intake_sas_holds,

    output logic       intake_buf_q_wr_valid,
    output logic       intake_buf_kv_wr_valid,
    output logic       intake_buf_wr_select,    // Q bank or KV tile parity
    output slot_word_t intake_buf_wr_offset,
    output gbuf_word_t intake_buf_wr_data
);

  typedef enum logic [2:0] {
    INTAKE_IDLE  = 3'd0,
    INTAKE_COPY  = 3'd1,
    INTAKE_DRAIN = 3'd2,
    INTAKE_DEC   = 3'd3,
    INTAKE_PUSH  = 3'd4
  } intake_state_e;

  // Reads in flight: the request queue, the read pipeline and one spare
  localparam int unsigned RETURN_DEPTH = GBUF_REQ_DEPTH + GBUF_RD_LATENCY + 1;
  localparam int unsigned RETURN_COUNT_W = $clog2(RETURN_DEPTH + 1);


  localparam slot_word_t Q_LAST_WORD = slot_word_t'(Q_SLOT_WORDS - 1);
  localparam slot_word_t KV_LAST_WORD = slot_word_t'(KV_SLOT_WORDS - 1);

  intake_state_e state_q;
  intake_state_e state_next;
  core_post_t post_q;
  gbuf_addr_t base_q;
  slot_word_t index_q;
  slot_word_t offset_s0;
  logic is_q_s0;
  logic is_kv_s0;
  logic last_word_s0;
  logic k_phase_s0;
  logic gate_s0;
  logic rd_fire_s0;
  logic copy_done_s0;
  logic q_claimed_q;
  logic k_claimed_q;
  logic v_claimed_q;
  logic bank_q;  // bank of the block being copied or last copied
  logic next_bank_q;
  tile_tag_t tile_tag_q;
  tile_tag_t next_tile_tag_q;
  fp32_t exp_alpha_q;
  logic return_room;  // a read may be issued without overrunning the return queue
  logic returns_pending;
  logic post_fire;
  logic post_drop;  // a post of a draining tag: decrement its slot and take it no further
  logic drop_q;

  // POST ACCEPT
  // Ready stays low until the first cycle after reset so that no post is taken while in reset.
  logic running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign core_stmu_post_ready = running_q && (state_q == INTAKE_IDLE);
  assign post_fire = stmu_core_post_valid && core_stmu_post_ready;
  assign post_drop = cmd_unit_drain[stmu_core_post.tag];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q <= 1'b0;
    end else if (post_fire) begin
      drop_q <= post_drop;
    end
  end

  always_comb begin
    intake_sas_holds = '0;
    intake_sas_holds[post_q.tag] = state_q != INTAKE_IDLE;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_q <= '0;
      base_q <= '0;
    end else if (post_fire) begin
      post_q <= stmu_core_post;
      base_q <= slot_base(stmu_core_post.slot);
    end
  end

  // Tile tags and block banks run on across blocks and jobs, so tile parity alternates at every boundary.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q          <= 1'b0;
      next_bank_q     <= 1'b0;
      tile_tag_q      <= '0;
      next_tile_tag_q <= '0;
      exp_alpha_q     <= '0;
    end else if (post_fire && !post_drop) begin
      if (stmu_core_post.kind == POST_QBLOCK) begin
        bank_q      <= next_bank_q;
        next_bank_q <= !next_bank_q;
        exp_alpha_q <= stmu_core_post.exp_alpha;
      end
      if (stmu_core_post.kind == POST_KVTILE) begin
        tile_tag_q      <= next_tile_tag_q;
        next_tile_tag_q <= next_tile_tag_q + TILE_TAG_W'(1);
      end
    end
  end

  // COPY ADDRESSES
  // KV words go K rows, K scales, V lanes, V scales, so the K half can be owned before V is free.
  assign is_q_s0  = post_q.kind == POST_QBLOCK;
  assign is_kv_s0 = post_q.kind == POST_KVTILE;

  always_comb begin
    offset_s0 = index_q;
    if (is_kv_s0) begin
      if (index_q < slot_word_t'(K_DATA_WORDS)) begin
        offset_s0 = index_q;
      end else if (index_q < slot_word_t'(K_PHASE_WORDS)) begin
        offset_s0 = index_q + slot_word_t'(K_SCALE_OFFSET - K_DATA_WORDS);
      end else if (index_q < slot_word_t'(K_PHASE_WORDS + V_DATA_WORDS)) begin
        offset_s0 = index_q - slot_word_t'(K_SCALE_WORDS);
      end else begin
        offset_s0 = index_q;
      end
    end
  end

  assign k_phase_s0 = index_q < slot_word_t'(K_PHASE_WORDS);
  assign last_word_s0 = is_q_s0 ? (index_q == Q_LAST_WORD) : (index_q == KV_LAST_WORD);
  assign gate_s0 = is_q_s0 ? q_claimed_q : (k_phase_s0 ? k_claimed_q : v_claimed_q);

  assign core_gbuf_rd_valid = (state_q == INTAKE_COPY) && gate_s0 && return_room;
  assign core_gbuf_rd_req.addr = base_q + gbuf_addr_t'(offset_s0);
  assign rd_fire_s0 = core_gbuf_rd_valid && gbuf_core_rd_ready;
  assign copy_done_s0 = rd_fire_s0 && last_word_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= '0;
    end else if (post_fire || rd_fire_s0) begin
      index_q <= post_fire ? '0 : index_q + slot_word_t'(1);
    end
  end

  // BUFFER CLAIMS
  assign intake_flow_q_claim_valid = (state_q == INTAKE_COPY) && is_q_s0 && !q_claimed_q &&
      flow_intake_q_free[bank_q];
  assign intake_flow_k_claim_valid = (state_q == INTAKE_COPY) && is_kv_s0 && !k_claimed_q &&
      flow_intake_k_free[tile_tag_q[0]];
  assign intake_flow_v_claim_valid = (state_q == INTAKE_COPY) && is_kv_s0 && !v_claimed_q &&
      flow_intake_v_free[tile_tag_q[0]];
  assign intake_flow_bank = bank_q;
  assign intake_flow_tile_tag = tile_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_claimed_q <= 1'b0;
      k_claimed_q <= 1'b0;
      v_claimed_q <= 1'b0;
    end else begin
      if (post_fire || intake_flow_q_claim_valid) begin
        q_claimed_q <= !post_fire;
      end
      if (post_fire || intake_flow_k_claim_valid) begin
        k_claimed_q <= !post_fire;
      end
      if (post_fire || intake_flow_v_claim_valid) begin
        v_claimed_q <= !post_fire;
      end
    end
  end

  // READ RETURNS
  // Words come back in request order, at least GBUF_RD_LATENCY cycles after each request
  // handshake, and each takes the next offset from the return queue.
  logic [RETURN_COUNT_W-1:0] return_count;
  slot_word_t return_offset;

  cit_fifo #(
      .WIDTH($bits(slot_word_t)),
      .DEPTH(RETURN_DEPTH)
  ) u_return (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rd_fire_s0),
      .push_ready(return_room),
      .push_data (offset_s0),
      .pop_valid (returns_pending),
      .pop_ready (gbuf_core_rdata_valid),
      .pop_data  (return_offset),
      .count     (return_count)
  );

  assign intake_buf_q_wr_valid = gbuf_core_rdata_valid && is_q_s0;
  assign intake_buf_kv_wr_valid = gbuf_core_rdata_valid && is_kv_s0;
  assign intake_buf_wr_select = is_q_s0 ? bank_q : tile_tag_q[0];
  assign intake_buf_wr_offset = return_offset;
  assign intake_buf_wr_data = gbuf_core_rdata;

  // The block's exp_alpha is taken from exp_alpha_q, and the return count is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  assign unused_fields = (^post_q.exp_alpha) ^ (^return_count);
  /* verilator lint_on UNUSEDSIGNAL */

  assign intake_flow_q_loaded_valid = (state_q == INTAKE_DRAIN) && !returns_pending && is_q_s0;
  assign intake_flow_kv_loaded_valid = (state_q == INTAKE_DRAIN) && !returns_pending && is_kv_s0;

  // SLOT DECREMENT
  assign core_gbuf_dec_valid = state_q == INTAKE_DEC;
  assign core_gbuf_dec.slot = post_q.slot;
  assign core_gbuf_dec.gen = post_q.gen;

  // DISPATCH ENTRY
  assign intake_dispatch_entry_valid = state_q == INTAKE_PUSH;

  always_comb begin
    intake_dispatch_entry              = '0;
    intake_dispatch_entry.kind         = post_q.kind;
    intake_dispatch_entry.job_tag      = post_q.tag;
    intake_dispatch_entry.tile_tag     = tile_tag_q;
    intake_dispatch_entry.bank         = bank_q;
    intake_dispatch_entry.serve        = post_q.serve;
    intake_dispatch_entry.first        = post_q.first;
    intake_dispatch_entry.last         = post_q.last;
    intake_dispatch_entry.head_dim_128 = post_q.head_dim_128;
    intake_dispatch_entry.group        = post_q.group;
    intake_dispatch_entry.half_valid   = post_q.half_valid;
    intake_dispatch_entry.key_valid    = post_q.key_valid;
    intake_dispatch_entry.exp_alpha    = exp_alpha_q;
    intake_dispatch_entry.qhalf_valid  = post_q.qhalf_valid;
    intake_dispatch_entry.out          = post_q.out;
    intake_dispatch_entry.token_stride = post_q.token_stride;
    intake_dispatch_entry.row_stride   = post_q.row_stride;
    intake_dispatch_entry.plane_stride = post_q.plane_stride;
    intake_dispatch_entry.int8_out     = post_q.int8_out;
  end

  // STATE
  always_comb begin
    state_next = state_q;
    case (state_q)
      INTAKE_IDLE: begin
        if (post_fire) begin
          if (stmu_core_post.kind == POST_JOBEND) begin
            state_next = post_drop ? INTAKE_IDLE : INTAKE_PUSH;
          end else begin
            state_next = post_drop ? INTAKE_DEC : INTAKE_COPY;
          end
        end
      end
      INTAKE_COPY: begin
        if (copy_done_s0) begin
          state_next = INTAKE_DRAIN;
        end
      end
      INTAKE_DRAIN: begin
        if (!returns_pending) begin
          state_next = INTAKE_DEC;
        end
      end
      INTAKE_DEC: begin
        if (gbuf_core_dec_ready) begin
          state_next = drop_q ? INTAKE_IDLE : INTAKE_PUSH;
        end
      end
      INTAKE_PUSH: begin
        if (dispatch_intake_entry_ready) begin
          state_next = INTAKE_IDLE;
        end
      end
      default: state_next = INTAKE_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= INTAKE_IDLE;
    end else begin
      state_q <= state_next;
    end
  end

endmodule
