// Global buffer: 16 interleaved banks, client crossbar and slot allocator.
module cit_gbuf
  import cit_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic         dma_gbuf_wr_valid,
    input  gbuf_wr_req_t dma_gbuf_wr_req,
    output logic         gbuf_dma_wr_ready,

    input  logic         kvq_gbuf_rd_valid,
    input  gbuf_rd_req_t kvq_gbuf_rd_req,
    output logic         gbuf_kvq_rd_ready,
    output logic         gbuf_kvq_rdata_valid,
    output gbuf_word_t   gbuf_kvq_rdata,

    input  logic         kvq_gbuf_wr_valid,
    input  gbuf_wr_req_t kvq_gbuf_wr_req,
    output logic         gbuf_kvq_wr_ready,

    input  logic         [NUM_CORES-1:0] core_gbuf_rd_valid,
    input  gbuf_rd_req_t [NUM_CORES-1:0] core_gbuf_rd_req,
    output logic         [NUM_CORES-1:0] gbuf_core_rd_ready,
    output logic         [NUM_CORES-1:0] gbuf_core_rdata_valid,
    output gbuf_word_t   [NUM_CORES-1:0] gbuf_core_rdata,

    input  logic        stmu_gbuf_alloc_valid,
    input  slot_class_e stmu_gbuf_alloc_class,
    output logic        gbuf_stmu_alloc_ready,
    output logic        gbuf_stmu_grant_valid,
    output slot_ref_t   gbuf_stmu_grant,
    input  logic        stmu_gbuf_grant_ready,

    input  logic     stmu_gbuf_slot_valid,
    input  slot_op_t stmu_gbuf_slot_op,
    output logic     gbuf_stmu_slot_ready,

    input  logic      kvq_gbuf_dec_valid,
    input  slot_ref_t kvq_gbuf_dec,
    output logic      gbuf_kvq_dec_ready,

    input  logic      [NUM_CORES-1:0] core_gbuf_dec_valid,
    input  slot_ref_t [NUM_CORES-1:0] core_gbuf_dec,
    output logic      [NUM_CORES-1:0] gbuf_core_dec_ready,

    output logic [NUM_KV_SLOTS-1:0] gbuf_stmu_kv_idle
);

  localparam int unsigned ROW_W = GBUF_ADDR_W - GBUF_BANK_W;

  logic                                   accept_enable;
  logic       [GBUF_BANKS-1:0]            xbar_bank_valid_s0;
  logic       [GBUF_BANKS-1:0]            xbar_bank_write_s0;
  logic       [GBUF_BANKS-1:0][ROW_W-1:0] xbar_bank_row_s0;
  gbuf_word_t [GBUF_BANKS-1:0]            xbar_bank_wdata_s1;
  gbuf_word_t [GBUF_BANKS-1:0]            bank_xbar_rdata_s3;
  // Read only by the bound checker and the unit testbench.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [GBUF_BANKS-1:0]            bank_access_s1;
  /* verilator lint_on UNUSEDSIGNAL */

  // ACCEPT ENABLE
  // The slot allocator's readies come from logic on its inputs, so they are
  // gated by a flop that is low throughout reset rather than by rst_n itself.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_enable <= 1'b0;
    end else begin
      accept_enable <= 1'b1;
    end
  end

  // CROSSBAR
  cit_gbuf_xbar u_xbar (
      .clk                  (clk),
      .rst_n                (rst_n),
      .dma_gbuf_wr_valid    (dma_gbuf_wr_valid),
      .dma_gbuf_wr_req      (dma_gbuf_wr_req),
      .gbuf_dma_wr_ready    (gbuf_dma_wr_ready),
      .kvq_gbuf_rd_valid    (kvq_gbuf_rd_valid),
      .kvq_gbuf_rd_req      (kvq_gbuf_rd_req),
      .gbuf_kvq_rd_ready    (gbuf_kvq_rd_ready),
      .gbuf_kvq_rdata_valid (gbuf_kvq_rdata_valid),
      .gbuf_kvq_rdata       (gbuf_kvq_rdata),
      .kvq_gbuf_wr_valid    (kvq_gbuf_wr_valid),
      .kvq_gbuf_wr_req      (kvq_gbuf_wr_req),
      .gbuf_kvq_wr_ready    (gbuf_kvq_wr_ready),
      .core_gbuf_rd_valid   (core_gbuf_rd_valid),
      .core_gbuf_rd_req     (core_gbuf_rd_req),
      .gbuf_core_rd_ready   (gbuf_core_rd_ready),
      .gbuf_core_rdata_valid(gbuf_core_rdata_valid),
      .gbuf_core_rdata      (gbuf_core_rdata),
      .xbar_bank_valid_s0   (xbar_bank_valid_s0),
      .xbar_bank_write_s0   (xbar_bank_write_s0),
      .xbar_bank_row_s0     (xbar_bank_row_s0),
      .xbar_bank_wdata_s1   (xbar_bank_wdata_s1),
      .bank_xbar_rdata_s3   (bank_xbar_rdata_s3)
  );

  // BANKS
  for (genvar bank = 0; bank < GBUF_BANKS; bank++) begin : g_bank
    cit_gbuf_bank u_bank (
        .clk                (clk),
        .rst_n              (rst_n),
        .xbar_bank_valid_s0 (xbar_bank_valid_s0[bank]),
        .xbar_bank_write_s0 (xbar_bank_write_s0[bank]),
        .xbar_bank_row_s0   (xbar_bank_row_s0[bank]),
        .xbar_bank_wdata_s1 (xbar_bank_wdata_s1[bank]),
        .bank_xbar_access_s1(bank_access_s1[bank]),
        .bank_xbar_rdata_s3 (bank_xbar_rdata_s3[bank])
    );
  end

  // SLOT ALLOCATOR
  cit_gbuf_slots u_slots (
      .clk                  (clk),
      .rst_n                (rst_n),
      .accept_enable        (accept_enable),
      .stmu_gbuf_alloc_valid(stmu_gbuf_alloc_valid),
      .stmu_gbuf_alloc_class(stmu_gbuf_alloc_class),
      .gbuf_stmu_alloc_ready(gbuf_stmu_alloc_ready),
      .gbuf_stmu_grant_valid(gbuf_stmu_grant_valid),
      .gbuf_stmu_grant      (gbuf_stmu_grant),
      .stmu_gbuf_grant_ready(stmu_gbuf_grant_ready),
      .stmu_gbuf_slot_valid (stmu_gbuf_slot_valid),
      .stmu_gbuf_slot_op    (stmu_gbuf_slot_op),
      .gbuf_stmu_slot_ready (gbuf_stmu_slot_ready),
      .kvq_gbuf_dec_valid   (kvq_gbuf_dec_valid),
      .kvq_gbuf_dec         (kvq_gbuf_dec),
      .gbuf_kvq_dec_ready   (gbuf_kvq_dec_ready),
      .core_gbuf_dec_valid  (core_gbuf_dec_valid),
      .core_gbuf_dec        (core_gbuf_dec),
      .gbuf_core_dec_ready  (gbuf_core_dec_ready),
      .gbuf_stmu_kv_idle    (gbuf_stmu_kv_idle)
  );

endmodule
