// Flat-port wrapper around cit_fmcu for the C++ testbench.
module fmcu_tb_top
  import cit_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      load_valid,
    input  logic                      load_op,
    input  logic [               2:0] load_dpu,
    input  logic [            1023:0] load_data,
    input  logic [              63:0] load_scales,
    input  logic [4*P_CODE_SUM_W-1:0] load_sums,
    input  logic                      beat_valid,
    input  logic                      beat_swap,
    input  logic                      beat_head_dim_128,
    input  logic [            1023:0] beat_data,
    input  logic [              63:0] beat_scales,
    input  logic [              63:0] beat_mids,
    input  logic [              53:0] beat_side,
    output logic                      result_valid,
    output logic [              53:0] result_side,
    output logic [   NUM_DPUS*64-1:0] result_value
);

  fmcu_load_t   load;
  fmcu_beat_t   beat;
  fmcu_result_t result;

  assign load = '{
          op: mac_op_e'(load_op),
          dpu: load_dpu,
          data: load_data,
          scales: load_scales,
          sums: load_sums
      };
  assign beat = '{
          swap: beat_swap,
          head_dim_128: beat_head_dim_128,
          data: beat_data,
          scales: beat_scales,
          mids: beat_mids,
          side: beat_side
      };

  cit_fmcu u_fmcu (
      .clk(clk),
      .rst_n(rst_n),
      .sas_fmcu_load_valid(load_valid),
      .sas_fmcu_load(load),
      .sas_fmcu_beat_valid(beat_valid),
      .sas_fmcu_beat(beat),
      .fmcu_rfu_result_valid(result_valid),
      .fmcu_rfu_result(result)
  );

  assign result_side  = result.side;
  assign result_value = result.value;

endmodule
