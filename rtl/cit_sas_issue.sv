// Operation issue: shadow loads of the stationary rows and the streamed beats to the FMCU.
module cit_sas_issue
  import cit_pkg::*;
  import cit_sas_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic    dispatch_issue_op_valid,
    input  sas_op_t dispatch_issue_op,
    output logic    issue_dispatch_op_ready,

    // stationary rows
    output logic                           issue_qbuf_rd_valid,
    output logic                           issue_qbuf_rd_bank,
    output logic [ROW_W-1:0]               issue_qbuf_rd_row,
    input  logic [    511:0]               qbuf_issue_row,
    input  logic [      3:0][        15:0] qbuf_issue_scales,
    output logic                           issue_pbuf_rd_valid,
    output logic                           issue_pbuf_rd_parity,
    output logic [ RG_W-1:0]               issue_pbuf_rd_row_group,
    output logic [DPU_W-1:0]               issue_pbuf_rd_row,
    input  logic [      1:0][P_WORD_W-1:0] pbuf_issue_words,

    // streamed operands
    output logic                   issue_kbuf_rd_valid,
    output logic                   issue_kbuf_rd_parity,
    output logic [KEY_W-1:0]       issue_kbuf_rd_key,
    input  logic [   1023:0]       kbuf_issue_row,
    input  logic [      3:0][15:0] kbuf_issue_scales,
    output logic                   issue_vbuf_rd_valid,
    output logic                   issue_vbuf_rd_parity,
    output logic [KEY_W-1:0]       issue_vbuf_rd_lane,
    input  logic [    511:0]       vbuf_issue_lanes,
    input  logic [      3:0][15:0] vbuf_issue_scales,
    input  logic [      3:0][15:0] vbuf_issue_mids,

    output logic       sas_fmcu_load_valid,
    output fmcu_load_t sas_fmcu_load,
    output logic       sas_fmcu_beat_valid,
    output fmcu_beat_t sas_fmcu_beat,
    output logic       core_cmd_mac_active,
    output logic       issue_flow_tile_end,   // with the beat
    output logic       issue_flow_block_end,

    // read-side view for the bound checker
    output logic    issue_load_valid_s0,
    output sas_op_t issue_load_op_s0,
    output logic    issue_beat_valid_s0,
    output sas_op_t issue_beat_op_s0,
    output logic    issue_beat_parity_s1
);

  // LOADER
  logic load_busy_q;
  sas_op_t load_op_q;
  logic [DPU_W-1:0] load_row_q;
  logic load_last_s0;
  logic next_valid_q;
  sas_op_t next_op_q;
  logic op_fire;

  assign issue_dispatch_op_ready = !load_busy_q && !next_valid_q;
  assign op_fire = dispatch_issue_op_valid && issue_dispatch_op_ready;
  assign load_last_s0 = load_busy_q && (load_row_q == LAST_DPU);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_busy_q <= 1'b0;
      load_row_q  <= '0;
    end else if (op_fire || load_busy_q) begin
      load_busy_q <= op_fire || !load_last_s0;
      load_row_q  <= op_fire ? '0 : load_row_q + DPU_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_op_q <= '0;
    end else if (op_fire) begin
      load_op_q <= dispatch_issue_op;
    end
  end

  assign issue_load_valid_s0 = load_busy_q;
  assign issue_load_op_s0 = load_op_q;

  assign issue_qbuf_rd_valid = load_busy_q && (load_op_q.op == OP_QK);
  assign issue_qbuf_rd_bank = load_op_q.bank;
  assign issue_qbuf_rd_row = {load_op_q.row_group, load_row_q};
  assign issue_pbuf_rd_valid = load_busy_q && (load_op_q.op == OP_PV);
  assign issue_pbuf_rd_parity = load_op_q.tag[0];
  assign issue_pbuf_rd_row_group = load_op_q.row_group;
  assign issue_pbuf_rd_row = load_row_q;

  // STREAMER
  // The next operation waits in the shadow rows until the current one sends its last beat.
  logic stream_active_q;
  sas_op_t stream_op_q;
  logic [KEY_W-1:0] beat_q;
  logic stream_last_s0;
  logic take_next;

  assign stream_last_s0 = !stream_active_q || (beat_q == LAST_BEAT);
  assign take_next = stream_last_s0 && next_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
    end else if (load_last_s0 || take_next) begin
      next_valid_q <= load_last_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_op_q <= '0;
    end else if (load_last_s0) begin
      next_op_q <= load_op_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_active_q <= 1'b0;
      beat_q          <= '0;
    end else if (stream_active_q || take_next) begin
      stream_active_q <= !stream_last_s0 || take_next;
      beat_q          <= stream_last_s0 ? '0 : beat_q + KEY_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_op_q <= '0;
    end else if (take_next) begin
      stream_op_q <= next_op_q;
    end
  end

  assign issue_beat_valid_s0 = stream_active_q;
  assign issue_beat_op_s0 = stream_op_q;

  assign issue_kbuf_rd_valid = stream_active_q && (stream_op_q.op == OP_QK);
  assign issue_kbuf_rd_parity = stream_op_q.tag[0];
  assign issue_kbuf_rd_key = beat_q;
  assign issue_vbuf_rd_valid = stream_active_q && (stream_op_q.op == OP_PV);
  assign issue_vbuf_rd_parity = stream_op_q.tag[0];
  assign issue_vbuf_rd_lane = beat_q;

  // READ STAGE
  // The side band counts softmax halves, so a d = 128 row has only half 0 whatever the lane mask.
  logic load_valid_s1;
  mac_op_e load_kind_s1;
  logic [DPU_W-1:0] load_row_s1;
  logic load_head_dim_128_s1;
  logic load_upper_valid_s1;
  logic beat_valid_s1;
  mac_side_t beat_side_s1;
  logic beat_swap_s1;
  logic beat_head_dim_128_s1;
  logic beat_tile_end_s1;
  logic beat_block_end_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid_s1 <= 1'b0;
      beat_valid_s1 <= 1'b0;
    end else begin
      load_valid_s1 <= load_busy_q;
      beat_valid_s1 <= stream_active_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_kind_s1         <= OP_QK;
      load_row_s1          <= '0;
      load_head_dim_128_s1 <= 1'b0;
      load_upper_valid_s1  <= 1'b0;
    end else if (load_busy_q) begin
      load_kind_s1         <= load_op_q.op;
      load_row_s1          <= load_row_q;
      load_head_dim_128_s1 <= load_op_q.head_dim_128;
      load_upper_valid_s1  <= load_op_q.half_valid[1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_side_s1         <= '0;
      beat_swap_s1         <= 1'b0;
      beat_head_dim_128_s1 <= 1'b0;
      beat_tile_end_s1     <= 1'b0;
      beat_block_end_s1    <= 1'b0;
      issue_beat_parity_s1 <= 1'b0;
    end else if (stream_active_q) begin
      beat_side_s1.op <= stream_op_q.op;
      beat_side_s1.tag <= stream_op_q.tag;
      beat_side_s1.row_group <= stream_op_q.row_group;
      beat_side_s1.index <= beat_q;
      beat_side_s1.last_beat <= beat_q == LAST_BEAT;
      beat_side_s1.first_tile <= stream_op_q.first_tile;
      beat_side_s1.last_tile <= stream_op_q.last_tile;
      beat_side_s1.bank <= stream_op_q.bank;
      beat_side_s1.half_valid <= stream_op_q.head_dim_128 ? 2'b01 : stream_op_q.half_valid;
      beat_side_s1.key_valid <= (stream_op_q.op == OP_PV) || stream_op_q.key_valid[beat_q];
      beat_side_s1.group <= stream_op_q.group;
      beat_side_s1.exp_alpha <= stream_op_q.exp_alpha;
      beat_swap_s1 <= beat_q == '0;
      beat_head_dim_128_s1 <= stream_op_q.head_dim_128;
      beat_tile_end_s1 <= stream_op_q.tile_end;
      beat_block_end_s1 <= stream_op_q.block_end;
      issue_beat_parity_s1 <= stream_op_q.op == OP_QK ? issue_kbuf_rd_parity : issue_vbuf_rd_parity;
    end
  end

  // LOAD FORMAT
  // At d = 128 both DPU halves take the half-0 row; an inactive upper head gets zero P.
  logic [PBUF_ROW_BITS-1:0] p_low_row_s1;
  logic [PBUF_ROW_BITS-1:0] p_high_row_s1;
  logic [P_SCALE_W-1:0] p_low_scales_s1;
  logic [P_SCALE_W-1:0] p_high_scales_s1;
  logic [P_SUM_W-1:0] p_low_sums_s1;
  logic [P_SUM_W-1:0] p_high_sums_s1;
  fmcu_load_t load_s1;

  always_comb begin
    p_low_row_s1 = pbuf_issue_words[0][PBUF_ROW_BITS-1:0];
    p_low_scales_s1 = pbuf_issue_words[0][PBUF_ROW_BITS+:P_SCALE_W];
    p_low_sums_s1 = pbuf_issue_words[0][PBUF_ROW_BITS+P_SCALE_W+:P_SUM_W];
    if (load_head_dim_128_s1) begin
      p_high_row_s1 = p_low_row_s1;
      p_high_scales_s1 = p_low_scales_s1;
      p_high_sums_s1 = p_low_sums_s1;
    end else if (load_upper_valid_s1) begin
      p_high_row_s1 = pbuf_issue_words[1][PBUF_ROW_BITS-1:0];
      p_high_scales_s1 = pbuf_issue_words[1][PBUF_ROW_BITS+:P_SCALE_W];
      p_high_sums_s1 = pbuf_issue_words[1][PBUF_ROW_BITS+P_SCALE_W+:P_SUM_W];
    end else begin
      p_high_row_s1 = '0;
      p_high_scales_s1 = '0;
      p_high_sums_s1 = '0;
    end
  end

  always_comb begin
    load_s1.op  = load_kind_s1;
    load_s1.dpu = load_row_s1;
    if (load_kind_s1 == OP_QK) begin
      load_s1.data   = {512'd0, qbuf_issue_row};
      load_s1.scales = qbuf_issue_scales;
      load_s1.sums   = '0;
    end else begin
      load_s1.data   = {p_high_row_s1, p_low_row_s1};
      load_s1.scales = {p_high_scales_s1, p_low_scales_s1};
      load_s1.sums   = {p_high_sums_s1, p_low_sums_s1};
    end
  end

  // BEAT FORMAT
  fmcu_beat_t beat_s1;

  always_comb begin
    beat_s1.swap = beat_swap_s1;
    beat_s1.head_dim_128 = beat_head_dim_128_s1;
    beat_s1.side = beat_side_s1;
    if (beat_side_s1.op == OP_QK) begin
      beat_s1.data   = kbuf_issue_row;
      beat_s1.scales = kbuf_issue_scales;
      beat_s1.mids   = '0;
    end else begin
      beat_s1.data   = {512'd0, vbuf_issue_lanes};
      beat_s1.scales = vbuf_issue_scales;
      beat_s1.mids   = vbuf_issue_mids;
    end
  end

  // OUTPUT FLOPS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sas_fmcu_load_valid <= 1'b0;
      sas_fmcu_beat_valid <= 1'b0;
    end else begin
      sas_fmcu_load_valid <= load_valid_s1;
      sas_fmcu_beat_valid <= beat_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (load_valid_s1) begin
      sas_fmcu_load <= load_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_s1) begin
      sas_fmcu_beat <= beat_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_flow_tile_end  <= 1'b0;
      issue_flow_block_end <= 1'b0;
    end else if (beat_valid_s1) begin
      issue_flow_tile_end  <= beat_tile_end_s1;
      issue_flow_block_end <= beat_block_end_s1;
    end
  end

  assign core_cmd_mac_active = sas_fmcu_beat_valid;

endmodule
