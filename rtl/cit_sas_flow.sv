// Inter-stage flow control: credits, local buffer ownership and retirement of row-group operations.
module cit_sas_flow
  import cit_pkg::*;
  import cit_sas_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // credits
    input  logic rfu_sas_score_credit,
    input  logic post_sas_credit,
    input  logic dispatch_flow_score_take,
    input  logic dispatch_flow_post_take,
    input  logic core_sas_post_refund,  // a final row group dropped on its way to Post
    output logic flow_dispatch_score_avail,
    output logic flow_dispatch_post_avail,

    // intake claims and fills
    input  logic            intake_flow_q_claim_valid,
    input  logic            intake_flow_k_claim_valid,
    input  logic            intake_flow_v_claim_valid,
    input  logic            intake_flow_q_loaded_valid,
    input  logic            intake_flow_kv_loaded_valid,
    input  logic            intake_flow_bank,
    input  tile_tag_t       intake_flow_tile_tag,
    output logic      [1:0] flow_intake_q_free,
    output logic      [1:0] flow_intake_k_free,
    output logic      [1:0] flow_intake_v_free,

    // P buffer
    input  logic                              dispatch_flow_p_claim_valid,
    input  tile_tag_t                         dispatch_flow_p_claim_tag,
    input  logic        [RG_W-1:0]            dispatch_flow_p_claim_row_group,
    input  job_tag_t                          dispatch_flow_p_claim_job,
    input  logic                              pquant_sas_row_valid,
    input  pquant_row_t                       pquant_sas_row,
    output logic        [1:0]                 flow_dispatch_p_free,
    output logic        [1:0][RG_COUNT_W-1:0] flow_dispatch_p_row_groups,

    // buffers of dropped tiles and blocks
    input logic dispatch_flow_op_fire,
    input tile_tag_t dispatch_flow_op_tag,
    input logic dispatch_flow_qk_fire,
    input logic dispatch_flow_free_q_valid,
    input logic dispatch_flow_free_q_bank,
    input logic dispatch_flow_free_k_valid,
    input logic dispatch_flow_free_v_valid,
    input logic dispatch_flow_free_p_valid,
    input logic dispatch_flow_free_parity,
    output logic flow_dispatch_quiet,

    // tags in the pipeline
    input  logic [NUM_JOB_TAGS-1:0]  cmd_unit_drain,
    input  logic                     rfu_sas_o_valid,
    input  rfu_o_t                   rfu_sas_o,
    input  logic                     rfu_post_o_valid,
    input  rfu_o_t                   rfu_post_o,
    output logic [NUM_JOB_TAGS-1:0]  flow_sas_holds,
    output logic [NUM_TILE_TAGS-1:0] flow_sas_tile_drop,

    // retirement
    input logic       sas_fmcu_beat_valid,
    input fmcu_beat_t sas_fmcu_beat,
    input logic       issue_flow_tile_end,   // with the beat
    input logic       issue_flow_block_end,

    // state for the bound checker
    output buf_state_e [1:0] flow_q_state,
    output buf_state_e [1:0] flow_k_state,
    output buf_state_e [1:0] flow_v_state,
    output tile_tag_t  [1:0] flow_k_tag,
    output tile_tag_t  [1:0] flow_v_tag,
    output logic       [1:0] flow_p_owned,
    output tile_tag_t  [1:0] flow_p_tag,
    output logic             flow_score_full,
    output logic             flow_post_full
);

  localparam int unsigned SCORE_COUNT_W = $clog2(RFU_SCORE_BUFS + 1);
  localparam int unsigned POST_COUNT_W = $clog2(POST_RG_BUFS + 1);
  localparam int unsigned OPS_COUNT_W = 4;

  typedef struct packed {
    logic      valid;
    mac_op_e   op;
    tile_tag_t tag;
    logic      block_end;
    logic      bank;
  } retire_t;

  logic [SCORE_COUNT_W-1:0] score_count_q;
  logic [POST_COUNT_W-1:0] post_count_q;
  logic [OPS_COUNT_W-1:0] ops_count_q;
  logic [OPS_COUNT_W-1:0] p_pending_q;
  logic [FMCU_LATENCY-1:0] op_end_q;
  logic op_end_s0;
  retire_t [FMCU_LATENCY-1:0] retire_q;
  retire_t retire_s0;
  retire_t retire_out;
  logic retire_qk;
  logic retire_pv;

  // CREDITS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      score_count_q <= SCORE_COUNT_W'(RFU_SCORE_BUFS);
    end else if (rfu_sas_score_credit || dispatch_flow_score_take) begin
      score_count_q <= score_count_q + SCORE_COUNT_W'(rfu_sas_score_credit) -
          SCORE_COUNT_W'(dispatch_flow_score_take);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_count_q <= POST_COUNT_W'(POST_RG_BUFS);
    end else if (post_sas_credit || core_sas_post_refund || dispatch_flow_post_take) begin
      post_count_q <= post_count_q + POST_COUNT_W'(post_sas_credit) +
          POST_COUNT_W'(core_sas_post_refund) - POST_COUNT_W'(dispatch_flow_post_take);
    end
  end

  // PIPELINE OCCUPANCY
  // Buffers of a dropped tile are freed only when no operation is between dispatch and its FMCU
  // result and every issued QK row group has written its P rows, so nothing still reads or
  // writes them.
  assign op_end_s0 = sas_fmcu_beat_valid && sas_fmcu_beat.side.last_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_end_q <= '0;
    end else begin
      op_end_q <= {op_end_q[FMCU_LATENCY-2:0], op_end_s0};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ops_count_q <= '0;
    end else if (dispatch_flow_op_fire || op_end_q[FMCU_LATENCY-1]) begin
      ops_count_q <= ops_count_q + OPS_COUNT_W'(dispatch_flow_op_fire) -
          OPS_COUNT_W'(op_end_q[FMCU_LATENCY-1]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_pending_q <= '0;
    end else if (dispatch_flow_qk_fire || (pquant_sas_row_valid && pquant_sas_row.last)) begin
      p_pending_q <= p_pending_q + OPS_COUNT_W'(dispatch_flow_qk_fire) -
          OPS_COUNT_W'(pquant_sas_row_valid && pquant_sas_row.last);
    end
  end

  assign flow_dispatch_quiet = (ops_count_q == '0) && (p_pending_q == '0);

  // TILE TAGS IN THE PIPELINE
  // Each tile tag counts its operations from dispatch until the last effect: the P rows of a QK
  // row group, the last update beat of a PV row group. The tile's job tag is recorded at its first
  // QK row group; it is not rewritten while the count is nonzero, because a tile tag comes back
  // only four tiles later, after the P buffer of the tile two later was freed.
  job_tag_t [NUM_TILE_TAGS-1:0] tile_job_q;
  logic [NUM_TILE_TAGS-1:0][OPS_COUNT_W-1:0] tile_ops_q;
  logic update_last;
  tile_tag_t update_tag;

  assign update_last = (rfu_sas_o_valid && rfu_sas_o.last_beat) ||
      (rfu_post_o_valid && rfu_post_o.last_beat);
  assign update_tag = rfu_post_o_valid ? rfu_post_o.tag : rfu_sas_o.tag;

  for (genvar tile = 0; tile < NUM_TILE_TAGS; tile++) begin : g_tile
    logic op_in;
    logic p_out;
    logic update_out;

    assign op_in = dispatch_flow_op_fire && (dispatch_flow_op_tag == tile_tag_t'(tile));
    assign p_out = pquant_sas_row_valid && pquant_sas_row.last &&
        (pquant_sas_row.tag == tile_tag_t'(tile));
    assign update_out = update_last && (update_tag == tile_tag_t'(tile));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tile_job_q[tile] <= '0;
      end else if (dispatch_flow_p_claim_valid && (dispatch_flow_p_claim_tag == tile_tag_t'(tile))) begin
        tile_job_q[tile] <= dispatch_flow_p_claim_job;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tile_ops_q[tile] <= '0;
      end else if (op_in || p_out || update_out) begin
        tile_ops_q[tile] <= tile_ops_q[tile] + OPS_COUNT_W'(op_in) - OPS_COUNT_W'(p_out) -
            OPS_COUNT_W'(update_out);
      end
    end

    assign flow_sas_tile_drop[tile] = cmd_unit_drain[tile_job_q[tile]];
  end

  always_comb begin
    flow_sas_holds = '0;
    for (int tile = 0; tile < NUM_TILE_TAGS; tile++) begin
      if (tile_ops_q[tile] != '0) begin
        flow_sas_holds[tile_job_q[tile]] = 1'b1;
      end
    end
  end

  assign flow_dispatch_score_avail = score_count_q != '0;
  assign flow_dispatch_post_avail = post_count_q != '0;
  assign flow_score_full = score_count_q == SCORE_COUNT_W'(RFU_SCORE_BUFS);
  assign flow_post_full = post_count_q == POST_COUNT_W'(POST_RG_BUFS);

  // RETIREMENT
  // A pass retires when the FMCU result of its last beat comes out; only then may its buffers be reused.
  assign retire_s0.valid = sas_fmcu_beat_valid && sas_fmcu_beat.side.last_beat && issue_flow_tile_end;
  assign retire_s0.op = sas_fmcu_beat.side.op;
  assign retire_s0.tag = sas_fmcu_beat.side.tag;
  assign retire_s0.block_end = issue_flow_block_end;
  assign retire_s0.bank = sas_fmcu_beat.side.bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_q <= '0;
    end else begin
      retire_q <= {retire_q[FMCU_LATENCY-2:0], retire_s0};
    end
  end

  assign retire_out = retire_q[FMCU_LATENCY-1];
  assign retire_qk  = retire_out.valid && (retire_out.op == OP_QK);
  assign retire_pv  = retire_out.valid && (retire_out.op == OP_PV);

  // BUFFER OWNERSHIP
  for (genvar index = 0; index < 2; index++) begin : g_buffer
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flow_q_state[index] <= BUF_FREE;
      end else if (intake_flow_q_claim_valid && (intake_flow_bank == 1'(index))) begin
        flow_q_state[index] <= BUF_FILL;
      end else if (intake_flow_q_loaded_valid && (intake_flow_bank == 1'(index))) begin
        flow_q_state[index] <= BUF_READY;
      end else if (retire_qk && retire_out.block_end && (retire_out.bank == 1'(index))) begin
        flow_q_state[index] <= BUF_FREE;
      end else if (dispatch_flow_free_q_valid && (dispatch_flow_free_q_bank == 1'(index))) begin
        flow_q_state[index] <= BUF_FREE;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flow_k_state[index] <= BUF_FREE;
        flow_k_tag[index]   <= '0;
      end else if (intake_flow_k_claim_valid && (intake_flow_tile_tag[0] == 1'(index))) begin
        flow_k_state[index] <= BUF_FILL;
        flow_k_tag[index]   <= intake_flow_tile_tag;
      end else if (intake_flow_kv_loaded_valid && (intake_flow_tile_tag[0] == 1'(index))) begin
        flow_k_state[index] <= BUF_READY;
      end else if (retire_qk && (retire_out.tag[0] == 1'(index))) begin
        flow_k_state[index] <= BUF_FREE;
      end else if (dispatch_flow_free_k_valid && (dispatch_flow_free_parity == 1'(index))) begin
        flow_k_state[index] <= BUF_FREE;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flow_v_state[index] <= BUF_FREE;
        flow_v_tag[index]   <= '0;
      end else if (intake_flow_v_claim_valid && (intake_flow_tile_tag[0] == 1'(index))) begin
        flow_v_state[index] <= BUF_FILL;
        flow_v_tag[index]   <= intake_flow_tile_tag;
      end else if (intake_flow_kv_loaded_valid && (intake_flow_tile_tag[0] == 1'(index))) begin
        flow_v_state[index] <= BUF_READY;
      end else if (retire_pv && (retire_out.tag[0] == 1'(index))) begin
        flow_v_state[index] <= BUF_FREE;
      end else if (dispatch_flow_free_v_valid && (dispatch_flow_free_parity == 1'(index))) begin
        flow_v_state[index] <= BUF_FREE;
      end
    end

    // P is owned from the first QK row group of its tile to the retirement of the last PV row group.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flow_p_owned[index] <= 1'b0;
        flow_p_tag[index]   <= '0;
      end else if (dispatch_flow_p_claim_valid && (dispatch_flow_p_claim_tag[0] == 1'(index))) begin
        flow_p_owned[index] <= 1'b1;
        flow_p_tag[index]   <= dispatch_flow_p_claim_tag;
      end else if (retire_pv && (retire_out.tag[0] == 1'(index))) begin
        flow_p_owned[index] <= 1'b0;
      end else if (dispatch_flow_free_p_valid && (dispatch_flow_free_parity == 1'(index))) begin
        flow_p_owned[index] <= 1'b0;
      end
    end

    // Rows of a tile arrive in row-group order, so the next row group to finish is enough. A tile
    // that serves only query half 1 starts at row group 8.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flow_dispatch_p_row_groups[index] <= '0;
      end else if (dispatch_flow_p_claim_valid && (dispatch_flow_p_claim_tag[0] == 1'(index))) begin
        flow_dispatch_p_row_groups[index] <= RG_COUNT_W'(dispatch_flow_p_claim_row_group);
      end else if (pquant_sas_row_valid && pquant_sas_row.last &&
                   (pquant_sas_row.tag[0] == 1'(index))) begin
        flow_dispatch_p_row_groups[index] <= flow_dispatch_p_row_groups[index] + RG_COUNT_W'(1);
      end
    end

    assign flow_intake_q_free[index]   = flow_q_state[index] == BUF_FREE;
    assign flow_intake_k_free[index]   = flow_k_state[index] == BUF_FREE;
    assign flow_intake_v_free[index]   = flow_v_state[index] == BUF_FREE;
    assign flow_dispatch_p_free[index] = !flow_p_owned[index];
  end

  // Only the routing fields of the beat and the P row are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  assign unused_fields = ^{sas_fmcu_beat.swap, sas_fmcu_beat.head_dim_128, sas_fmcu_beat.data,
      sas_fmcu_beat.scales, sas_fmcu_beat.mids, sas_fmcu_beat.side.index, sas_fmcu_beat.side.first_tile,
      sas_fmcu_beat.side.last_tile, sas_fmcu_beat.side.row_group,
      sas_fmcu_beat.side.half_valid, sas_fmcu_beat.side.key_valid, sas_fmcu_beat.side.group,
      sas_fmcu_beat.side.exp_alpha, pquant_sas_row.row_group, pquant_sas_row.row,
      pquant_sas_row.half, pquant_sas_row.data, pquant_sas_row.scales, pquant_sas_row.sums,
      rfu_sas_o.row_group, rfu_sas_o.lane, rfu_sas_o.last_tile, rfu_sas_o.bank, rfu_sas_o.o,
      rfu_post_o.row_group, rfu_post_o.lane, rfu_post_o.last_tile, rfu_post_o.bank,
      rfu_post_o.o};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
