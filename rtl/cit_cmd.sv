// Command processor: register file, descriptor ring and completion records.
module cit_cmd
  import cit_pkg::*;
#(
    parameter bit HAS_STA = 1'b1,
    parameter bit HAS_SKIP = 1'b1,
    parameter bit HAS_INT8OUT = 1'b1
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
    output logic                   irq,

    // Descriptor fetch
    output logic             cmd_dma_rd_valid,
    output dma_cmd_rd_req_t  cmd_dma_rd_req,
    input  logic             dma_cmd_rd_ready,
    input  logic             dma_cmd_rdata_valid,
    input  dma_cmd_rd_data_t dma_cmd_rdata,
    output logic             cmd_dma_rdata_ready,

    // Completion records
    output logic         cmd_dma_wr_valid,
    output dma_wr_beat_t cmd_dma_wr_beat,
    input  logic         dma_cmd_wr_ready,
    input  logic         dma_cmd_bresp_valid,
    input  logic         dma_cmd_bresp_error,

    // Jobs
    output logic cmd_stmu_job_valid,
    output job_t cmd_stmu_job,
    input  logic stmu_cmd_job_ready,

    // Job progress
    input logic       [   NUM_CORES-1:0] core_cmd_jobend_valid,
    input job_tag_t   [   NUM_CORES-1:0] core_cmd_jobend_tag,
    input logic       [NUM_JOB_TAGS-1:0] dma_cmd_wr_idle,
    input logic       [NUM_JOB_TAGS-1:0] dma_cmd_rd_idle,
    input logic                          dma_cmd_err_valid,
    input dma_error_t                    dma_cmd_err,
    input logic       [NUM_JOB_TAGS-1:0] kvq_cmd_nonfinite,

    // Performance inputs
    input logic                 dma_cmd_rd_beat,
    input logic                 dma_cmd_wr_beat,
    input logic [NUM_CORES-1:0] core_cmd_mac_active,

    output fp32_t cmd_core_zero_threshold,

    // Abort drain by job tag
    output logic [NUM_JOB_TAGS-1:0] cmd_unit_drain,
    input  logic [NUM_JOB_TAGS-1:0] stmu_cmd_drained
);

  localparam int unsigned RING_INDEX_W = 12;
  localparam int unsigned IRQ_W = 4;
  localparam int unsigned ERR_W = 5;

  // Protection is ignored, and the read-idle flags wait for the abort drain
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_inputs = ^{s_axil_awprot, s_axil_arprot, dma_cmd_rd_idle};

  // INTERNAL NETS
  logic                         regs_ring_enable;
  logic                         regs_ring_restart;
  logic                         regs_ring_clear;
  axi_addr_t                    regs_ring_base;
  logic      [RING_INDEX_W-1:0] regs_ring_mask;
  logic      [RING_INDEX_W-1:0] regs_ring_tail;
  axi_addr_t                    regs_track_comp_base;

  logic      [RING_INDEX_W-1:0] ring_regs_head;
  logic                         ring_regs_halted;
  logic                         ring_regs_draining;
  logic                         ring_regs_fetch_error;
  logic                         ring_regs_invalid;
  logic                         ring_regs_halt;
  logic                         ring_busy;
  logic                         ring_track_alloc_valid;
  logic                         ring_track_alloc_invalid;
  logic      [            31:0] ring_track_alloc_job_id;
  logic      [RING_INDEX_W-1:0] ring_track_alloc_index;

  logic                         track_ring_tag_free;
  job_tag_t                     track_ring_alloc_tag;
  logic                         track_ring_all_done;
  logic                         track_ring_none_live;
  logic                         track_record_error;
  logic                         track_regs_record_written;
  logic                         track_regs_bus_error;
  logic                         track_regs_nonfinite;
  logic                         track_regs_failed_valid;
  job_tag_t                     track_regs_failed_tag;
  logic      [            31:0] track_regs_failed_record;
  logic      [            31:0] track_regs_failed_job_id;

  logic                         regs_abort_valid;
  logic      [RING_INDEX_W-1:0] regs_abort_index;
  logic                         abort_set_valid;
  logic      [RING_INDEX_W-1:0] abort_set_index;
  logic      [RING_INDEX_W-1:0] ring_abort_lookup_index;
  logic                         abort_ring_lookup_pending;
  logic                         ring_track_alloc_aborted;
  logic                         track_abort_oldest_valid;
  logic      [RING_INDEX_W-1:0] track_abort_oldest_index;
  logic      [RING_INDEX_W-1:0] track_abort_oldest;
  logic                         track_abort_clear_valid;
  logic      [RING_INDEX_W-1:0] track_abort_clear_index;

  logic                         cmd_busy;

  assign cmd_busy = ring_busy | ~track_ring_none_live;

  // REGISTER FILE
  cit_cmd_regs #(
      .HAS_STA     (HAS_STA),
      .HAS_SKIP    (HAS_SKIP),
      .HAS_INT8OUT (HAS_INT8OUT),
      .RING_INDEX_W(RING_INDEX_W),
      .IRQ_W       (IRQ_W),
      .ERR_W       (ERR_W)
  ) u_regs (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .s_axil_awvalid           (s_axil_awvalid),
      .s_axil_awready           (s_axil_awready),
      .s_axil_awaddr            (s_axil_awaddr),
      .s_axil_wvalid            (s_axil_wvalid),
      .s_axil_wready            (s_axil_wready),
      .s_axil_wdata             (s_axil_wdata),
      .s_axil_wstrb             (s_axil_wstrb),
      .s_axil_bvalid            (s_axil_bvalid),
      .s_axil_bready            (s_axil_bready),
      .s_axil_bresp             (s_axil_bresp),
      .s_axil_arvalid           (s_axil_arvalid),
      .s_axil_arready           (s_axil_arready),
      .s_axil_araddr            (s_axil_araddr),
      .s_axil_rvalid            (s_axil_rvalid),
      .s_axil_rready            (s_axil_rready),
      .s_axil_rdata             (s_axil_rdata),
      .s_axil_rresp             (s_axil_rresp),
      .irq                      (irq),
      .regs_ring_enable         (regs_ring_enable),
      .regs_ring_restart        (regs_ring_restart),
      .regs_ring_clear          (regs_ring_clear),
      .regs_ring_base           (regs_ring_base),
      .regs_ring_mask           (regs_ring_mask),
      .regs_ring_tail           (regs_ring_tail),
      .regs_track_comp_base     (regs_track_comp_base),
      .regs_abort_valid         (regs_abort_valid),
      .regs_abort_index         (regs_abort_index),
      .ring_regs_head           (ring_regs_head),
      .ring_regs_halted         (ring_regs_halted),
      .ring_regs_draining       (ring_regs_draining),
      .cmd_busy                 (cmd_busy),
      .ring_regs_fetch_error    (ring_regs_fetch_error),
      .ring_regs_invalid        (ring_regs_invalid),
      .ring_regs_halt           (ring_regs_halt),
      .track_regs_record_written(track_regs_record_written),
      .track_record_error       (track_record_error),
      .track_regs_bus_error     (track_regs_bus_error),
      .track_regs_nonfinite     (track_regs_nonfinite),
      .track_regs_failed_valid  (track_regs_failed_valid),
      .track_regs_failed_tag    (track_regs_failed_tag),
      .track_regs_failed_record (track_regs_failed_record),
      .track_regs_failed_job_id (track_regs_failed_job_id),
      .core_cmd_mac_active      (core_cmd_mac_active),
      .dma_cmd_rd_beat          (dma_cmd_rd_beat),
      .dma_cmd_wr_beat          (dma_cmd_wr_beat),
      .cmd_core_zero_threshold  (cmd_core_zero_threshold)
  );

  // DESCRIPTOR RING
  cit_cmd_ring #(
      .HAS_STA     (HAS_STA),
      .HAS_INT8OUT (HAS_INT8OUT),
      .RING_INDEX_W(RING_INDEX_W)
  ) u_ring (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_ring_enable        (regs_ring_enable),
      .regs_ring_restart       (regs_ring_restart),
      .regs_ring_clear         (regs_ring_clear),
      .regs_ring_base          (regs_ring_base),
      .regs_ring_mask          (regs_ring_mask),
      .regs_ring_tail          (regs_ring_tail),
      .ring_regs_head          (ring_regs_head),
      .ring_regs_halted        (ring_regs_halted),
      .ring_regs_draining      (ring_regs_draining),
      .ring_regs_fetch_error   (ring_regs_fetch_error),
      .ring_regs_invalid       (ring_regs_invalid),
      .ring_regs_halt          (ring_regs_halt),
      .ring_busy               (ring_busy),
      .abort_set_valid         (abort_set_valid),
      .abort_set_index         (abort_set_index),
      .ring_abort_lookup_index (ring_abort_lookup_index),
      .abort_ring_lookup_pending(abort_ring_lookup_pending),
      .cmd_dma_rd_valid        (cmd_dma_rd_valid),
      .cmd_dma_rd_req          (cmd_dma_rd_req),
      .dma_cmd_rd_ready        (dma_cmd_rd_ready),
      .dma_cmd_rdata_valid     (dma_cmd_rdata_valid),
      .dma_cmd_rdata           (dma_cmd_rdata),
      .cmd_dma_rdata_ready     (cmd_dma_rdata_ready),
      .cmd_stmu_job_valid      (cmd_stmu_job_valid),
      .cmd_stmu_job            (cmd_stmu_job),
      .stmu_cmd_job_ready      (stmu_cmd_job_ready),
      .track_ring_tag_free     (track_ring_tag_free),
      .track_ring_alloc_tag    (track_ring_alloc_tag),
      .track_ring_all_done     (track_ring_all_done),
      .track_ring_none_live    (track_ring_none_live),
      .track_record_error      (track_record_error),
      .ring_track_alloc_valid  (ring_track_alloc_valid),
      .ring_track_alloc_invalid(ring_track_alloc_invalid),
      .ring_track_alloc_aborted(ring_track_alloc_aborted),
      .ring_track_alloc_job_id (ring_track_alloc_job_id),
      .ring_track_alloc_index  (ring_track_alloc_index)
  );

  // TAGS AND RECORDS
  cit_cmd_track #(
      .RING_INDEX_W(RING_INDEX_W)
  ) u_track (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_track_comp_base     (regs_track_comp_base),
      .ring_track_alloc_valid   (ring_track_alloc_valid),
      .ring_track_alloc_invalid (ring_track_alloc_invalid),
      .ring_track_alloc_aborted (ring_track_alloc_aborted),
      .ring_track_alloc_job_id  (ring_track_alloc_job_id),
      .ring_track_alloc_index   (ring_track_alloc_index),
      .track_ring_tag_free      (track_ring_tag_free),
      .track_ring_alloc_tag     (track_ring_alloc_tag),
      .track_ring_all_done      (track_ring_all_done),
      .track_ring_none_live     (track_ring_none_live),
      .ring_track_accept_valid  (cmd_stmu_job_valid & stmu_cmd_job_ready),
      .ring_track_accept_tag    (cmd_stmu_job.tag),
      .abort_set_valid          (abort_set_valid),
      .abort_set_index          (abort_set_index),
      .track_abort_oldest_valid (track_abort_oldest_valid),
      .track_abort_oldest_index (track_abort_oldest_index),
      .track_abort_clear_valid  (track_abort_clear_valid),
      .track_abort_clear_index  (track_abort_clear_index),
      .cmd_unit_drain           (cmd_unit_drain),
      .stmu_cmd_drained         (stmu_cmd_drained),
      .core_cmd_jobend_valid    (core_cmd_jobend_valid),
      .core_cmd_jobend_tag      (core_cmd_jobend_tag),
      .dma_cmd_wr_idle          (dma_cmd_wr_idle),
      .dma_cmd_err_valid        (dma_cmd_err_valid),
      .dma_cmd_err              (dma_cmd_err),
      .kvq_cmd_nonfinite        (kvq_cmd_nonfinite),
      .cmd_dma_wr_valid         (cmd_dma_wr_valid),
      .cmd_dma_wr_beat          (cmd_dma_wr_beat),
      .dma_cmd_wr_ready         (dma_cmd_wr_ready),
      .dma_cmd_bresp_valid      (dma_cmd_bresp_valid),
      .dma_cmd_bresp_error      (dma_cmd_bresp_error),
      .track_regs_record_written(track_regs_record_written),
      .track_record_error       (track_record_error),
      .track_regs_bus_error     (track_regs_bus_error),
      .track_regs_nonfinite     (track_regs_nonfinite),
      .track_regs_failed_valid  (track_regs_failed_valid),
      .track_regs_failed_tag    (track_regs_failed_tag),
      .track_regs_failed_record (track_regs_failed_record),
      .track_regs_failed_job_id (track_regs_failed_job_id)
  );

  // PENDING ABORTS
  // With no started descriptor waiting for its record, the window starts at the ring head
  assign track_abort_oldest = track_abort_oldest_valid ? track_abort_oldest_index : ring_regs_head;

  cit_cmd_abort #(
      .RING_INDEX_W(RING_INDEX_W)
  ) u_abort (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_abort_valid         (regs_abort_valid),
      .regs_abort_index         (regs_abort_index),
      .regs_ring_clear          (regs_ring_clear),
      .regs_ring_mask           (regs_ring_mask),
      .regs_ring_tail           (regs_ring_tail),
      .track_abort_oldest       (track_abort_oldest),
      .abort_set_valid          (abort_set_valid),
      .abort_set_index          (abort_set_index),
      .ring_abort_lookup_index  (ring_abort_lookup_index),
      .abort_ring_lookup_pending(abort_ring_lookup_pending),
      .track_abort_clear_valid  (track_abort_clear_valid),
      .track_abort_clear_index  (track_abort_clear_index)
  );

endmodule
