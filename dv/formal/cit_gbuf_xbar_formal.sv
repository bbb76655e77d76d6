// Formal harness for the write head wait bounds and the yield rules of cit_gbuf_xbar.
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

  // SHARED TURN
  // Own round-robin pointer per bank over the DMA and core heads that request it. The write
  // head's yield must go to the head whose turn it is.
  localparam int unsigned NUM_CLIENTS = 3 + NUM_CORES;
  localparam int unsigned CLIENT_KVQ_RD = 1;
  localparam int unsigned CLIENT_CORE_RD = 3;
  localparam int unsigned CLIENT_ID_W = $clog2(NUM_CLIENTS);

  typedef logic [CLIENT_ID_W-1:0] client_id_t;

  client_id_t [ GBUF_BANKS-1:0] turn_last_q;
  client_id_t [ GBUF_BANKS-1:0] turn_pick;
  logic       [ GBUF_BANKS-1:0] turn_found;
  logic       [ GBUF_BANKS-1:0] bank_to_shared;
  logic                         write_yield;
  logic                         waiting_read_on_yield;
  logic       [GBUF_BANK_W-1:0] write_bank;

  assign write_yield = u_dut.write_yield_s0;
  assign write_bank  = u_dut.head_addr_s0[CLIENT_KVQ_WR][GBUF_BANK_W-1:0];

  always_comb begin
    for (int bank = 0; bank < GBUF_BANKS; bank++) begin
      turn_found[bank] = 1'b0;
      turn_pick[bank]  = '0;
      for (int offset = 1; offset <= NUM_CLIENTS; offset++) begin
        int candidate;
        candidate = int'(turn_last_q[bank]) + offset;
        if (candidate >= NUM_CLIENTS) candidate = candidate - NUM_CLIENTS;
        if (!turn_found[bank] && (candidate != CLIENT_KVQ_RD) && (candidate != CLIENT_KVQ_WR)
            && u_dut.bank_request_s0[bank][candidate]) begin
          turn_found[bank] = 1'b1;
          turn_pick[bank]  = client_id_t'(candidate);
        end
      end
      bank_to_shared[bank] = turn_found[bank] && !u_dut.bank_request_s0[bank][CLIENT_KVQ_RD]
          && !(u_dut.bank_request_s0[bank][CLIENT_KVQ_WR] && write_grant);
    end
    waiting_read_on_yield = 1'b0;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (write_yield && u_dut.core_blocked_s0[core]
          && u_dut.head_valid_s0[CLIENT_CORE_RD+core]
          && (u_dut.head_addr_s0[CLIENT_CORE_RD+core][GBUF_BANK_W-1:0] == write_bank)) begin
        waiting_read_on_yield = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < GBUF_BANKS; bank++) begin
      if (!rst_n) begin
        turn_last_q[bank] <= client_id_t'(NUM_CLIENTS - 1);
      end else if (bank_to_shared[bank]) begin
        turn_last_q[bank] <= turn_pick[bank];
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      assert (!(dma_head && dma_wait_q >= wait_t'(DMA_WAIT_MAX)) || dma_grant);
      assert (!(write_head && write_wait_q >= wait_t'(KVQ_WRITE_WAIT_MAX)) || write_grant);
      assert (!write_yield || u_dut.client_grant_s0[turn_pick[write_bank]]);
      for (int bank = 0; bank < GBUF_BANKS; bank++) begin
        assert (!bank_to_shared[bank] || u_dut.client_grant_s0[turn_pick[bank]]);
      end
      for (int core = 0; core < NUM_CORES; core++) begin
        assert (!u_dut.core_blocked_s0[core]
            || !(u_dut.client_valid_s0[CLIENT_CORE_RD+core]
                 || u_dut.client_grant_s0[CLIENT_CORE_RD+core]));
      end
    end
  end

`ifdef FORMAL_COVER
  // REACHABILITY
  // Both bounds are reached, so neither is loose, and a write yields to the DMA past a core read
  // that waits on its bank.
  always_comb begin
    if (rst_n) begin
      cover (dma_head && dma_wait_q == wait_t'(DMA_WAIT_MAX));
      cover (write_head && write_wait_q == wait_t'(KVQ_WRITE_WAIT_MAX));
      cover (waiting_read_on_yield && dma_grant);
    end
  end
`endif

endmodule
