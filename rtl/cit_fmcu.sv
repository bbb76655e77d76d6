// Eight dot-product units with shadow rows, fed by one streamed operand per cycle.
module cit_fmcu
  import cit_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         sas_fmcu_load_valid,
    // The op of the swapping beat decides how a stationary row is used, so the load's op field
    // is spare.
    /* verilator lint_off UNUSEDSIGNAL */
    input  fmcu_load_t   sas_fmcu_load,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         sas_fmcu_beat_valid,
    input  fmcu_beat_t   sas_fmcu_beat,
    output logic         fmcu_rfu_result_valid,
    output fmcu_result_t fmcu_rfu_result
);

  localparam logic [1:0] WIDTH_32 = 2'd0;
  localparam logic [1:0] WIDTH_64 = 2'd1;
  localparam logic [1:0] WIDTH_128 = 2'd2;

  localparam int unsigned MID_STAGE = 5;  // where the DPUs take the V middles

  typedef struct packed {
    logic [1023:0]                data;
    logic [3:0][15:0]             scales;
    logic [3:0][P_CODE_SUM_W-1:0] sums;
  } stationary_t;

  // SHADOW AND ACTIVE ROWS
  // A load in the same cycle as a swap fills the shadow after its old contents move into use.
  logic swap_now;

  assign swap_now = sas_fmcu_beat_valid && sas_fmcu_beat.swap;

  // BEAT REGISTER
  logic             beat_valid_s1;
  logic             op_pv_s0;
  logic             op_pv_s1;
  logic             head_dim_128_s1;
  logic [1:0]       width_s1;
  logic [1:0]       width_s0;
  logic [3:0][15:0] beat_scales_s1;

  assign op_pv_s0 = sas_fmcu_beat.side.op == OP_PV;

  // OPERAND SELECT
  // Operands are selected ahead of the flops of each DPU to keep the op fan-out out of the
  // multiplier stage. The stationary operand is captured on the swap and the streamed one on
  // every beat, so the op may change only with a swap.
  logic [LANES-1:0][3:0] beat_narrow_s0;
  logic [LANES-1:0][8:0] beat_wide_s0;  // K with its sign in bit 8
  logic                  narrow_enable_s0;
  logic                  wide_enable_s0;

  assign beat_narrow_s0 = sas_fmcu_beat.data[4*LANES-1:0];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      beat_wide_s0[lane] = {sas_fmcu_beat.data[8*lane+7], sas_fmcu_beat.data[8*lane+:8]};
    end
  end

  assign narrow_enable_s0 = sas_fmcu_beat_valid && (op_pv_s0 || sas_fmcu_beat.swap);
  assign wide_enable_s0   = sas_fmcu_beat_valid && (!op_pv_s0 || sas_fmcu_beat.swap);

  // QK at d = 128 groups by g; every other case caps the group at 64.
  always_comb begin
    unique case (sas_fmcu_beat.side.group)
      GROUP_32: width_s0 = WIDTH_32;
      GROUP_64: width_s0 = WIDTH_64;
      default: begin
        if ((sas_fmcu_beat.side.op == OP_QK) && sas_fmcu_beat.head_dim_128) begin
          width_s0 = WIDTH_128;
        end else begin
          width_s0 = WIDTH_64;
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s1 <= 1'b0;
    end else begin
      beat_valid_s1 <= sas_fmcu_beat_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sas_fmcu_beat_valid) begin
      op_pv_s1        <= op_pv_s0;
      head_dim_128_s1 <= sas_fmcu_beat.head_dim_128;
      width_s1        <= width_s0;
      beat_scales_s1  <= sas_fmcu_beat.scales;
    end
  end

  // SIDE PIPELINE
  logic      valid_q[1:FMCU_LATENCY];
  mac_side_t side_q [1:FMCU_LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= FMCU_LATENCY; stage++) begin
        valid_q[stage] <= 1'b0;
      end
    end else begin
      valid_q[1] <= sas_fmcu_beat_valid;
      for (int stage = 2; stage <= FMCU_LATENCY; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sas_fmcu_beat_valid) begin
      side_q[1] <= sas_fmcu_beat.side;
    end
    for (int stage = 2; stage <= FMCU_LATENCY; stage++) begin
      if (valid_q[stage-1]) begin
        side_q[stage] <= side_q[stage-1];
      end
    end
  end

  // V MIDDLES
  // One copy serves all eight DPUs. Only PV uses them, so a QK beat leaves them as they are.
  logic [3:0][15:0] mids_q[1:MID_STAGE];

  always_ff @(posedge clk) begin
    if (sas_fmcu_beat_valid && op_pv_s0) begin
      mids_q[1] <= sas_fmcu_beat.mids;
    end
    for (int stage = 2; stage <= MID_STAGE; stage++) begin
      if (valid_q[stage-1] && side_q[stage-1].op == OP_PV) begin
        mids_q[stage] <= mids_q[stage-1];
      end
    end
  end

  // DOT-PRODUCT UNITS
  // Each unit keeps its rows in its own scope, so they stay flops and are never a memory.
  logic [NUM_DPUS-1:0][1:0][31:0] value_s14;

  for (genvar dpu = 0; dpu < NUM_DPUS; dpu++) begin : g_dpu
    stationary_t                               shadow_q;
    logic        [      3:0][            15:0] active_scales_q;
    logic        [      3:0][P_CODE_SUM_W-1:0] active_sums_q;
    logic        [LANES-1:0][             8:0] shadow_wide;  // P, unsigned
    logic        [LANES-1:0][             3:0] narrow_s1;
    logic        [LANES-1:0][             8:0] wide_s1;

    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        shadow_wide[lane] = {1'b0, shadow_q.data[8*lane+:8]};
      end
    end

    always_ff @(posedge clk) begin
      if (sas_fmcu_load_valid && (sas_fmcu_load.dpu == 3'(dpu))) begin
        shadow_q <= '{
            data: sas_fmcu_load.data,
            scales: sas_fmcu_load.scales,
            sums: sas_fmcu_load.sums
        };
      end
      if (swap_now) begin
        active_scales_q <= shadow_q.scales;
        active_sums_q   <= shadow_q.sums;
      end
      if (narrow_enable_s0) begin
        narrow_s1 <= op_pv_s0 ? beat_narrow_s0 : shadow_q.data[4*LANES-1:0];
      end
      if (wide_enable_s0) begin
        wide_s1 <= op_pv_s0 ? shadow_wide : beat_wide_s0;
      end
    end

    cit_fmcu_dpu u_dpu (
        .clk(clk),
        .rst_n(rst_n),
        .beat_valid_s1(beat_valid_s1),
        .op_pv_s1(op_pv_s1),
        .head_dim_128_s1(head_dim_128_s1),
        .width_s1(width_s1),
        .narrow_s1(narrow_s1),
        .wide_s1(wide_s1),
        .row_scales_s1(active_scales_q),
        .beat_scales_s1(beat_scales_s1),
        .row_sums_s1(active_sums_q),
        .beat_mids_s5(mids_q[MID_STAGE]),
        .value_s14(value_s14[dpu])
    );
  end

  // RESULT
  assign fmcu_rfu_result_valid = valid_q[FMCU_LATENCY];
  assign fmcu_rfu_result.side  = side_q[FMCU_LATENCY];
  assign fmcu_rfu_result.value = value_s14;

endmodule
