// AXI4-Lite register file of the command processor.
module cit_cmd_regs
  import cit_pkg::*;
#(
    parameter bit HAS_STA = 1'b1,
    parameter bit HAS_SKIP = 1'b1,
    parameter bit HAS_INT8OUT = 1'b1,
    parameter int unsigned RING_INDEX_W = 12,
    parameter int unsigned IRQ_W = 4,
    parameter int unsigned ERR_W = 5
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite subordinate
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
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
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   irq,

    // Ring control
    output logic                         regs_ring_enable,
    output logic                         regs_ring_restart,
    output logic                         regs_ring_clear,
    output axi_addr_t                    regs_ring_base,
    output logic      [RING_INDEX_W-1:0] regs_ring_mask,
    output logic      [RING_INDEX_W-1:0] regs_ring_tail,
    output axi_addr_t                    regs_track_comp_base,
    output logic                         regs_abort_valid,
    output logic      [RING_INDEX_W-1:0] regs_abort_index,
    input  logic      [RING_INDEX_W-1:0] ring_regs_head,
    input  logic                         ring_regs_halted,
    input  logic                         ring_regs_draining,
    input  logic                         cmd_busy,

    // Events
    input logic ring_regs_fetch_error,
    input logic ring_regs_invalid,
    input logic ring_regs_halt,
    input logic track_regs_record_written,
    input logic track_record_error,
    input logic track_regs_bus_error,
    input logic track_regs_nonfinite,

    // Failed record capture
    input logic            track_regs_failed_valid,
    input job_tag_t        track_regs_failed_tag,
    input logic     [31:0] track_regs_failed_record,
    input logic     [31:0] track_regs_failed_job_id,

    // Performance inputs
    input logic [NUM_CORES-1:0] core_cmd_mac_active,
    input logic                 dma_cmd_rd_beat,
    input logic                 dma_cmd_wr_beat,

    output fp32_t cmd_core_zero_threshold
);

  localparam int unsigned WORD_ADDR_W = AXIL_ADDR_W - 2;
  localparam int unsigned RING_SIZE_W = 4;
  localparam int unsigned NUM_COUNTERS = 4;
  localparam int unsigned COUNTER_W = 64;
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam logic [RING_SIZE_W-1:0] RING_SIZE_MAX = RING_SIZE_W'(RING_INDEX_W);
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;

  // Failed-record window: entry t at FAILED_WINDOW + 8 * t
  localparam logic [AXIL_ADDR_W-1:0] REG_FAILED_WINDOW = 12'h080;
  localparam int unsigned FAILED_WINDOW_WORDS = 2 * NUM_JOB_TAGS;

  // Counter order in the packed arrays
  localparam int unsigned PERF_BUSY = 0;
  localparam int unsigned PERF_MAC = 1;
  localparam int unsigned PERF_RD = 2;
  localparam int unsigned PERF_WR = 3;

  localparam logic [NUM_COUNTERS-1:0][AXIL_ADDR_W-1:0] PERF_LO_OFFSET = {
    REG_PERF_WR_LO, REG_PERF_RD_LO, REG_PERF_MAC_LO, REG_PERF_BUSY_LO
  };
  localparam logic [NUM_COUNTERS-1:0][AXIL_ADDR_W-1:0] PERF_HI_OFFSET = {
    REG_PERF_WR_HI, REG_PERF_RD_HI, REG_PERF_MAC_HI, REG_PERF_BUSY_HI
  };

  localparam logic [31:0] BUILD_VALUE = {
    24'd0, 4'(NUM_JOB_TAGS), 1'b0, HAS_INT8OUT, HAS_SKIP, HAS_STA
  };

  // PORT ENABLE AFTER RESET
  logic ports_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ports_enable_q <= 1'b0;
    end else begin
      ports_enable_q <= 1'b1;
    end
  end

  // WRITE CHANNELS
  logic                   aw_full_q;
  logic [WORD_ADDR_W-1:0] aw_word_q;
  // verilator lint_off UNUSEDSIGNAL
  logic                   unused_byte_offset;
  // verilator lint_on UNUSEDSIGNAL
  logic                   w_full_q;
  logic [AXIL_DATA_W-1:0] w_data_q;
  logic [            3:0] w_strb_q;
  logic                   b_valid_q;
  logic                   aw_accept;
  logic                   w_accept;
  logic                   write_fire;

  assign s_axil_awready     = ports_enable_q & ~aw_full_q;
  assign s_axil_wready      = ports_enable_q & ~w_full_q;
  assign aw_accept          = s_axil_awvalid & s_axil_awready;
  assign w_accept           = s_axil_wvalid & s_axil_wready;
  assign write_fire         = aw_full_q & w_full_q & ~b_valid_q;

  // The byte offset inside a word is ignored on both channels
  assign unused_byte_offset = ^{s_axil_awaddr[1:0], s_axil_araddr[1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_full_q <= 1'b0;
      w_full_q  <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      if (aw_accept) begin
        aw_full_q <= 1'b1;
      end else if (write_fire) begin
        aw_full_q <= 1'b0;
      end
      if (w_accept) begin
        w_full_q <= 1'b1;
      end else if (write_fire) begin
        w_full_q <= 1'b0;
      end
      if (write_fire) begin
        b_valid_q <= 1'b1;
      end else if (s_axil_bready) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_accept) begin
      aw_word_q <= s_axil_awaddr[AXIL_ADDR_W-1:2];
    end
    if (w_accept) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
  end

  assign s_axil_bvalid = b_valid_q;
  assign s_axil_bresp  = AXI_RESP_OKAY;

  // WRITE DECODE
  logic [AXIL_DATA_W-1:0] write_mask;
  logic [AXIL_DATA_W-1:0] write_ones;

  assign write_mask = {{8{w_strb_q[3]}}, {8{w_strb_q[2]}}, {8{w_strb_q[1]}}, {8{w_strb_q[0]}}};
  assign write_ones = w_data_q & write_mask;

  // Byte-strobe merge of a write into a register value
  function automatic logic [31:0] merge_write(logic [31:0] old_value, logic [31:0] mask,
                                              logic [31:0] ones);
    return (old_value & ~mask) | ones;
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old_value);
    return merge_write(old_value, write_mask, write_ones);
  endfunction

  function automatic logic word_is(logic [WORD_ADDR_W-1:0] word, logic [AXIL_ADDR_W-1:0] offset);
    return word == WORD_ADDR_W'(offset >> 2);
  endfunction

  logic write_ctrl;
  logic write_ring_base_lo;
  logic write_ring_base_hi;
  logic write_ring_size;
  logic write_ring_tail;
  logic write_comp_base_lo;
  logic write_comp_base_hi;
  logic write_irq_status;
  logic write_irq_enable;
  logic write_err_status;
  logic write_failed_record;
  logic write_abort;
  logic [NUM_JOB_TAGS-1:0] write_failed_entry;

  assign write_ctrl          = write_fire & word_is(aw_word_q, REG_CTRL);
  assign write_ring_base_lo  = write_fire & word_is(aw_word_q, REG_RING_BASE_LO);
  assign write_ring_base_hi  = write_fire & word_is(aw_word_q, REG_RING_BASE_HI);
  assign write_ring_size     = write_fire & word_is(aw_word_q, REG_RING_SIZE);
  assign write_ring_tail     = write_fire & word_is(aw_word_q, REG_RING_TAIL);
  assign write_comp_base_lo  = write_fire & word_is(aw_word_q, REG_COMP_BASE_LO);
  assign write_comp_base_hi  = write_fire & word_is(aw_word_q, REG_COMP_BASE_HI);
  assign write_irq_status    = write_fire & word_is(aw_word_q, REG_IRQ_STATUS);
  assign write_irq_enable    = write_fire & word_is(aw_word_q, REG_IRQ_ENABLE);
  assign write_err_status    = write_fire & word_is(aw_word_q, REG_ERR_STATUS);
  assign write_failed_record = write_fire & word_is(aw_word_q, REG_FAILED_RECORD);
  assign write_abort         = write_fire & word_is(aw_word_q, REG_ABORT);

  always_comb begin
    for (int t = 0; t < NUM_JOB_TAGS; t++) begin
      write_failed_entry[t] = write_fire &
          word_is(aw_word_q, REG_FAILED_WINDOW + AXIL_ADDR_W'(8 * t));
    end
  end

  // CONTROL AND RING REGISTERS
  logic                    enable_q;
  logic [            31:0] ring_base_lo_q;
  logic [             7:0] ring_base_hi_q;
  logic [ RING_SIZE_W-1:0] ring_size_q;
  logic [RING_INDEX_W-1:0] ring_mask_q;
  logic [RING_INDEX_W-1:0] ring_tail_q;
  logic [            31:0] comp_base_lo_q;
  logic [             7:0] comp_base_hi_q;
  logic                    ring_idle;
  logic [ RING_SIZE_W-1:0] ring_size_written;
  logic [ RING_SIZE_W-1:0] ring_size_clamped;
  logic [RING_INDEX_W-1:0] ring_mask_written;
  logic [RING_INDEX_W-1:0] ring_tail_written;

  assign ring_idle = ~cmd_busy & ~ring_regs_draining & (ring_regs_head == ring_tail_q);
  assign ring_size_written = w_strb_q[0] ? w_data_q[RING_SIZE_W-1:0] : ring_size_q;
  assign ring_tail_written = RING_INDEX_W'(merge_write(32'(ring_tail_q), write_mask, write_ones));
  assign ring_size_clamped = (ring_size_written > RING_SIZE_MAX) ? RING_SIZE_MAX : ring_size_written;

  always_comb begin
    for (int i = 0; i < RING_INDEX_W; i++) begin
      ring_mask_written[i] = (RING_SIZE_W'(i) < ring_size_clamped);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q       <= 1'b0;
      ring_base_lo_q <= '0;
      ring_base_hi_q <= '0;
      ring_size_q    <= '0;
      ring_mask_q    <= '0;
      ring_tail_q    <= '0;
      comp_base_lo_q <= '0;
      comp_base_hi_q <= '0;
    end else begin
      if (write_ctrl && w_strb_q[0]) begin
        enable_q <= w_data_q[0];
      end
      if (write_ring_base_lo) begin
        ring_base_lo_q <= merge(ring_base_lo_q) & 32'hFFFF_FFC0;
      end
      if (write_ring_base_hi && w_strb_q[0]) begin
        ring_base_hi_q <= w_data_q[7:0];
      end

      // A size change empties the ring, so it is taken only while idle
      if (write_ring_size && w_strb_q[0] && ring_idle) begin
        ring_size_q <= ring_size_clamped;
        ring_mask_q <= ring_mask_written;
        ring_tail_q <= '0;
      end else if (write_ring_tail) begin
        ring_tail_q <= ring_tail_written & ring_mask_q;
      end

      if (write_comp_base_lo) begin
        comp_base_lo_q <= merge(comp_base_lo_q) & 32'hFFFF_FFE0;
      end
      if (write_comp_base_hi && w_strb_q[0]) begin
        comp_base_hi_q <= w_data_q[7:0];
      end
    end
  end

  assign regs_ring_enable     = enable_q;
  // The clear lands with the tail reset, so no fetch starts from the old pointers
  assign regs_ring_restart    = write_ctrl & w_strb_q[0] & w_data_q[1];
  assign regs_ring_clear      = write_ring_size & w_strb_q[0] & ring_idle;
  assign regs_ring_base       = {ring_base_hi_q, ring_base_lo_q};
  assign regs_ring_mask       = ring_mask_q;
  assign regs_ring_tail       = ring_tail_q;
  assign regs_track_comp_base = {comp_base_hi_q, comp_base_lo_q};

  // ABORT
  // Write-only; a byte whose strobe is low contributes zeros to the index
  assign regs_abort_valid     = write_abort;
  assign regs_abort_index     = write_ones[RING_INDEX_W-1:0];

  // INTERRUPT AND ERROR STATUS
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_status_d;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;
  logic [IRQ_W-1:0] irq_enable_q;
  logic [IRQ_W-1:0] irq_enable_d;
  logic [ERR_W-1:0] err_status_q;
  logic [ERR_W-1:0] err_set;
  logic [ERR_W-1:0] err_clear;
  logic             irq_q;

  assign irq_set = {
    track_regs_bus_error, ring_regs_invalid, ring_regs_halt, track_regs_record_written
  };
  assign err_set = {
    track_regs_nonfinite,
    track_regs_bus_error,
    ring_regs_invalid,
    track_record_error,
    ring_regs_fetch_error
  };
  assign irq_clear = write_irq_status ? write_ones[IRQ_W-1:0] : '0;
  assign err_clear = write_err_status ? write_ones[ERR_W-1:0] : '0;

  // A set in the cycle of a W1C write wins
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_set;
  assign irq_enable_d = write_irq_enable ?
      (irq_enable_q & ~write_mask[IRQ_W-1:0]) | write_ones[IRQ_W-1:0] : irq_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      err_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      err_status_q <= (err_status_q & ~err_clear) | err_set;
      irq_q        <= |(irq_status_d & irq_enable_d);
    end
  end

  assign irq = irq_q;

  // ZERO THRESHOLD
  fp32_t zero_threshold_q;

  if (HAS_SKIP) begin : g_threshold
    logic write_zero_threshold;

    assign write_zero_threshold = write_fire & word_is(aw_word_q, REG_ZERO_THRESHOLD);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        zero_threshold_q <= ZERO_THRESHOLD_DEFAULT;
      end else if (write_zero_threshold) begin
        zero_threshold_q <= merge(zero_threshold_q);
      end
    end
  end else begin : g_no_threshold
    assign zero_threshold_q = FP32_ZERO;
  end

  assign cmd_core_zero_threshold = zero_threshold_q;

  // FAILED RECORDS
  // Bit 0 of every failed-record register is W1C; a capture in the same cycle wins.
  logic [            31:0]       failed_last_record_q;
  logic [            31:0]       failed_last_job_id_q;
  logic [NUM_JOB_TAGS-1:0][31:0] failed_record_q;
  logic [NUM_JOB_TAGS-1:0][31:0] failed_job_id_q;
  logic                          failed_clear_valid;

  assign failed_clear_valid = w_strb_q[0] & w_data_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_last_record_q <= '0;
      failed_last_job_id_q <= '0;
      failed_record_q      <= '0;
      failed_job_id_q      <= '0;
    end else begin
      if (track_regs_failed_valid) begin
        failed_last_record_q <= track_regs_failed_record;
        failed_last_job_id_q <= track_regs_failed_job_id;
      end else if (write_failed_record && failed_clear_valid) begin
        failed_last_record_q[0] <= 1'b0;
      end
      for (int t = 0; t < NUM_JOB_TAGS; t++) begin
        if (track_regs_failed_valid && (track_regs_failed_tag == job_tag_t'(t))) begin
          failed_record_q[t] <= track_regs_failed_record;
          failed_job_id_q[t] <= track_regs_failed_job_id;
        end else if (write_failed_entry[t] && failed_clear_valid) begin
          failed_record_q[t][0] <= 1'b0;
        end
      end
    end
  end

  // PERFORMANCE COUNTERS
  logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] perf_count_q;
  logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] perf_step;
  logic [NUM_COUNTERS-1:0][         31:0] perf_hi_q;

  logic [NUM_CORES-1:0] core_regs_mac_active_q;

  // The MAC-active bits come straight from the cores, so they are registered before the count
  // and its 64-bit add. PERF_MAC lags the cores by one cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_regs_mac_active_q <= '0;
    end else begin
      core_regs_mac_active_q <= core_cmd_mac_active;
    end
  end

  assign perf_step[PERF_BUSY] = COUNTER_W'(cmd_busy);
  assign perf_step[PERF_MAC]  = COUNTER_W'($countones(core_regs_mac_active_q));
  assign perf_step[PERF_RD]   = COUNTER_W'(dma_cmd_rd_beat) << BEAT_SHIFT;
  assign perf_step[PERF_WR]   = COUNTER_W'(dma_cmd_wr_beat) << BEAT_SHIFT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perf_count_q <= '0;
    end else begin
      for (int k = 0; k < NUM_COUNTERS; k++) begin
        if (perf_step[k] != '0) begin
          perf_count_q[k] <= perf_count_q[k] + perf_step[k];
        end
      end
    end
  end

  // READ CHANNEL
  logic                    ar_full_q;
  logic [ WORD_ADDR_W-1:0] ar_word_q;
  logic                    r_valid_q;
  logic [ AXIL_DATA_W-1:0] r_data_q;
  logic [ AXIL_DATA_W-1:0] read_value;
  logic                    ar_accept;
  logic                    read_fire;
  logic [ AXIL_ADDR_W-1:0] read_offset;
  logic [ AXIL_ADDR_W-1:0] window_offset;
  logic [NUM_COUNTERS-1:0] perf_lo_read;
  logic [NUM_COUNTERS-1:0] perf_hi_read;

  assign s_axil_arready = ports_enable_q & ~ar_full_q & ~r_valid_q;
  assign ar_accept      = s_axil_arvalid & s_axil_arready;
  assign read_fire      = ar_full_q;
  assign read_offset    = {ar_word_q, 2'b00};
  assign window_offset  = read_offset - REG_FAILED_WINDOW;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_full_q <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      if (ar_accept) begin
        ar_full_q <= 1'b1;
      end else if (read_fire) begin
        ar_full_q <= 1'b0;
      end
      if (read_fire) begin
        r_valid_q <= 1'b1;
      end else if (s_axil_rready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      perf_lo_read[k] = (read_offset == PERF_LO_OFFSET[k]);
      perf_hi_read[k] = (read_offset == PERF_HI_OFFSET[k]);
    end
  end

  always_comb begin
    read_value = '0;
    case (read_offset)
      REG_ID:             read_value = CIT_ID_VALUE;
      REG_BUILD:          read_value = BUILD_VALUE;
      REG_CTRL:           read_value = {31'd0, enable_q};
      REG_STATUS:         read_value = {29'd0, ring_regs_draining, ring_regs_halted, cmd_busy};
      REG_RING_BASE_LO:   read_value = ring_base_lo_q;
      REG_RING_BASE_HI:   read_value = {24'd0, ring_base_hi_q};
      REG_RING_SIZE:      read_value = {28'd0, ring_size_q};
      REG_RING_HEAD:      read_value = {20'd0, ring_regs_head};
      REG_RING_TAIL:      read_value = {20'd0, ring_tail_q};
      REG_COMP_BASE_LO:   read_value = comp_base_lo_q;
      REG_COMP_BASE_HI:   read_value = {24'd0, comp_base_hi_q};
      REG_IRQ_STATUS:     read_value = {{(32 - IRQ_W) {1'b0}}, irq_status_q};
      REG_IRQ_ENABLE:     read_value = {{(32 - IRQ_W) {1'b0}}, irq_enable_q};
      REG_ERR_STATUS:     read_value = {{(32 - ERR_W) {1'b0}}, err_status_q};
      REG_ZERO_THRESHOLD: read_value = zero_threshold_q;
      REG_FAILED_RECORD:  read_value = failed_last_record_q;
      REG_FAILED_JOB_ID:  read_value = failed_last_job_id_q;
      default: begin
        for (int k = 0; k < NUM_COUNTERS; k++) begin
          if (perf_lo_read[k]) begin
            read_value = perf_count_q[k][31:0];
          end
          if (perf_hi_read[k]) begin
            read_value = perf_hi_q[k];
          end
        end
        if (window_offset < AXIL_ADDR_W'(4 * FAILED_WINDOW_WORDS)) begin
          read_value = window_offset[2] ? failed_job_id_q[window_offset[3+:JOB_TAG_W]] :
              failed_record_q[window_offset[3+:JOB_TAG_W]];
        end
      end
    endcase
  end

  // A LO read captures HI in the same cycle, so the pair is one snapshot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perf_hi_q <= '0;
    end else begin
      for (int k = 0; k < NUM_COUNTERS; k++) begin
        if (read_fire && perf_lo_read[k]) begin
          perf_hi_q[k] <= perf_count_q[k][63:32];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_accept) begin
      ar_word_q <= s_axil_araddr[AXIL_ADDR_W-1:2];
    end
    if (read_fire) begin
      r_data_q <= read_value;
    end
  end

  assign s_axil_rvalid = r_valid_q;
  assign s_axil_rdata  = r_data_q;
  assign s_axil_rresp  = AXI_RESP_OKAY;

endmodule
