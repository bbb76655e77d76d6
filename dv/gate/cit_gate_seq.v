// Clocked models of the platform's sequential cells for Verilator gate-level builds.
// The platform models these cells with user-defined primitives. Under Verilator a primitive flop
// and a flop written as an always block do not update in the same region, so on a path between
// the two kinds the receiving flop can take the new value of the sending flop on the same edge.
// The unit's RTL neighbours, the macro models and the netlist's own flops must all be of one
// kind, so every sequential cell is modelled here as an always block. Reset wins over set.

// RESET FLOP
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

// FLOPS
module DFFHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);

  always @(posedge CLK) begin
    QN <= ~D;
  end

endmodule

module DFFHQNx2_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);

  always @(posedge CLK) begin
    QN <= ~D;
  end

endmodule

module DFFHQNx3_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);

  always @(posedge CLK) begin
    QN <= ~D;
  end

endmodule

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule

module DFFLQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);

  always @(negedge CLK) begin
    QN <= ~D;
  end

endmodule

module DFFLQNx2_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);

  always @(negedge CLK) begin
    QN <= ~D;
  end

endmodule

module DFFLQNx3_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);

  always @(negedge CLK) begin
    QN <= ~D;
  end

endmodule

module DFFLQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @(negedge CLK) begin
    Q <= D;
  end

endmodule

// SCAN FLOPS
module SDFHx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      SE,
    input      SI,
    input      CLK
);

  always @(posedge CLK) begin
    QN <= ~(SE ? SI : D);
  end

endmodule

module SDFHx2_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      SE,
    input      SI,
    input      CLK
);

  always @(posedge CLK) begin
    QN <= ~(SE ? SI : D);
  end

endmodule

module SDFHx3_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      SE,
    input      SI,
    input      CLK
);

  always @(posedge CLK) begin
    QN <= ~(SE ? SI : D);
  end

endmodule

module SDFHx4_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      SE,
    input      SI,
    input      CLK
);

  always @(posedge CLK) begin
    QN <= ~(SE ? SI : D);
  end

endmodule

module SDFLx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      SE,
    input      SI,
    input      CLK
);

  always @(negedge CLK) begin
    QN <= ~(SE ? SI : D);
  end

endmodule

module SDFLx2_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      SE,
    input      SI,
    input      CLK
);

  always @(negedge CLK) begin
    QN <= ~(SE ? SI : D);
  end

endmodule

module SDFLx3_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      SE,
    input      SI,
    input      CLK
);

  always @(negedge CLK) begin
    QN <= ~(SE ? SI : D);
  end

endmodule

module SDFLx4_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      SE,
    input      SI,
    input      CLK
);

  always @(negedge CLK) begin
    QN <= ~(SE ? SI : D);
  end

endmodule

// LATCHES
/* verilator lint_off LATCH */
module DHLx1_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @* begin
    if (CLK) begin
      Q = D;
    end
  end

endmodule

module DHLx2_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @* begin
    if (CLK) begin
      Q = D;
    end
  end

endmodule

module DHLx3_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @* begin
    if (CLK) begin
      Q = D;
    end
  end

endmodule

module DLLx1_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @* begin
    if (!CLK) begin
      Q = D;
    end
  end

endmodule

module DLLx2_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @* begin
    if (!CLK) begin
      Q = D;
    end
  end

endmodule

module DLLx3_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @* begin
    if (!CLK) begin
      Q = D;
    end
  end

endmodule

// CLOCK GATES
module ICGx1_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);

  reg enable_low;

  always @* begin
    if (!CLK) begin
      enable_low = ENA | SE;
    end
  end

  assign GCLK = CLK & enable_low;

endmodule

module ICGx2_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);

  reg enable_low;

  always @* begin
    if (!CLK) begin
      enable_low = ENA | SE;
    end
  end

  assign GCLK = CLK & enable_low;

endmodule

module ICGx2p67DC_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);

  reg enable_low;

  always @* begin
    if (!CLK) begin
      enable_low = ENA | SE;
    end
  end

  assign GCLK = CLK & enable_low;

endmodule

module ICGx3_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);

  reg enable_low;

  always @* begin
    if (!CLK) begin
      enable_low = ENA | SE;
    end
  end

  assign GCLK = CLK & enable_low;

endmodule

module ICGx4DC_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);

  reg enable_low;

  always @* begin
    if (!CLK) begin
      enable_low = ENA | SE;
    end
  end

  assign GCLK = CLK & enable_low;

endmodule

module ICGx4_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);

  reg enable_low;

  always @* begin
    if (!CLK) begin
      enable_low = ENA | SE;
    end
  end

  assign GCLK = CLK & enable_low;

endmodule

module ICGx5_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);

  reg enable_low;

  always @* begin
    if (!CLK) begin
      enable_low = ENA | SE;
    end
  end

  assign GCLK = CLK & enable_low;

endmodule

module ICGx5p33DC_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);

  reg enable_low;

  always @* begin
    if (!CLK) begin
      enable_low = ENA | SE;
    end
  end

  assign GCLK = CLK & enable_low;

endmodule

module ICGx6p67DC_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);

  reg enable_low;

  always @* begin
    if (!CLK) begin
      enable_low = ENA | SE;
    end
  end

  assign GCLK = CLK & enable_low;

endmodule

module ICGx8DC_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);

  reg enable_low;

  always @* begin
    if (!CLK) begin
      enable_low = ENA | SE;
    end
  end

  assign GCLK = CLK & enable_low;

endmodule
/* verilator lint_on LATCH */
