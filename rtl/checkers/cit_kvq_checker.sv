// Bound assertions for the quantizer.
module cit_kvq_checker
  import cit_pkg::*;
#(
    parameter int unsigned READ_LATENCY = GBUF_RD_LATENCY,
    parameter int unsigned DATA_DEPTH   = 48
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            stmu_kvq_work_valid,
    input kvq_work_t                       stmu_kvq_work,
    input logic                            kvq_stmu_work_ready,
    input logic                            kvq_stmu_done_valid,
    input kvq_done_t                       kvq_stmu_done,
    input logic                            dma_kvq_land_valid,
    // Only the landing address and a few work fields are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input gbuf_wr_req_t                    dma_kvq_land,
    input logic                            kvq_gbuf_rd_valid,
    input gbuf_rd_req_t                    kvq_gbuf_rd_req,
    input logic                            gbuf_kvq_rd_ready,
    input logic                            gbuf_kvq_rdata_valid,
    input logic                            kvq_gbuf_wr_valid,
    input gbuf_wr_req_t                    kvq_gbuf_wr_req,
    input logic                            gbuf_kvq_wr_ready,
    input logic                            kvq_gbuf_dec_valid,
    input slot_ref_t                       kvq_gbuf_dec,
    input logic                            gbuf_kvq_dec_ready,
    // Internal
    input logic                            main_valid,
    input kvq_work_t                       main_work,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            main_read_first,
    input logic         [READ_LATENCY-1:0] return_valid_q,
    input logic                            data_push,
    input logic                            write_push_valid,
    input logic                            write_push_ready,
    input logic                            scale_pending_q,
    input logic                            pack_push,
    input logic                            inverse_read,
    input logic                            word_valid,
    input logic                            word_is_v,
    input logic         [             4:0] inverse_address,
    input logic                            inverse_write,
    input logic         [             4:0] inverse_write_address,
    input logic                            prep_start,
    input logic                            prep_start_bank,
    input logic         [             1:0] bank_busy,
    input logic                            bank_release_valid,
    input logic                            bank_release,
    input logic         [             1:0] v_turn_count,
    input logic                            dec_push_valid,
    input slot_id_t                        dec_push_slot,
    input logic         [             7:0] data_stored,
    input logic                            turn_bank_write,
    input logic                            turn_bank_read,
    input logic                            store_half_write,
    input logic                            store_write_bank,
    input logic                            store_read,
    input logic                            store_read_bank,
    input logic                            dec_push_ready,
    // Abort drain
    input logic         [NUM_JOB_TAGS-1:0] cmd_unit_drain,
    input logic         [NUM_JOB_TAGS-1:0] kvq_stmu_drained,
    input job_tag_t                        write_tag,
    input logic                            write_held,
    input job_tag_t                        dec_tag
);

  localparam int unsigned STAGE_SEL_W = $clog2(NUM_STAGE_SLOTS);

  // disable iff reads the asynchronous reset, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */

  // HANDSHAKES
  cit_hs_checker #(
      .WIDTH($bits(kvq_work_t))
  ) u_work_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (stmu_kvq_work_valid),
      .ready  (kvq_stmu_work_ready),
      .payload(stmu_kvq_work)
  );

  cit_hs_checker #(
      .WIDTH($bits(gbuf_rd_req_t))
  ) u_read_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (kvq_gbuf_rd_valid),
      .ready  (gbuf_kvq_rd_ready),
      .payload(kvq_gbuf_rd_req)
  );

  cit_hs_checker #(
      .WIDTH($bits(gbuf_wr_req_t))
  ) u_write_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (kvq_gbuf_wr_valid),
      .ready  (gbuf_kvq_wr_ready),
      .payload(kvq_gbuf_wr_req)
  );

  cit_hs_checker #(
      .WIDTH($bits(slot_ref_t))
  ) u_dec_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (kvq_gbuf_dec_valid),
      .ready  (gbuf_kvq_dec_ready),
      .payload(kvq_gbuf_dec)
  );

  // INDEPENDENT LANDED COUNT
  logic [NUM_STAGE_SLOTS-1:0][10:0] landed_q;
  logic land_staging;
  logic [STAGE_SEL_W-1:0] land_slot;
  logic [STAGE_SEL_W-1:0] read_slot;
  gbuf_addr_t read_base;

  assign land_staging = dma_kvq_land.addr < gbuf_addr_t'(Q_BASE);
  assign land_slot = STAGE_SEL_W'(dma_kvq_land.addr >> $clog2(STAGE_SLOT_WORDS));
  assign read_slot = main_work.stage_slot[STAGE_SEL_W-1:0];
  assign read_base = slot_base(main_work.stage_slot);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landed_q <= '0;
    end else begin
      for (int slot = 0; slot < NUM_STAGE_SLOTS; slot++) begin
        if (kvq_gbuf_dec_valid && gbuf_kvq_dec_ready &&
            (kvq_gbuf_dec.slot == slot_id_t'(slot))) begin
          landed_q[slot] <= '0;
        end else if (dma_kvq_land_valid && land_staging && (land_slot == STAGE_SEL_W'(slot))) begin
          landed_q[slot] <= landed_q[slot] + 1'b1;
        end
      end
    end
  end

  // A work item reaches the quantizer before its DMA read is sent, so its staging slot must
  // show no beat of an earlier tile when the item is taken.
  a_work_on_cleared_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      stmu_kvq_work_valid && kvq_stmu_work_ready |->
      landed_q[stmu_kvq_work.stage_slot[STAGE_SEL_W-1:0]] == '0)
  else $error("work item taken on a staging slot with beats of an earlier tile");

  // Every beat of a staging tile lands before the slot's decrement is pushed, by a dropped item
  // as well as by one that has read its tile. The drop delay covers the one beat that the DMA
  // may still land after a drain has begun (Microarchitecture, Quantizer).
  logic [NUM_STAGE_SLOTS-1:0] slot_released_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_released_q <= '0;
    end else begin
      for (int slot = 0; slot < NUM_STAGE_SLOTS; slot++) begin
        if (dec_push_valid && (dec_push_slot == slot_id_t'(slot))) begin
          slot_released_q[slot] <= 1'b1;
        end else if (stmu_kvq_work_valid && kvq_stmu_work_ready &&
                     (stmu_kvq_work.stage_slot == slot_id_t'(slot))) begin
          slot_released_q[slot] <= 1'b0;
        end
      end
    end
  end

  a_no_land_after_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_kvq_land_valid && land_staging |-> !slot_released_q[land_slot])
  else $error("landing beat on a staging slot after its item was dropped or released");

  // STAGING READS
  a_read_after_landing :
  assert property (@(posedge clk) disable iff (!rst_n)
      kvq_gbuf_rd_valid && main_read_first |-> landed_q[read_slot] >= 11'(main_work.stage_beats))
  else $error("staging read before its beats landed");

  a_read_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      kvq_gbuf_rd_valid |-> main_valid &&
      (main_work.stage_slot < slot_id_t'(NUM_STAGE_SLOTS)) &&
      (kvq_gbuf_rd_req.addr >= read_base) &&
      (kvq_gbuf_rd_req.addr < read_base + gbuf_addr_t'(STAGE_SLOT_WORDS)))
  else $error("staging read outside the work's slot");

  a_return_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      gbuf_kvq_rdata_valid == return_valid_q[READ_LATENCY-1])
  else $error("read data valid does not match the request pipeline");

  a_write_not_staging :
  assert property (@(posedge clk) disable iff (!rst_n)
      kvq_gbuf_wr_valid |-> kvq_gbuf_wr_req.addr >= gbuf_addr_t'(Q_BASE))
  else $error("quantizer write into staging");

  // QUEUES NEVER OVERFLOW
  a_data_room :
  assert property (@(posedge clk) disable iff (!rst_n) data_push |-> data_stored < 8'(DATA_DEPTH))
  else $error("input queue overflow");

  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n) write_push_valid |-> write_push_ready)
  else $error("write FIFO overflow");

  a_dec_room :
  assert property (@(posedge clk) disable iff (!rst_n) dec_push_valid |-> dec_push_ready)
  else $error("release FIFO overflow");

  a_scale_word_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(scale_pending_q && pack_push))
  else $error("scale word and data word pushed together");

  // V SCALE STORES
  // The inverse and middle RAMs hold 3 KB, so they are read only for a V word that is taken.
  a_inverse_read_v_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      inverse_read |-> (word_valid && word_is_v))
  else $error("inverse and middle RAMs read without a V word taken");

  a_inverse_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(inverse_read && inverse_write && (inverse_address == inverse_write_address)))
  else $error("V inverse read while still being written");

  // The register files return X for a read of the word being written.
  a_turn_read_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(turn_bank_write && turn_bank_read))
  else $error("corner turn banks written during a lane read");

  a_store_read_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(store_half_write && store_read && (store_write_bank == store_read_bank)))
  else $error("V scale store written while its words are read");

  a_store_free_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) prep_start |-> !bank_busy[prep_start_bank])
  else $error("V scales started in a store that is held");

  a_store_held_at_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_release_valid |-> bank_busy[bank_release])
  else $error("V scale store released twice");

  a_one_v_in_turn :
  assert property (@(posedge clk) disable iff (!rst_n) v_turn_count <= 2'd1)
  else $error("two V items between their first read and the end of the corner turn");

  // ONE DONE PER WORK, IN ORDER
  // A done may still race the rise of its tag's drain, so while the tag drains its entries are
  // passed over only when they differ from the done. When the drain ends, every entry of the tag
  // is deleted, because none of them can produce a done any more and the next job of the tag may
  // repeat their kind and slot.
  kvq_done_t expected_q[$];
  logic [NUM_JOB_TAGS-1:0] drain_prev_q;
  logic [NUM_JOB_TAGS-1:0] drain_ended;

  assign drain_ended = drain_prev_q & ~cmd_unit_drain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_prev_q <= '0;
    end else begin
      drain_prev_q <= cmd_unit_drain;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_q.delete();
    end else begin
      // Entries of ended drains
      if (drain_ended != '0) begin
        for (int index = expected_q.size() - 1; index >= 0; index--) begin
          if (drain_ended[expected_q[index].tag]) begin
            expected_q.delete(index);
          end
        end
      end

      // Match the done
      if (kvq_stmu_done_valid) begin
        while (expected_q.size() != 0 && cmd_unit_drain[expected_q[0].tag] &&
               expected_q[0] != kvq_stmu_done) begin
          void'(expected_q.pop_front());
        end
        a_done_expected :
        assert (expected_q.size() != 0)
        else $error("done without an open work item");
        if (expected_q.size() != 0) begin
          a_done_order :
          assert (expected_q[0] == kvq_stmu_done)
          else $error("done out of work order");
          void'(expected_q.pop_front());
        end
      end

      // Record the work
      if (stmu_kvq_work_valid && kvq_stmu_work_ready) begin
        expected_q.push_back('{tag: stmu_kvq_work.tag, kind: stmu_kvq_work.kind,
                             dest_slot: stmu_kvq_work.dest_slot});
      end
    end
  end

  // The tile manager counts done messages per tag and clears a tag's count while it drains, so
  // a done must never follow a cycle in which its tag was draining.
  a_done_not_draining :
  assert property (@(posedge clk) disable iff (!rst_n)
      kvq_stmu_done_valid |-> !drain_prev_q[kvq_stmu_done.tag])
  else $error("done message of a draining tag");

  // ABORT DRAIN
  // A draining tag writes nothing, except a write already offered and stalled. Once the tag is
  // reported drained during its drain, nothing of it is written or decremented until the drain
  // ends.
  logic [NUM_JOB_TAGS-1:0] drained_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained_seen_q <= '0;
    end else begin
      drained_seen_q <= (drained_seen_q | (cmd_unit_drain & kvq_stmu_drained)) & cmd_unit_drain;
    end
  end

  a_drain_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      kvq_gbuf_wr_valid && cmd_unit_drain[write_tag] |-> write_held)
  else $error("write of a draining tag");

  a_drained_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      kvq_gbuf_wr_valid |-> !drained_seen_q[write_tag])
  else $error("write of a tag after it was reported drained");

  a_drained_no_dec :
  assert property (@(posedge clk) disable iff (!rst_n)
      kvq_gbuf_dec_valid |-> !drained_seen_q[dec_tag])
  else $error("staging decrement of a tag after it was reported drained");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind cit_kvq cit_kvq_checker #(
    .READ_LATENCY(READ_LATENCY),
    .DATA_DEPTH  (DATA_DEPTH)
) u_kvq_checker (
    .return_valid_q(u_read.return_valid_q),
    .write_push_valid(u_quant.u_pack.write_push_valid),
    .write_push_ready(u_quant.u_pack.write_push_ready),
    .scale_pending_q(u_quant.u_pack.scale_pending_q),
    .pack_push(u_quant.u_pack.pack_push),
    .inverse_write(u_vscale.inverse_write),
    .inverse_write_address(u_vscale.inverse_write_address),
    .bank_busy(u_work.bank_busy_q),
    .v_turn_count(u_read.v_turn_count_q),
    .dec_push_valid(u_work.dec_push_valid),
    .dec_push_ready(u_work.dec_push_ready),
    .dec_push_slot(u_work.dec_push.stage.slot),
    .data_stored(8'(u_match.u_data_queue.stored_q)),
    .turn_bank_write(u_write.u_turn.in_valid && u_write.u_turn.segment_complete),
    .turn_bank_read(u_write.u_turn.drain_issue && u_write.u_turn.drain_issue_lane),
    .store_half_write(u_vscale.half_write),
    .store_write_bank(u_vscale.result_tag.bank),
    .store_read(u_vscale.store_read),
    .store_read_bank(u_vscale.store_address[5]),
    .write_tag(u_write.write_item.tag),
    .write_held(u_write.hold_q),
    .dec_tag(u_work.dec_head.tag),
    .*
);
