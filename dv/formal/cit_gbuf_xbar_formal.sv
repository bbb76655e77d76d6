// Formal harness for the wait bounds of the write heads in cit_gbuf_xbar.
module cit_gbuf_xbar_formal
  import cit_pkg::*;
(
    input logic                          clk,
    input logic                          dma_gbuf_wr_valid,
    input gbuf_wr_req_t                  dma_gbuf_wr_req,
    input logic                          kvq_gbuf_rd_valid,
    input gbuf_rd_req_t                  kvq_gbuf_rd_req,
    input logic                          kvq_gbuf_wr_valid,
    input gbuf_wr_req_t                  kvq_gbuf_wr_req,
    input logic         [ NUM_CORES-1:0] core_gbuf_rd_valid,
    input gbuf_rd_req_t [ NUM_CORES-1:0] core_gbuf_rd_req,
    input gbuf_word_t   [GBUF_BANKS-1:0] bank_xbar_rdata_s3
);

  localparam int unsigned CLIENT_DMA_WR = 0;
  localparam int unsigned CLIENT_KVQ_WR = 2;
  // Granted by these cycles at the head, counted from 0 (Microarchitecture, Global buffer)
  localparam int unsigned DMA_WAIT_MAX = 5 * (NUM_CORES + 1);
  localparam int unsigned KVQ_WRITE_WAIT_MAX = 5;
  localparam int unsigned WAIT_W = $clog2(DMA_WAIT_MAX + 2);

  typedef logic [WAIT_W-1:0] wait_t;

  // RESET
  logic reset_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    reset_q <= 1'b0;
  end

  assign rst_n = !reset_q;

  // UNIT UNDER PROOF
  // The outputs are left open, so the data paths drop out of the model.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                     gbuf_dma_wr_ready;
  logic                                                     gbuf_kvq_rd_ready;
  logic                                                     gbuf_kvq_rdata_valid;
  gbuf_word_t                                               gbuf_kvq_rdata;
  logic                                                     gbuf_kvq_wr_ready;
  logic       [ NUM_CORES-1:0]                              gbuf_core_rd_ready;
  logic       [ NUM_CORES-1:0]                              gbuf_core_rdata_valid;
  gbuf_word_t [ NUM_CORES-1:0]                              gbuf_core_rdata;
  logic       [GBUF_BANKS-1:0]                              xbar_bank_valid_s0;
  logic       [GBUF_BANKS-1:0]                              xbar_bank_write_s0;
  logic       [GBUF_BANKS-1:0][GBUF_ADDR_W-GBUF_BANK_W-1:0] xbar_bank_row_s0;
  gbuf_word_t [GBUF_BANKS-1:0]                              xbar_bank_wdata_s1;
  /* verilator lint_on UNUSEDSIGNAL */

  cit_gbuf_xbar u_dut (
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

  // HEAD WAITS
  // Cycles a head has spent at its queue head without a grant
  wait_t dma_wait_q;
  wait_t write_wait_q;
  logic  dma_head;
  logic  write_head;
  logic  dma_grant;
  logic  write_grant;

  assign dma_head    = u_dut.head_valid_s0[CLIENT_DMA_WR];
  assign write_head  = u_dut.head_valid_s0[CLIENT_KVQ_WR];
  assign dma_grant   = u_dut.client_grant_s0[CLIENT_DMA_WR];
  assign write_grant = u_dut.client_grant_s0[CLIENT_KVQ_WR];

  always_ff @(posedge clk) begin
    if (!rst_n || !dma_head || dma_grant) begin
      dma_wait_q <= '0;
    end else if (dma_wait_q != wait_t'(DMA_WAIT_MAX + 1)) begin
      dma_wait_q <= dma_wait_q + wait_t'(1);
    end
    if (!rst_n || !write_head || write_grant) begin
      write_wait_q <= '0;
    end else if (write_wait_q != wait_t'(DMA_WAIT_MAX + 1)) begin
      write_wait_q <= write_wait_q + wait_t'(1);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      assert (!(dma_head && dma_wait_q >= wait_t'(DMA_WAIT_MAX)) || dma_grant);
      assert (!(write_head && write_wait_q >= wait_t'(KVQ_WRITE_WAIT_MAX)) || write_grant);
    end
  end

`ifdef FORMAL_COVER
  // REACHABILITY
  // Both bounds are reached, so neither is loose.
  always_comb begin
    if (rst_n) begin
      cover (dma_head && dma_wait_q == wait_t'(DMA_WAIT_MAX));
      cover (write_head && write_wait_q == wait_t'(KVQ_WRITE_WAIT_MAX));
    end
  end
`endif

endmodule
