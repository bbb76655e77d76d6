// Cittern-NPU top level: command processor, tile pipeline and four attention cores.
module cit_top
  import cit_pkg::*;
#(
    parameter bit CIT_HAS_STA = 1'b1,
    parameter bit CIT_HAS_SKIP = 1'b1,
    parameter bit CIT_HAS_INT8OUT = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite subordinate
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    // AXI4 manager
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,

    output logic irq
);

  // RESET
  logic rst_n_sync;

  cit_reset_sync u_reset_sync (
      .clk          (clk),
      .rst_n_async  (rst_n),
      .rst_n_sync   (rst_n_sync)
  );

  // COMMAND PROCESSOR NETS
  logic                                  cmd_dma_rd_valid;
  dma_cmd_rd_req_t                       cmd_dma_rd_req;
  logic                                  dma_cmd_rd_ready;
  logic                                  dma_cmd_rdata_valid;
  dma_cmd_rd_data_t                      dma_cmd_rdata;
  logic                                  cmd_dma_rdata_ready;
  logic                                  cmd_dma_wr_valid;
  dma_wr_beat_t                          cmd_dma_wr_beat;
  logic                                  dma_cmd_wr_ready;
  logic                                  dma_cmd_bresp_valid;
  logic                                  dma_cmd_bresp_error;
  logic                                  cmd_stmu_job_valid;
  job_t                                  cmd_stmu_job;
  logic                                  stmu_cmd_job_ready;
  logic            [   NUM_CORES-1:0]    core_cmd_jobend_valid;
  job_tag_t        [   NUM_CORES-1:0]    core_cmd_jobend_tag;
  logic            [NUM_JOB_TAGS-1:0]    dma_cmd_wr_idle;
  logic            [NUM_JOB_TAGS-1:0]    dma_cmd_rd_idle;
  logic                                  dma_cmd_err_valid;
  dma_error_t                            dma_cmd_err;
  logic            [NUM_JOB_TAGS-1:0]    kvq_cmd_nonfinite;
  logic                                  dma_cmd_rd_beat;
  logic                                  dma_cmd_wr_beat;
  logic            [   NUM_CORES-1:0]    core_cmd_mac_active;
  fp32_t                                 cmd_core_zero_threshold;
  logic            [NUM_JOB_TAGS-1:0]    cmd_unit_drain;
  logic            [NUM_JOB_TAGS-1:0]    stmu_cmd_drained;
  logic            [NUM_JOB_TAGS-1:0]    kvq_stmu_drained;
  logic [NUM_CORES-1:0][NUM_JOB_TAGS-1:0] core_stmu_drained;

  // TILE PIPELINE NETS
  logic                                  stmu_gbuf_alloc_valid;
  slot_class_e                           stmu_gbuf_alloc_class;
  logic                                  gbuf_stmu_alloc_ready;
  logic                                  gbuf_stmu_grant_valid;
  slot_ref_t                             gbuf_stmu_grant;
  logic                                  stmu_gbuf_grant_ready;
  logic                                  stmu_gbuf_slot_valid;
  slot_op_t                              stmu_gbuf_slot_op;
  logic                                  gbuf_stmu_slot_ready;
  logic                                  stmu_dma_rd_valid;
  dma_rd_req_t                           stmu_dma_rd_req;
  logic                                  dma_stmu_rd_ready;
  logic                                  stmu_kvq_work_valid;
  kvq_work_t                             stmu_kvq_work;
  logic                                  kvq_stmu_work_ready;
  logic                                  kvq_stmu_done_valid;
  kvq_done_t                             kvq_stmu_done;
  logic            [   NUM_CORES-1:0]    stmu_core_post_valid;
  core_post_t      [   NUM_CORES-1:0]    stmu_core_post;
  logic            [   NUM_CORES-1:0]    core_stmu_post_ready;

  logic                                  dma_gbuf_wr_valid;
  gbuf_wr_req_t                          dma_gbuf_wr_req;
  logic                                  gbuf_dma_wr_ready;
  logic                                  dma_kvq_land_valid;
  logic                                  kvq_gbuf_rd_valid;
  gbuf_rd_req_t                          kvq_gbuf_rd_req;
  logic                                  gbuf_kvq_rd_ready;
  logic                                  gbuf_kvq_rdata_valid;
  gbuf_word_t                            gbuf_kvq_rdata;
  logic                                  kvq_gbuf_wr_valid;
  gbuf_wr_req_t                          kvq_gbuf_wr_req;
  logic                                  gbuf_kvq_wr_ready;
  logic                                  kvq_gbuf_dec_valid;
  slot_ref_t                             kvq_gbuf_dec;
  logic                                  gbuf_kvq_dec_ready;

  // CORE NETS
  logic            [   NUM_CORES-1:0]    core_gbuf_rd_valid;
  gbuf_rd_req_t    [   NUM_CORES-1:0]    core_gbuf_rd_req;
  logic            [   NUM_CORES-1:0]    gbuf_core_rd_ready;
  logic            [   NUM_CORES-1:0]    gbuf_core_rdata_valid;
  gbuf_word_t      [   NUM_CORES-1:0]    gbuf_core_rdata;
  logic            [   NUM_CORES-1:0]    core_gbuf_dec_valid;
  slot_ref_t       [   NUM_CORES-1:0]    core_gbuf_dec;
  logic            [   NUM_CORES-1:0]    gbuf_core_dec_ready;
  logic            [   NUM_CORES-1:0]    core_dma_wr_valid;
  dma_wr_beat_t    [   NUM_CORES-1:0]    core_dma_wr_beat;
  logic            [   NUM_CORES-1:0]    dma_core_wr_ready;

  // COMMAND PROCESSOR
  cit_cmd #(
      .HAS_STA    (CIT_HAS_STA),
      .HAS_SKIP   (CIT_HAS_SKIP),
      .HAS_INT8OUT(CIT_HAS_INT8OUT)
  ) u_cmd (
      .clk                    (clk),
      .rst_n                  (rst_n_sync),
      .s_axil_awvalid         (s_axil_awvalid),
      .s_axil_awready         (s_axil_awready),
      .s_axil_awaddr          (s_axil_awaddr),
      .s_axil_awprot          (s_axil_awprot),
      .s_axil_wvalid          (s_axil_wvalid),
      .s_axil_wready          (s_axil_wready),
      .s_axil_wdata           (s_axil_wdata),
      .s_axil_wstrb           (s_axil_wstrb),
      .s_axil_bvalid          (s_axil_bvalid),
      .s_axil_bready          (s_axil_bready),
      .s_axil_bresp           (s_axil_bresp),
      .s_axil_arvalid         (s_axil_arvalid),
      .s_axil_arready         (s_axil_arready),
      .s_axil_araddr          (s_axil_araddr),
      .s_axil_arprot          (s_axil_arprot),
      .s_axil_rvalid          (s_axil_rvalid),
      .s_axil_rready          (s_axil_rready),
      .s_axil_rdata           (s_axil_rdata),
      .s_axil_rresp           (s_axil_rresp),
      .irq                    (irq),
      .cmd_dma_rd_valid       (cmd_dma_rd_valid),
      .cmd_dma_rd_req         (cmd_dma_rd_req),
      .dma_cmd_rd_ready       (dma_cmd_rd_ready),
      .dma_cmd_rdata_valid    (dma_cmd_rdata_valid),
      .dma_cmd_rdata          (dma_cmd_rdata),
      .cmd_dma_rdata_ready    (cmd_dma_rdata_ready),
      .cmd_dma_wr_valid       (cmd_dma_wr_valid),
      .cmd_dma_wr_beat        (cmd_dma_wr_beat),
      .dma_cmd_wr_ready       (dma_cmd_wr_ready),
      .dma_cmd_bresp_valid    (dma_cmd_bresp_valid),
      .dma_cmd_bresp_error    (dma_cmd_bresp_error),
      .cmd_stmu_job_valid     (cmd_stmu_job_valid),
      .cmd_stmu_job           (cmd_stmu_job),
      .stmu_cmd_job_ready     (stmu_cmd_job_ready),
      .core_cmd_jobend_valid  (core_cmd_jobend_valid),
      .core_cmd_jobend_tag    (core_cmd_jobend_tag),
      .dma_cmd_wr_idle        (dma_cmd_wr_idle),
      .dma_cmd_rd_idle        (dma_cmd_rd_idle),
      .dma_cmd_err_valid      (dma_cmd_err_valid),
      .dma_cmd_err            (dma_cmd_err),
      .kvq_cmd_nonfinite      (kvq_cmd_nonfinite),
      .dma_cmd_rd_beat        (dma_cmd_rd_beat),
      .dma_cmd_wr_beat        (dma_cmd_wr_beat),
      .core_cmd_mac_active    (core_cmd_mac_active),
      .cmd_core_zero_threshold(cmd_core_zero_threshold),
      .cmd_unit_drain         (cmd_unit_drain),
      .stmu_cmd_drained       (stmu_cmd_drained)
  );

  // TILE MANAGER
  logic [NUM_KV_SLOTS-1:0] gbuf_stmu_kv_idle;

  cit_stmu #(
      .HAS_STA(CIT_HAS_STA)
  ) u_stmu (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .cmd_stmu_job_valid   (cmd_stmu_job_valid),
      .cmd_stmu_job         (cmd_stmu_job),
      .stmu_cmd_job_ready   (stmu_cmd_job_ready),
      .stmu_gbuf_alloc_valid(stmu_gbuf_alloc_valid),
      .stmu_gbuf_alloc_class(stmu_gbuf_alloc_class),
      .gbuf_stmu_alloc_ready(gbuf_stmu_alloc_ready),
      .gbuf_stmu_grant_valid(gbuf_stmu_grant_valid),
      .gbuf_stmu_grant      (gbuf_stmu_grant),
      .stmu_gbuf_grant_ready(stmu_gbuf_grant_ready),
      .stmu_gbuf_slot_valid (stmu_gbuf_slot_valid),
      .stmu_gbuf_slot_op    (stmu_gbuf_slot_op),
      .gbuf_stmu_slot_ready (gbuf_stmu_slot_ready),
      .gbuf_stmu_kv_idle    (gbuf_stmu_kv_idle),
      .stmu_dma_rd_valid    (stmu_dma_rd_valid),
      .stmu_dma_rd_req      (stmu_dma_rd_req),
      .dma_stmu_rd_ready    (dma_stmu_rd_ready),
      .stmu_kvq_work_valid  (stmu_kvq_work_valid),
      .stmu_kvq_work        (stmu_kvq_work),
      .kvq_stmu_work_ready  (kvq_stmu_work_ready),
      .kvq_stmu_done_valid  (kvq_stmu_done_valid),
      .kvq_stmu_done        (kvq_stmu_done),
      .stmu_core_post_valid (stmu_core_post_valid),
      .stmu_core_post       (stmu_core_post),
      .core_stmu_post_ready (core_stmu_post_ready),
      .cmd_unit_drain       (cmd_unit_drain),
      .core_stmu_drained    (core_stmu_drained),
      .kvq_stmu_drained     (kvq_stmu_drained),
      .dma_stmu_rd_idle     (dma_cmd_rd_idle),
      .stmu_cmd_drained     (stmu_cmd_drained)
  );

  // DMA
  cit_dma u_dma (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_awcache      (m_axi_awcache),
      .m_axi_awprot       (m_axi_awprot),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .m_axi_bid          (m_axi_bid),
      .m_axi_bresp        (m_axi_bresp),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .m_axi_arid         (m_axi_arid),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_arlen        (m_axi_arlen),
      .m_axi_arsize       (m_axi_arsize),
      .m_axi_arburst      (m_axi_arburst),
      .m_axi_arcache      (m_axi_arcache),
      .m_axi_arprot       (m_axi_arprot),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready),
      .m_axi_rid          (m_axi_rid),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_rlast        (m_axi_rlast),
      .stmu_dma_rd_valid  (stmu_dma_rd_valid),
      .stmu_dma_rd_req    (stmu_dma_rd_req),
      .dma_stmu_rd_ready  (dma_stmu_rd_ready),
      .cmd_dma_rd_valid   (cmd_dma_rd_valid),
      .cmd_dma_rd_req     (cmd_dma_rd_req),
      .dma_cmd_rd_ready   (dma_cmd_rd_ready),
      .dma_cmd_rdata_valid(dma_cmd_rdata_valid),
      .dma_cmd_rdata      (dma_cmd_rdata),
      .cmd_dma_rdata_ready(cmd_dma_rdata_ready),
      .dma_gbuf_wr_valid  (dma_gbuf_wr_valid),
      .dma_gbuf_wr_req    (dma_gbuf_wr_req),
      .gbuf_dma_wr_ready  (gbuf_dma_wr_ready),
      .core_dma_wr_valid  (core_dma_wr_valid),
      .core_dma_wr_beat   (core_dma_wr_beat),
      .dma_core_wr_ready  (dma_core_wr_ready),
      .cmd_dma_wr_valid   (cmd_dma_wr_valid),
      .cmd_dma_wr_beat    (cmd_dma_wr_beat),
      .dma_cmd_wr_ready   (dma_cmd_wr_ready),
      .dma_cmd_bresp_valid(dma_cmd_bresp_valid),
      .dma_cmd_bresp_error(dma_cmd_bresp_error),
      .dma_cmd_wr_idle    (dma_cmd_wr_idle),
      .dma_cmd_rd_idle    (dma_cmd_rd_idle),
      .dma_cmd_err_valid  (dma_cmd_err_valid),
      .dma_cmd_err        (dma_cmd_err),
      .dma_cmd_rd_beat    (dma_cmd_rd_beat),
      .dma_cmd_wr_beat    (dma_cmd_wr_beat),
      .cmd_unit_drain     (cmd_unit_drain)
  );

  // GLOBAL BUFFER
  cit_gbuf u_gbuf (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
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

  // QUANTIZER
  // The landing snoop is the accepted GBUF write, so it sees every beat exactly once.
  assign dma_kvq_land_valid = dma_gbuf_wr_valid & gbuf_dma_wr_ready;

  cit_kvq u_kvq (
      .clk                    (clk),
      .rst_n                  (rst_n_sync),
      .stmu_kvq_work_valid    (stmu_kvq_work_valid),
      .stmu_kvq_work          (stmu_kvq_work),
      .kvq_stmu_work_ready    (kvq_stmu_work_ready),
      .kvq_stmu_done_valid    (kvq_stmu_done_valid),
      .kvq_stmu_done          (kvq_stmu_done),
      .dma_kvq_land_valid     (dma_kvq_land_valid),
      .dma_kvq_land           (dma_gbuf_wr_req),
      .kvq_gbuf_rd_valid      (kvq_gbuf_rd_valid),
      .kvq_gbuf_rd_req        (kvq_gbuf_rd_req),
      .gbuf_kvq_rd_ready      (gbuf_kvq_rd_ready),
      .gbuf_kvq_rdata_valid   (gbuf_kvq_rdata_valid),
      .gbuf_kvq_rdata         (gbuf_kvq_rdata),
      .kvq_gbuf_wr_valid      (kvq_gbuf_wr_valid),
      .kvq_gbuf_wr_req        (kvq_gbuf_wr_req),
      .gbuf_kvq_wr_ready      (gbuf_kvq_wr_ready),
      .kvq_gbuf_dec_valid     (kvq_gbuf_dec_valid),
      .kvq_gbuf_dec           (kvq_gbuf_dec),
      .gbuf_kvq_dec_ready     (gbuf_kvq_dec_ready),
      .kvq_cmd_nonfinite      (kvq_cmd_nonfinite),
      .cmd_unit_drain         (cmd_unit_drain),
      .kvq_stmu_drained       (kvq_stmu_drained)
  );

  // ATTENTION CORES
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    cit_core #(
        .HAS_SKIP   (CIT_HAS_SKIP),
        .HAS_INT8OUT(CIT_HAS_INT8OUT),
        .CORE_ID    (core)
    ) u_core (
        .clk                    (clk),
        .rst_n                  (rst_n_sync),
        .stmu_core_post_valid   (stmu_core_post_valid[core]),
        .stmu_core_post         (stmu_core_post[core]),
        .core_stmu_post_ready   (core_stmu_post_ready[core]),
        .core_gbuf_rd_valid     (core_gbuf_rd_valid[core]),
        .core_gbuf_rd_req       (core_gbuf_rd_req[core]),
        .gbuf_core_rd_ready     (gbuf_core_rd_ready[core]),
        .gbuf_core_rdata_valid  (gbuf_core_rdata_valid[core]),
        .gbuf_core_rdata        (gbuf_core_rdata[core]),
        .core_gbuf_dec_valid    (core_gbuf_dec_valid[core]),
        .core_gbuf_dec          (core_gbuf_dec[core]),
        .gbuf_core_dec_ready    (gbuf_core_dec_ready[core]),
        .core_dma_wr_valid      (core_dma_wr_valid[core]),
        .core_dma_wr_beat       (core_dma_wr_beat[core]),
        .dma_core_wr_ready      (dma_core_wr_ready[core]),
        .core_cmd_jobend_valid  (core_cmd_jobend_valid[core]),
        .core_cmd_jobend_tag    (core_cmd_jobend_tag[core]),
        .core_cmd_mac_active    (core_cmd_mac_active[core]),
        .cmd_core_zero_threshold(cmd_core_zero_threshold),
        .cmd_unit_drain         (cmd_unit_drain),
        .core_stmu_drained      (core_stmu_drained[core])
    );
  end

endmodule
