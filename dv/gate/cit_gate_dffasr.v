// Clocked model of the platform's DFFASRHQNx1 cell for Verilator gate-level builds.
// Under Verilator the platform's model lets a chain of these flops move two stages on one
// clock edge, so make gate-test compiles this model in its place. Reset wins over set.
module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      RESETN,
    input      SETN,
    input      CLK
);

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!RESETN) begin
      QN <= 1'b1;
    end else if (!SETN) begin
      QN <= 1'b0;
    end else begin
      QN <= ~D;
    end
  end

endmodule
