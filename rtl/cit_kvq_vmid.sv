// V group middle, scale and inverse scale of one lane from its key group's bounds.
module cit_kvq_vmid
  import cit_pkg::*;
  import cit_fp_pkg::*;
#(
    parameter int unsigned META_W = 8
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    input  bf16_t              in_hi,
    input  bf16_t              in_lo,
    input  logic  [META_W-1:0] in_meta,
    output logic               out_valid,
    output bf16_t              out_mid,
    output bf16_t              out_scale,
    output fp32_t              out_inverse,  // 0 for a zero scale
    output logic  [META_W-1:0] out_meta
);

  localparam int unsigned ADD_STAGES = FP_ADD_LATENCY;
  localparam logic [7:0] MID_LIMIT_EXP = 8'd247;  // 2^120

  typedef struct packed {
    logic [META_W-1:0] meta;
    bf16_t             hi;
    bf16_t             lo;
    logic              wide;  // a bound at 2^120 or more
  } sum_side_t;

  typedef struct packed {
    logic [META_W-1:0] meta;
    bf16_t             hi;
    bf16_t             lo;
  } bound_side_t;

  typedef struct packed {
    logic [META_W-1:0] meta;
    bf16_t             mid;
  } mid_side_t;

  // Halving is exact except where it falls below 2^-126, which flushes to a zero of its sign.
  function automatic fp32_t half_of(bf16_t x);
    if (x[14:7] <= 8'd1) begin
      return {x[15], 31'd0};
    end
    return {x[15], x[14:7] - 8'd1, x[6:0], 16'h0000};
  endfunction

  // HALF SUM
  logic [ADD_STAGES-1:0] sum_valid_q;
  sum_side_t [ADD_STAGES-1:0] sum_side_q;
  logic sum_enable;
  fp32_t sum_result;
  sum_side_t sum_in;

  assign sum_enable = in_valid || (sum_valid_q != '0);
  assign sum_in = '{
          meta: in_meta,
          hi: in_hi,
          lo: in_lo,
          wide: (in_hi[14:7] >= MID_LIMIT_EXP) || (in_lo[14:7] >= MID_LIMIT_EXP)
      };

  cit_fp32_add u_sum (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (sum_enable),
      .a    (half_of(in_hi)),
      .b    (half_of(in_lo)),
      .y    (sum_result)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_q <= '0;
    end else if (sum_enable) begin
      sum_valid_q <= {sum_valid_q[ADD_STAGES-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (sum_enable) begin
      sum_side_q <= {sum_side_q[ADD_STAGES-2:0], sum_in};
    end
  end

  // MIDDLE ROUNDING
  logic mid_valid_q;
  bound_side_t mid_side_q;
  bf16_t mid_q;
  logic sum_out_valid;
  sum_side_t sum_out_side;

  assign sum_out_valid = sum_valid_q[ADD_STAGES-1];
  assign sum_out_side  = sum_side_q[ADD_STAGES-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_valid_q <= 1'b0;
    end else begin
      mid_valid_q <= sum_out_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_out_valid) begin
      mid_side_q <= '{meta: sum_out_side.meta, hi: sum_out_side.hi, lo: sum_out_side.lo};
      mid_q <= sum_out_side.wide ? 16'h0000 : fp32_to_bf16(sum_result);
    end
  end

  // DISTANCES FROM THE MIDDLE
  logic [ADD_STAGES-1:0] dist_valid_q;
  mid_side_t [ADD_STAGES-1:0] dist_side_q;
  logic dist_enable;
  // Only the magnitudes of the distances are compared.
  /* verilator lint_off UNUSEDSIGNAL */
  fp32_t hi_distance;
  fp32_t lo_distance;
  /* verilator lint_on UNUSEDSIGNAL */
  fp32_t mid_negated;
  mid_side_t dist_in;

  assign dist_enable = mid_valid_q || (dist_valid_q != '0);
  assign mid_negated = {~mid_q[15], mid_q[14:0], 16'h0000};
  assign dist_in = '{meta: mid_side_q.meta, mid: mid_q};

  cit_fp32_add u_hi_distance (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (dist_enable),
      .a    (bf16_to_fp32(mid_side_q.hi)),
      .b    (mid_negated),
      .y    (hi_distance)
  );

  cit_fp32_add u_lo_distance (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (dist_enable),
      .a    (bf16_to_fp32(mid_side_q.lo)),
      .b    (mid_negated),
      .y    (lo_distance)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dist_valid_q <= '0;
    end else if (dist_enable) begin
      dist_valid_q <= {dist_valid_q[ADD_STAGES-2:0], mid_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    if (dist_enable) begin
      dist_side_q <= {dist_side_q[ADD_STAGES-2:0], dist_in};
    end
  end

  // LARGER DISTANCE
  logic amax_valid_q;
  mid_side_t amax_side_q;
  fp32_t amax_q;
  logic dist_out_valid;

  assign dist_out_valid = dist_valid_q[ADD_STAGES-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amax_valid_q <= 1'b0;
    end else begin
      amax_valid_q <= dist_out_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (dist_out_valid) begin
      amax_side_q <= dist_side_q[ADD_STAGES-1];
      amax_q <= (hi_distance[30:0] < lo_distance[30:0]) ? {1'b0, lo_distance[30:0]} :
          {1'b0, hi_distance[30:0]};
    end
  end

  // SCALE AND INVERSE
  mid_side_t scale_side_out;

  cit_kvq_scale #(
      .META_W($bits(mid_side_t))
  ) u_scale (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (amax_valid_q),
      .in_amax    (amax_q),
      .in_cinv    (FP32_INV_7),
      .in_meta    (amax_side_q),
      .out_valid  (out_valid),
      .out_scale  (out_scale),
      .out_inverse(out_inverse),
      .out_meta   (scale_side_out)
  );

  assign out_mid  = scale_side_out.mid;
  assign out_meta = scale_side_out.meta;

endmodule
