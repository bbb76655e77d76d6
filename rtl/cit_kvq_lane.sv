// Quantizer lanes: elements less their V middle, times their inverse scale, rounded and clamped.
module cit_kvq_lane
  import cit_pkg::*;
  import cit_fp_pkg::*;
#(
    parameter int unsigned LANE_COUNT = 16,
    parameter int unsigned META_W = 8
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         in_valid,
    input  logic  [LANE_COUNT-1:0][15:0] in_data,     // BF16 elements
    input  logic                         in_center,   // subtract the middles (V)
    input  bf16_t [LANE_COUNT-1:0]       in_middle,
    input  fp32_t [LANE_COUNT-1:0]       in_inverse,
    input  logic  [           7:0]       in_qmax,     // 7 or 127
    input  logic                         in_keep,     // clear for an invalid key row
    input  logic  [    META_W-1:0]       in_meta,
    output logic                         out_valid,
    output logic  [LANE_COUNT-1:0][ 7:0] out_code,    // signed
    output logic  [    META_W-1:0]       out_meta
);

  localparam int unsigned SUB_STAGES = FP_ADD_LATENCY;
  localparam int unsigned MUL_STAGES = FP_MUL_LATENCY;

  typedef struct packed {
    logic [META_W-1:0] meta;
    logic [7:0]        qmax;
    logic              keep;
  } lane_side_t;

  typedef struct packed {
    lane_side_t                  side;
    logic                        center;
    fp32_t [LANE_COUNT-1:0]      inverse;
    logic [LANE_COUNT-1:0][15:0] data;
  } sub_side_t;

  // OPERAND REGISTER
  // The middles come from their RAM in the input cycle, so the subtractors start one cycle
  // later, and the round and clamp share a stage to keep the lane latency.
  logic operand_valid_q;
  sub_side_t operand_side_q;
  bf16_t [LANE_COUNT-1:0] operand_middle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operand_valid_q <= 1'b0;
    end else begin
      operand_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      operand_side_q <= '{
          side: '{meta: in_meta, qmax: in_qmax, keep: in_keep},
          center: in_center,
          inverse: in_inverse,
          data: in_data
      };
      operand_middle_q <= in_middle;
    end
  end

  // ELEMENT LESS MIDDLE
  // Q and K words pass the subtractors as a delay of the same length.
  logic [SUB_STAGES-1:0] sub_valid_q;
  sub_side_t [SUB_STAGES-1:0] sub_side_q;
  logic sub_enable;
  fp32_t [LANE_COUNT-1:0] sub_difference;
  sub_side_t sub_out;
  fp32_t [LANE_COUNT-1:0] centered;

  assign sub_enable = operand_valid_q || (sub_valid_q != '0);

  for (genvar lane = 0; lane < LANE_COUNT; lane++) begin : g_sub
    cit_fp32_add u_sub (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (sub_enable),
        .a    (bf16_to_fp32(operand_side_q.data[lane])),
        .b    ({~operand_middle_q[lane][15], operand_middle_q[lane][14:0], 16'h0000}),
        .y    (sub_difference[lane])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sub_valid_q <= '0;
    end else if (sub_enable) begin
      sub_valid_q <= {sub_valid_q[SUB_STAGES-2:0], operand_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    if (sub_enable) begin
      sub_side_q <= {sub_side_q[SUB_STAGES-2:0], operand_side_q};
    end
  end

  assign sub_out = sub_side_q[SUB_STAGES-1];

  always_comb begin
    for (int lane = 0; lane < LANE_COUNT; lane++) begin
      centered[lane] = sub_out.center ? sub_difference[lane] : bf16_to_fp32(sub_out.data[lane]);
    end
  end

  // ELEMENT TIMES INVERSE
  logic [MUL_STAGES-1:0] mul_valid_q;
  lane_side_t [MUL_STAGES-1:0] mul_side_q;
  logic mul_enable;
  fp32_t [LANE_COUNT-1:0] mul_product;
  logic sub_out_valid;

  assign sub_out_valid = sub_valid_q[SUB_STAGES-1];
  assign mul_enable = sub_out_valid || (mul_valid_q != '0);

  for (genvar lane = 0; lane < LANE_COUNT; lane++) begin : g_lane
    cit_fp32_mul u_mul (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (mul_enable),
        .a    (centered[lane]),
        .b    (sub_out.inverse[lane]),
        .y    (mul_product[lane])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid_q <= '0;
    end else if (mul_enable) begin
      mul_valid_q <= {mul_valid_q[MUL_STAGES-2:0], sub_out_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (mul_enable) begin
      mul_side_q <= {mul_side_q[MUL_STAGES-2:0], sub_out.side};
    end
  end

  // ROUND, CLAMP, SIGN AND KEY MASK
  // The sign is applied after the clamp. A masked row reads as +0, which would code the negated
  // middle, so its codes are forced to 0 here.
  localparam int unsigned MAG_W = QUANT_MAG_W;

  logic clamp_valid_q;
  logic [META_W-1:0] clamp_meta_q;
  logic [LANE_COUNT-1:0][7:0] clamp_code_q;
  logic mul_out_valid;
  lane_side_t mul_out_side;
  logic [LANE_COUNT-1:0][MAG_W-1:0] round_magnitude;
  logic [LANE_COUNT-1:0][7:0] clamp_magnitude;

  assign mul_out_valid = mul_valid_q[MUL_STAGES-1];
  assign mul_out_side  = mul_side_q[MUL_STAGES-1];

  always_comb begin
    for (int lane = 0; lane < LANE_COUNT; lane++) begin
      round_magnitude[lane] = quant_round_magnitude(mul_product[lane]);
      clamp_magnitude[lane] = (round_magnitude[lane] > MAG_W'(mul_out_side.qmax)) ?
          mul_out_side.qmax : round_magnitude[lane][7:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clamp_valid_q <= 1'b0;
    end else begin
      clamp_valid_q <= mul_out_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (mul_out_valid) begin
      clamp_meta_q <= mul_out_side.meta;
      for (int lane = 0; lane < LANE_COUNT; lane++) begin
        if (!mul_out_side.keep) begin
          clamp_code_q[lane] <= '0;
        end else if (mul_product[lane][31]) begin
          clamp_code_q[lane] <= -clamp_magnitude[lane];
        end else begin
          clamp_code_q[lane] <= clamp_magnitude[lane];
        end
      end
    end
  end

  assign out_valid = clamp_valid_q;
  assign out_code  = clamp_code_q;
  assign out_meta  = clamp_meta_q;

endmodule
