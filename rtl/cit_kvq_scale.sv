// Group scale and its reciprocal from a max-abs value.
module cit_kvq_scale
  import cit_pkg::*;
  import cit_fp_pkg::*;
#(
    parameter int unsigned META_W = 8
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    input  fp32_t              in_amax,       // not negative
    input  fp32_t              in_cinv,
    input  logic  [META_W-1:0] in_meta,
    output logic               out_valid,
    output bf16_t              out_scale,
    output fp32_t              out_inverse,   // 0 for a zero scale
    output logic  [META_W-1:0] out_meta
);

  localparam int unsigned MUL_STAGES = FP_MUL_LATENCY;
  localparam int unsigned RECIP_STAGES = RECIP_LATENCY;

  typedef struct packed {
    logic [META_W-1:0] meta;
    bf16_t             scale;
  } recip_side_t;

  // MAX-ABS TIMES CINV
  logic [MUL_STAGES-1:0] mul_valid_q;
  logic [MUL_STAGES-1:0][META_W-1:0] mul_meta_q;
  logic mul_enable;
  fp32_t mul_product;

  assign mul_enable = in_valid || (mul_valid_q != '0);

  cit_fp32_mul u_mul (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (mul_enable),
      .a    (in_amax),
      .b    (in_cinv),
      .y    (mul_product)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid_q <= '0;
    end else if (mul_enable) begin
      mul_valid_q <= {mul_valid_q[MUL_STAGES-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (mul_enable) begin
      mul_meta_q <= {mul_meta_q[MUL_STAGES-2:0], in_meta};
    end
  end

  // SCALE ROUNDING
  logic round_valid_q;
  bf16_t round_scale_q;
  logic [META_W-1:0] round_meta_q;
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
      round_scale_q <= fp32_to_bf16(mul_product);
      round_meta_q  <= mul_meta_q[MUL_STAGES-1];
    end
  end

  // RECIPROCAL
  logic [RECIP_STAGES-1:0] recip_valid_q;
  recip_side_t [RECIP_STAGES-1:0] recip_side_q;
  logic recip_enable;
  fp32_t recip_result;
  recip_side_t recip_side_out;

  assign recip_enable = round_valid_q || (recip_valid_q != '0);

  cit_recip u_recip (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (recip_enable),
      .x    ({round_scale_q, 16'h0000}),
      .y    (recip_result)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_valid_q <= '0;
    end else if (recip_enable) begin
      recip_valid_q <= {recip_valid_q[RECIP_STAGES-2:0], round_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    if (recip_enable) begin
      recip_side_q <= {recip_side_q[RECIP_STAGES-2:0], {round_meta_q, round_scale_q}};
    end
  end

  // OUTPUT
  assign recip_side_out = recip_side_q[RECIP_STAGES-1];
  assign out_valid = recip_valid_q[RECIP_STAGES-1];
  assign out_scale = recip_side_out.scale;
  assign out_meta = recip_side_out.meta;
  assign out_inverse = (recip_side_out.scale[14:0] == '0) ? FP32_ZERO : recip_result;

endmodule
