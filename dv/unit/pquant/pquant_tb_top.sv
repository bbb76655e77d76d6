// Flat-port wrapper around cit_pquant for the C++ testbench.
module pquant_tb_top
  import cit_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      p_valid,
    input  logic [              14:0] p_meta,
    input  logic [             511:0] p_data,
    output logic                      row_valid,
    output logic [              10:0] row_meta,
    output logic [             511:0] row_data,
    output logic [              31:0] row_scales,
    output logic [2*P_CODE_SUM_W-1:0] row_sums
);

  rfu_p_t      p;
  pquant_row_t row;

  assign {p.tag, p.row_group, p.row, p.half, p.chunk, p.last, p.group} = p_meta;
  assign p.p = p_data;

  cit_pquant u_pquant (
      .clk(clk),
      .rst_n(rst_n),
      .rfu_pquant_p_valid(p_valid),
      .rfu_pquant_p(p),
      .pquant_sas_row_valid(row_valid),
      .pquant_sas_row(row)
  );

  assign row_meta   = {row.tag, row.row_group, row.row, row.half, row.last};
  assign row_data   = row.data;
  assign row_scales = row.scales;
  assign row_sums   = row.sums;

endmodule
