// Rotated integer lanes to BF16 with the row's alignment exponent, one rounding per lane.
module cit_kvq_rotate_round
  import cit_pkg::*;
#(
    parameter int unsigned LANE_COUNT = 16,
    parameter int unsigned IN_W = 23
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  in_valid,
    input  logic                                  in_rotate,     // Q or K; a V beat passes as is
    input  logic                                  in_shift_4,    // 2^-4 normalization, else 2^-3
    input  logic     [             7:0]           in_exponent,   // alignment exponent E
    input  job_tag_t                              in_tag,
    input  logic     [  LANE_COUNT-1:0][IN_W-1:0] in_lanes,
    output logic     [  LANE_COUNT-1:0][    15:0] out_lanes,     // two cycles after the input
    output logic     [NUM_JOB_TAGS-1:0]           out_nonfinite  // exponent overflow, by tag
);

  localparam int unsigned MAG_W = IN_W - 1;  // |y| < 2^22 at d = 128
  localparam int unsigned LEAD_W = $clog2(MAG_W);
  // Biased exponent E + p - 14 - n, from -17 to 259
  localparam int unsigned EXP_W = 10;

  typedef struct packed {
    logic       rotate;
    logic       shift_4;
    logic [7:0] exponent;
    job_tag_t   tag;
  } round_side_t;

  // MAGNITUDE, LEADING ONE AND NORMALIZATION
  logic norm_valid_q;
  round_side_t norm_side_q;
  logic [LANE_COUNT-1:0][MAG_W-1:0] norm_mantissa_q;  // leading one at the top bit
  logic [LANE_COUNT-1:0][LEAD_W-1:0] norm_lead_q;
  logic [LANE_COUNT-1:0] norm_sign_q;
  logic [LANE_COUNT-1:0][15:0] norm_pass_q;
  logic [LANE_COUNT-1:0][MAG_W-1:0] lane_mantissa;
  logic [LANE_COUNT-1:0][LEAD_W-1:0] lane_lead;
  logic [LANE_COUNT-1:0] lane_sign;

  always_comb begin
    for (int lane = 0; lane < LANE_COUNT; lane++) begin
      logic [IN_W-1:0] magnitude;
      lane_sign[lane] = in_lanes[lane][IN_W-1];
      magnitude = lane_sign[lane] ? IN_W'(-in_lanes[lane]) : in_lanes[lane];
      lane_lead[lane] = '0;
      for (int bit_index = 0; bit_index < MAG_W; bit_index++) begin
        if (magnitude[bit_index]) begin
          lane_lead[lane] = LEAD_W'(bit_index);
        end
      end
      lane_mantissa[lane] = magnitude[MAG_W-1:0] << (LEAD_W'(MAG_W - 1) - lane_lead[lane]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid_q <= 1'b0;
    end else begin
      norm_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      norm_side_q <= '{
          rotate: in_rotate,
          shift_4: in_shift_4,
          exponent: in_exponent,
          tag: in_tag
      };
      norm_mantissa_q <= lane_mantissa;
      norm_lead_q <= lane_lead;
      norm_sign_q <= lane_sign;
      for (int lane = 0; lane < LANE_COUNT; lane++) begin
        norm_pass_q[lane] <= in_lanes[lane][15:0];
      end
    end
  end

  // ROUNDING AND EXPONENT
  // Eight significant bits, nearest even. The leading one is the top mantissa bit, so a zero lane
  // has it clear. A carry out of the fraction leaves it zero and raises the exponent.
  logic [LANE_COUNT-1:0][15:0] lane_result;
  logic [LANE_COUNT-1:0] lane_overflow;

  always_comb begin
    for (int lane = 0; lane < LANE_COUNT; lane++) begin
      logic nonzero;
      logic [6:0] fraction;
      logic guard;
      logic sticky;
      logic [7:0] rounded;
      logic signed [EXP_W-1:0] biased;
      nonzero = norm_mantissa_q[lane][MAG_W-1];
      fraction = norm_mantissa_q[lane][MAG_W-2-:7];
      guard = norm_mantissa_q[lane][MAG_W-9];
      sticky = norm_mantissa_q[lane][MAG_W-10:0] != '0;
      rounded = {1'b0, fraction} + 8'(guard && (sticky || fraction[0]));
      biased = signed'(EXP_W'(norm_side_q.exponent)) + signed'(EXP_W'(norm_lead_q[lane])) +
          signed'(EXP_W'(rounded[7])) - signed'(EXP_W'(norm_side_q.shift_4 ? 18 : 17));
      lane_overflow[lane] = 1'b0;
      if (!norm_side_q.rotate) begin
        lane_result[lane] = norm_pass_q[lane];
      end else if (!nonzero || (biased < signed'(EXP_W'(1)))) begin
        lane_result[lane] = 16'h0000;
      end else if (biased > signed'(EXP_W'(254))) begin
        lane_result[lane]   = 16'h0000;
        lane_overflow[lane] = 1'b1;
      end else begin
        lane_result[lane] = {norm_sign_q[lane], biased[7:0], rounded[6:0]};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_nonfinite <= '0;
    end else begin
      for (int t = 0; t < NUM_JOB_TAGS; t++) begin
        out_nonfinite[t] <= norm_valid_q && (lane_overflow != '0) &&
            (norm_side_q.tag == job_tag_t'(t));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (norm_valid_q) begin
      out_lanes <= lane_result;
    end
  end

endmodule
