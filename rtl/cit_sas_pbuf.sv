// Quantized P of two KV tiles, one array per head half, rows stored with their scales.
module cit_sas_pbuf
  import cit_pkg::*;
  import cit_sas_pkg::*;
(
    input logic clk,

    input logic        pquant_sas_row_valid,
    input pquant_row_t pquant_sas_row,

    input  logic                           issue_pbuf_rd_valid,
    input  logic                           issue_pbuf_rd_parity,
    input  logic [ RG_W-1:0]               issue_pbuf_rd_row_group,
    input  logic [DPU_W-1:0]               issue_pbuf_rd_row,
    output logic [      1:0][P_WORD_W-1:0] pbuf_issue_words
);

  localparam int unsigned P_DEPTH = 2 * BLOCK_ROWS;
  localparam int unsigned P_ADDR_W = $clog2(P_DEPTH);

  logic [P_ADDR_W-1:0] wr_addr_s0;
  logic [P_ADDR_W-1:0] rd_addr_s0;
  logic [P_WORD_W-1:0] wr_word_s0;

  assign wr_addr_s0 = {pquant_sas_row.tag[0], pquant_sas_row.row_group, pquant_sas_row.row};
  assign wr_word_s0 = {pquant_sas_row.sums, pquant_sas_row.scales, pquant_sas_row.data};
  assign rd_addr_s0 = {issue_pbuf_rd_parity, issue_pbuf_rd_row_group, issue_pbuf_rd_row};

  // ARRAYS
  for (genvar half = 0; half < 2; half++) begin : g_half
    cit_ram_1r1w #(
        .DEPTH(P_DEPTH),
        .WIDTH(P_WORD_W)
    ) u_p (
        .clk  (clk),
        .re   (issue_pbuf_rd_valid),
        .raddr(rd_addr_s0),
        .rdata(pbuf_issue_words[half]),
        .we   (pquant_sas_row_valid && (pquant_sas_row.half == 1'(half))),
        .waddr(wr_addr_s0),
        .wdata(wr_word_s0)
    );
  end

  // The tag's upper bit and the last flag are read by the flow controller.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  assign unused_fields = pquant_sas_row.tag[1] ^ pquant_sas_row.last;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
