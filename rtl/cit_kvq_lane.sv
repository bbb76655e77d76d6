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

  // ELEMENT LESS MIDDLE
  // Q and K words pass the subtractors as a delay of the same length.
  logic [SUB_STAGES-1:0] sub_valid_q;
  sub_side_t [SUB_STAGES-1:0] sub_side_q;
  logic sub_enable;
  fp32_t [LANE_COUNT-1:0] sub_difference;
  sub_side_t sub_in;
  sub_side_t sub_out;
  fp32_t [LANE_COUNT-1:0] centered;

  assign sub_enable = in_valid || (sub_valid_q != '0);
  assign sub_in = '{
          side: '{meta: in_meta, qmax: in_qmax, keep: in_keep},
          center: in_center,
          inverse: in_inverse,
          data: in_data
      };

  for (genvar lane = 0; lane < LANE_COUNT; lane++) begin : g_sub
    cit_fp32_add u_sub (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (sub_enable),
        .a    (bf16_to_fp32(in_data[lane])),
        .b    ({~in_middle[lane][15], in_middle[lane][14:0], 16'h0000}),
        .y    (sub_difference[lane])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sub_valid_q <= '0;
    end else if (sub_enable) begin
      sub_valid_q <= {sub_valid_q[SUB_STAGES-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (sub_enable) begin
      sub_side_q <= {sub_side_q[SUB_STAGES-2:0], sub_in};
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

  // ROUND TO INTEGER
  // The sign is applied after the clamp.
  localparam int unsigned MAG_W = QUANT_MAG_W;

  logic round_valid_q;
  lane_side_t round_side_q;
  logic [LANE_COUNT-1:0][MAG_W-1:0] round_magnitude_q;
  logic [LANE_COUNT-1:0] round_sign_q;
  logic mul_out_valid;

  assign mul_out_valid = mul_valid_q[MUL_STAGES-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_valid_q <= 1'b0;
    end else begin
      round_valid_q <= mul_out_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (mul_out_valid) begin
      round_side_q <= mul_side_q[MUL_STAGES-1];
      for (int lane = 0; lane < LANE_COUNT; lane++) begin
        round_magnitude_q[lane] <= quant_round_magnitude(mul_product[lane]);
        round_sign_q[lane] <= mul_product[lane][31];
      end
    end
  end

  // CLAMP, SIGN AND KEY MASK
  // A masked row reads as +0, which would code the negated middle, so its codes are forced
  // to 0 here.
  logic clamp_valid_q;
  logic [META_W-1:0] clamp_meta_q;
  logic [LANE_COUNT-1:0][7:0] clamp_code_q;
  logic [LANE_COUNT-1:0][7:0] clamp_magnitude;

  always_comb begin
    for (int lane = 0; lane < LANE_COUNT; lane++) begin
      clamp_magnitude[lane] = (round_magnitude_q[lane] > MAG_W'(round_side_q.qmax)) ?
          round_side_q.qmax : round_magnitude_q[lane][7:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clamp_valid_q <= 1'b0;
    end else begin
      clamp_valid_q <= round_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (round_valid_q) begin
      clamp_meta_q <= round_side_q.meta;
      for (int lane = 0; lane < LANE_COUNT; lane++) begin
        if (!round_side_q.keep) begin
          clamp_code_q[lane] <= '0;
        end else if (round_sign_q[lane]) begin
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
