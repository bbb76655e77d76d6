// Write engine: per-burst arbitration of the write clients, AW and W issue, write trackers.
module cit_dma_wr
  import cit_pkg::*;
  import cit_dma_pkg::*;
(
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    // write clients
    input  logic         [      NUM_CORES-1:0]                     core_dma_wr_valid,
    input  dma_wr_beat_t [      NUM_CORES-1:0]                     core_dma_wr_beat,
    output logic         [      NUM_CORES-1:0]                     dma_core_wr_ready,
    input  logic                                                   cmd_dma_wr_valid,
    input  dma_wr_beat_t                                           cmd_dma_wr_beat,
    output logic                                                   dma_cmd_wr_ready,
    // AXI write channels
    output logic                                                   m_axi_awvalid,
    input  logic                                                   m_axi_awready,
    output logic         [       AXI_ID_W-1:0]                     m_axi_awid,
    output logic         [     AXI_ADDR_W-1:0]                     m_axi_awaddr,
    output logic         [                7:0]                     m_axi_awlen,
    output logic                                                   m_axi_wvalid,
    input  logic                                                   m_axi_wready,
    output logic         [     AXI_DATA_W-1:0]                     m_axi_wdata,
    output logic                                                   m_axi_wlast,
    input  logic                                                   m_axi_bvalid,
    output logic                                                   m_axi_bready,
    input  logic         [                1:0]                     m_axi_bresp,
    // The upper ID bits are zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [       AXI_ID_W-1:0]                     m_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    // completion of cit_cmd writes
    output logic                                                   dma_cmd_bresp_valid,
    output logic                                                   dma_cmd_bresp_error,
    // status
    output logic         [   NUM_JOB_TAGS-1:0]                     wr_idle,
    output logic         [   NUM_JOB_TAGS-1:0][WR_TAG_COUNT_W-1:0] wr_tag_count,
    output logic         [   NUM_JOB_TAGS-1:0]                     wr_tag_dec,
    output logic                                                   wr_err_valid,
    output job_tag_t                                               wr_err_tag,
    output logic                                                   wr_beat,
    output logic         [DMA_WR_TRACKERS-1:0]                     wr_entry_valid
);

  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef logic [WR_ID_W-1:0] wr_id_t;
  typedef logic [WR_CLIENT_W-1:0] client_t;
  typedef logic [WR_TAG_COUNT_W-1:0] tag_count_t;

  logic ports_enabled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ports_enabled_q <= 1'b0;
    end else begin
      ports_enabled_q <= 1'b1;
    end
  end

  // Queue and pool occupancy is not used
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [ QUEUE_COUNT_W-1:0] aw_count;
  logic         [ QUEUE_COUNT_W-1:0] w_count;
  logic         [         WR_ID_W:0] id_free_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // CLIENT SELECT
  logic         [NUM_WR_CLIENTS-1:0] client_valid;
  dma_wr_beat_t [NUM_WR_CLIENTS-1:0] client_beat;
  logic         [NUM_WR_CLIENTS-1:0] client_ready;

  assign client_valid = {cmd_dma_wr_valid, core_dma_wr_valid};
  assign client_beat = {cmd_dma_wr_beat, core_dma_wr_beat};
  assign dma_core_wr_ready = client_ready[NUM_CORES-1:0];
  assign dma_cmd_wr_ready = client_ready[CMD_WR_CLIENT];

  logic         grant_valid_q;
  client_t      grant_q;
  logic         in_burst_q;
  beat_index_t  beat_count_q;
  beat_index_t  burst_len_q;
  logic         cmd_busy_q;
  // Bursts end by beat count, so the client's last flag is not used
  /* verilator lint_off UNUSEDSIGNAL */
  dma_wr_beat_t grant_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         grant_beat_valid;
  beat_index_t  burst_len;
  beat_index_t  beat_index;
  logic         beat_final;
  logic         can_take;
  logic         take;
  logic         first_take;
  logic         grant_is_cmd;

  logic         aw_push_ready;
  logic         w_push_ready;
  logic         id_alloc_valid;
  wr_id_t       id_alloc;

  assign grant_beat = client_beat[grant_q];
  assign grant_beat_valid = client_valid[grant_q];
  assign grant_is_cmd = grant_q == client_t'(CMD_WR_CLIENT);
  assign burst_len = in_burst_q ? burst_len_q : beat_index_t'(grant_beat.beats - 4'd1);
  assign beat_index = in_burst_q ? beat_count_q : '0;
  assign beat_final = beat_index == burst_len;
  assign can_take = ports_enabled_q && grant_valid_q && w_push_ready &&
      (in_burst_q || (aw_push_ready && id_alloc_valid));
  assign take = can_take && grant_beat_valid;
  assign first_take = take && !in_burst_q;

  always_comb begin
    client_ready = '0;
    client_ready[grant_q] = can_take;
  end

  // ROUND ROBIN PER BURST
  // The next grant is chosen in the cycle the final beat is taken, so bursts follow back to back.
  client_t                      rr_last_q;
  logic    [NUM_WR_CLIENTS-1:0] client_eligible;
  logic                         pick_valid;
  client_t                      pick;
  logic                         regrant;

  always_comb begin
    client_eligible = client_valid;
    if (cmd_busy_q || (take && grant_is_cmd)) begin
      client_eligible[CMD_WR_CLIENT] = 1'b0;
    end
    pick_valid = 1'b0;
    pick       = '0;
    for (int unsigned offset = 1; offset <= NUM_WR_CLIENTS; offset++) begin
      int unsigned candidate;
      candidate = 32'(rr_last_q) + offset;
      if (candidate >= NUM_WR_CLIENTS) begin
        candidate = candidate - NUM_WR_CLIENTS;
      end
      if (!pick_valid && client_eligible[candidate]) begin
        pick_valid = 1'b1;
        pick       = client_t'(candidate);
      end
    end
  end

  // A grant whose client has no first beat is dropped, because the pick in the final-beat cycle
  // may have seen the beat that was being taken.
  assign regrant = !grant_valid_q || (take && beat_final) || (!in_burst_q && !grant_beat_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid_q <= 1'b0;
      grant_q       <= '0;
      rr_last_q     <= client_t'(NUM_WR_CLIENTS - 1);
      in_burst_q    <= 1'b0;
      beat_count_q  <= '0;
      burst_len_q   <= '0;
    end else begin
      if (regrant && ports_enabled_q) begin
        grant_valid_q <= pick_valid;
        if (pick_valid) begin
          grant_q   <= pick;
          rr_last_q <= pick;
        end
      end
      if (take) begin
        in_burst_q   <= !beat_final;
        beat_count_q <= beat_index + beat_index_t'(1);
        burst_len_q  <= burst_len;
      end
    end
  end

  // AW AND W QUEUES
  wr_aw_t aw_push;
  wr_aw_t aw_head;
  wr_w_t  w_push;
  wr_w_t  w_head;
  logic   id_release;
  wr_id_t id_release_id;

  assign aw_push.id   = id_alloc;
  assign aw_push.addr = grant_beat.addr;
  assign aw_push.len  = burst_len;
  assign w_push.last  = beat_final;
  assign w_push.data  = grant_beat.data;

  cit_dma_freelist #(
      .DEPTH(DMA_WR_TRACKERS)
  ) u_id_pool (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc        (first_take),
      .alloc_valid  (id_alloc_valid),
      .alloc_id     (id_alloc),
      .release_valid(id_release),
      .release_id   (id_release_id),
      .count        (id_free_count)
  );

  cit_fifo #(
      .WIDTH($bits(wr_aw_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_aw_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(first_take),
      .push_ready(aw_push_ready),
      .push_data (aw_push),
      .pop_valid (m_axi_awvalid),
      .pop_ready (m_axi_awready),
      .pop_data  (aw_head),
      .count     (aw_count)
  );

  cit_fifo #(
      .WIDTH($bits(wr_w_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_w_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(take),
      .push_ready(w_push_ready),
      .push_data (w_push),
      .pop_valid (m_axi_wvalid),
      .pop_ready (m_axi_wready),
      .pop_data  (w_head),
      .count     (w_count)
  );

  assign m_axi_awid   = AXI_ID_W'(aw_head.id);
  assign m_axi_awaddr = aw_head.addr;
  assign m_axi_awlen  = 8'(aw_head.len);
  assign m_axi_wdata  = w_head.data;
  assign m_axi_wlast  = m_axi_wvalid && w_head.last;
  assign wr_beat      = m_axi_wvalid && m_axi_wready;

  // WRITE TRACKERS
  wr_entry_t                       entries_q      [DMA_WR_TRACKERS];
  logic      [DMA_WR_TRACKERS-1:0] entry_valid_q;
  wr_id_t                          response_id;
  wr_entry_t                       response_entry;
  logic                            response_fire;

  assign m_axi_bready   = ports_enabled_q;
  assign response_fire  = m_axi_bvalid && m_axi_bready;
  assign response_id    = wr_id_t'(m_axi_bid);
  assign response_entry = entries_q[response_id];
  assign id_release     = response_fire;
  assign id_release_id  = response_id;
  assign wr_entry_valid = entry_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
      cmd_busy_q    <= 1'b0;
    end else begin
      if (response_fire) begin
        entry_valid_q[response_id] <= 1'b0;
      end
      if (first_take) begin
        entry_valid_q[id_alloc] <= 1'b1;
      end
      if (first_take && grant_is_cmd) begin
        cmd_busy_q <= 1'b1;
      end else if (response_fire && response_entry.is_cmd) begin
        cmd_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (first_take) begin
      entries_q[id_alloc].is_cmd <= grant_is_cmd;
      entries_q[id_alloc].tag    <= grant_beat.tag;
    end
  end

  // CMD RESPONSES
  // Only one cit_cmd write is outstanding, so its responses stay in order.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_cmd_bresp_valid <= 1'b0;
      dma_cmd_bresp_error <= 1'b0;
    end else begin
      dma_cmd_bresp_valid <= response_fire && response_entry.is_cmd;
      dma_cmd_bresp_error <= m_axi_bresp != AXI_RESP_OKAY;
    end
  end

  // OUTSTANDING WRITES PER TAG
  tag_count_t [NUM_JOB_TAGS-1:0] tag_count_q;
  logic       [NUM_JOB_TAGS-1:0] tag_inc;

  always_comb begin
    for (int unsigned tag = 0; tag < NUM_JOB_TAGS; tag++) begin
      tag_inc[tag] = first_take && !grant_is_cmd && grant_beat.tag == job_tag_t'(tag);
      wr_tag_dec[tag] = response_fire && !response_entry.is_cmd &&
          response_entry.tag == job_tag_t'(tag);
      wr_idle[tag] = tag_count_q[tag] == '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_count_q <= '0;
    end else begin
      for (int unsigned tag = 0; tag < NUM_JOB_TAGS; tag++) begin
        tag_count_q[tag] <= tag_count_q[tag] + tag_count_t'(tag_inc[tag]) -
            tag_count_t'(wr_tag_dec[tag]);
      end
    end
  end

  assign wr_tag_count = tag_count_q;
  assign wr_err_valid = response_fire && !response_entry.is_cmd && m_axi_bresp != AXI_RESP_OKAY;
  assign wr_err_tag   = response_entry.tag;

endmodule
