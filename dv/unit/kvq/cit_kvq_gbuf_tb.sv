// Quantizer joined to the global buffer, with four core read ports for the unit test's core traffic.
module cit_kvq_gbuf_tb
  import cit_pkg::*;
  import cit_kvq_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    // Work from the STMU
    input  logic                            stmu_kvq_work_valid,
    input  kvq_work_t                       stmu_kvq_work,
    output logic                            kvq_stmu_work_ready,
    output logic                            kvq_stmu_done_valid,
    output kvq_done_t                       kvq_stmu_done,
    // DMA landing beats, written to the buffer and snooped when the buffer takes them
    input  logic                            dma_kvq_land_valid,
    input  gbuf_wr_req_t                    dma_kvq_land,
    output logic                            gbuf_dma_wr_ready,
    // Quantizer's buffer ports, observed
    output logic                            kvq_gbuf_rd_valid,
    output gbuf_rd_req_t                    kvq_gbuf_rd_req,
    output logic                            gbuf_kvq_rd_ready,
    output logic                            kvq_gbuf_wr_valid,
    output gbuf_wr_req_t                    kvq_gbuf_wr_req,
    output logic                            gbuf_kvq_wr_ready,
    // Staging decrements, answered by the testbench
    output logic                            kvq_gbuf_dec_valid,
    output slot_ref_t                       kvq_gbuf_dec,
    input  logic                            gbuf_kvq_dec_ready,
    // Core reads
    input  logic         [   NUM_CORES-1:0] core_gbuf_rd_valid,
    input  gbuf_rd_req_t [   NUM_CORES-1:0] core_gbuf_rd_req,
    output logic         [   NUM_CORES-1:0] gbuf_core_rd_ready,
    output logic         [   NUM_CORES-1:0] gbuf_core_rdata_valid,
    // Flags and drain
    output logic         [NUM_JOB_TAGS-1:0] kvq_cmd_nonfinite,
    input  logic         [NUM_JOB_TAGS-1:0] cmd_unit_drain,
    output logic         [NUM_JOB_TAGS-1:0] kvq_stmu_drained
);

  logic                          land_taken;
  logic                          gbuf_kvq_rdata_valid;
  gbuf_word_t                    gbuf_kvq_rdata;
  // Core data and the slot ports are left open, as only the timing of the cores matters here.
  /* verilator lint_off UNUSEDSIGNAL */
  gbuf_word_t [   NUM_CORES-1:0] gbuf_core_rdata;
  logic                          gbuf_stmu_alloc_ready;
  logic                          gbuf_stmu_grant_valid;
  slot_ref_t                     gbuf_stmu_grant;
  logic                          gbuf_stmu_slot_ready;
  logic                          gbuf_kvq_dec_ready_unused;
  logic       [   NUM_CORES-1:0] gbuf_core_dec_ready;
  logic       [NUM_KV_SLOTS-1:0] gbuf_stmu_kv_idle;
  /* verilator lint_on UNUSEDSIGNAL */

  // LANDING SNOOP
  assign land_taken = dma_kvq_land_valid && gbuf_dma_wr_ready;

  // QUANTIZER
  cit_kvq #(
      .READ_LATENCY(GBUF_RD_LATENCY)
  ) u_kvq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .stmu_kvq_work_valid (stmu_kvq_work_valid),
      .stmu_kvq_work       (stmu_kvq_work),
      .kvq_stmu_work_ready (kvq_stmu_work_ready),
      .kvq_stmu_done_valid (kvq_stmu_done_valid),
      .kvq_stmu_done       (kvq_stmu_done),
      .dma_kvq_land_valid  (land_taken),
      .dma_kvq_land        (dma_kvq_land),
      .kvq_gbuf_rd_valid   (kvq_gbuf_rd_valid),
      .kvq_gbuf_rd_req     (kvq_gbuf_rd_req),
      .gbuf_kvq_rd_ready   (gbuf_kvq_rd_ready),
      .gbuf_kvq_rdata_valid(gbuf_kvq_rdata_valid),
      .gbuf_kvq_rdata      (gbuf_kvq_rdata),
      .kvq_gbuf_wr_valid   (kvq_gbuf_wr_valid),
      .kvq_gbuf_wr_req     (kvq_gbuf_wr_req),
      .gbuf_kvq_wr_ready   (gbuf_kvq_wr_ready),
      .kvq_gbuf_dec_valid  (kvq_gbuf_dec_valid),
      .kvq_gbuf_dec        (kvq_gbuf_dec),
      .gbuf_kvq_dec_ready  (gbuf_kvq_dec_ready),
      .kvq_cmd_nonfinite   (kvq_cmd_nonfinite),
      .cmd_unit_drain      (cmd_unit_drain),
      .kvq_stmu_drained    (kvq_stmu_drained)
  );

  // GLOBAL BUFFER
  cit_gbuf u_gbuf (
      .clk                  (clk),
      .rst_n                (rst_n),
      .dma_gbuf_wr_valid    (dma_kvq_land_valid),
      .dma_gbuf_wr_req      (dma_kvq_land),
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
      .stmu_gbuf_alloc_valid(1'b0),
      .stmu_gbuf_alloc_class(SLOT_STAGE),
      .gbuf_stmu_alloc_ready(gbuf_stmu_alloc_ready),
      .gbuf_stmu_grant_valid(gbuf_stmu_grant_valid),
      .gbuf_stmu_grant      (gbuf_stmu_grant),
      .stmu_gbuf_grant_ready(1'b1),
      .stmu_gbuf_slot_valid (1'b0),
      .stmu_gbuf_slot_op    ('0),
      .gbuf_stmu_slot_ready (gbuf_stmu_slot_ready),
      .kvq_gbuf_dec_valid   (1'b0),
      .kvq_gbuf_dec         ('0),
      .gbuf_kvq_dec_ready   (gbuf_kvq_dec_ready_unused),
      .core_gbuf_dec_valid  ('0),
      .core_gbuf_dec        ('0),
      .gbuf_core_dec_ready  (gbuf_core_dec_ready),
      .gbuf_stmu_kv_idle    (gbuf_stmu_kv_idle)
  );

endmodule
