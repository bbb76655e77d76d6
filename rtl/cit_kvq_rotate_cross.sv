// Single-path delay feedback butterfly across beats, DISTANCE beats apart.
module cit_kvq_rotate_cross #(
    parameter  int unsigned LANES    = 16,
    parameter  int unsigned DISTANCE = 4,
    parameter  int unsigned IN_W     = 16,
    localparam int unsigned OUT_W    = IN_W + 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    input  logic                        in_second,  // beat in the upper half of its block
    input  logic                        in_add,     // butterfly, else the same delay only
    input  logic [LANES-1:0][ IN_W-1:0] in_lanes,
    output logic [LANES-1:0][OUT_W-1:0] out_lanes   // DISTANCE + 1 cycles after the input
);

  // DELAY LINE
  // The line moves in every cycle that a beat enters or one is still held, so a difference put
  // in by an upper-half beat comes out exactly DISTANCE cycles later, whatever follows the row.
  logic [DISTANCE-1:0] line_valid_q;
  logic [DISTANCE-1:0][LANES-1:0][OUT_W-1:0] line_q;
  logic line_enable;
  logic butterfly;
  logic [LANES-1:0][OUT_W-1:0] line_head;
  logic [LANES-1:0][OUT_W-1:0] line_tail;
  logic [LANES-1:0][OUT_W-1:0] stage_out;

  assign line_enable = in_valid || (line_valid_q != '0);
  assign butterfly   = in_valid && in_second && in_add;
  assign line_head   = line_q[DISTANCE-1];

  // SUMS AND DIFFERENCES
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [OUT_W-1:0] wide;
      wide = OUT_W'(signed'(in_lanes[lane]));
      if (butterfly) begin
        stage_out[lane] = line_head[lane] + wide;
        line_tail[lane] = line_head[lane] - wide;
      end else begin
        stage_out[lane] = line_head[lane];
        line_tail[lane] = wide;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_q <= '0;
    end else if (line_enable) begin
      for (int position = DISTANCE - 1; position > 0; position--) begin
        line_valid_q[position] <= line_valid_q[position-1];
      end
      line_valid_q[0] <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (line_enable) begin
      for (int position = DISTANCE - 1; position > 0; position--) begin
        line_q[position] <= line_q[position-1];
      end
      line_q[0] <= line_tail;
      out_lanes <= stage_out;
    end
  end

endmodule
