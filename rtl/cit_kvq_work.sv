// Quantizer work queue, landing snoop, V preparation start, drops by job tag and staging release.
module cit_kvq_work
  import cit_pkg::*;
  import cit_kvq_pkg::*;
(
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    // Work from the STMU
    input  logic                                                        stmu_kvq_work_valid,
    input  kvq_work_t                                                   stmu_kvq_work,
    output logic                                                        kvq_stmu_work_ready,
    // Landing snoop
    input  logic                                                        dma_kvq_land_valid,
    input  gbuf_wr_req_t                                                dma_kvq_land,
    output logic            [NUM_STAGE_SLOTS-1:0][KVQ_BEAT_COUNT_W-1:0] landed_count,
    input  logic            [KVQ_STAGE_SEL_W-1:0]                       bound_slot,
    input  logic            [                2:0]                       bound_block,
    output kvq_bound_t      [                1:0][                15:0] bound_pair,
    // V scale preparation
    output logic                                                        prep_start,
    output logic                                                        prep_start_bank,
    input  logic                                                        vscale_busy,
    input  logic                                                        bank_release_valid,
    input  logic                                                        bank_release,
    // Item waiting for the read sequencer
    output logic                                                        prep_valid,
    output kvq_work_t                                                   prep_work,
    output logic                                                        prep_bank,
    input  logic                                                        prep_take,
    // Read sequencer state; drops read a few fields of the main item
    input  logic                                                        main_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  kvq_work_t                                                   main_work,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                        main_bank,
    input  logic                                                        main_read_first,
    input  logic                                                        read_handshake,
    output logic                                                        main_drop,
    output logic                                                        dec_room,
    // Staging release of an item after its last word
    input  logic                                                        item_dec_valid,
    input  kvq_dec_entry_t                                              item_dec,
    output logic                                                        kvq_gbuf_dec_valid,
    output slot_ref_t                                                   kvq_gbuf_dec,
    input  logic                                                        gbuf_kvq_dec_ready,
    // Issued items
    input  kvq_item_table_t                                             item_table,
    input  kvq_seq_t                                                    issue_seq,
    input  kvq_seq_t                                                    done_seq,
    // Abort drain by job tag
    input  logic            [   NUM_JOB_TAGS-1:0]                       cmd_unit_drain,
    output logic            [   NUM_JOB_TAGS-1:0]                       kvq_stmu_drained
);

  localparam int unsigned WORK_DEPTH = 4;
  localparam int unsigned DEC_DEPTH = 4;
  localparam int unsigned WORK_COUNT_W = $clog2(WORK_DEPTH + 1);
  localparam int unsigned DEC_COUNT_W = $clog2(DEC_DEPTH + 1);
  // Last landing of a draining tag (five cycles per core of the crossbar), then its capture
  localparam int unsigned DROP_DELAY = 5 * (NUM_CORES + 1) + 2;
  localparam int unsigned DROP_AGE_W = $clog2(DROP_DELAY + 1);

  typedef enum logic [1:0] {
    PREP_IDLE,
    PREP_WAIT,
    PREP_READY
  } prep_state_e;

  // WORK QUEUE
  logic work_pop_valid;
  logic work_pop_ready;
  kvq_work_t work_head;
  // Fill levels are for the bound checker; credits bound the queues.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WORK_COUNT_W-1:0] work_count;
  logic [DEC_COUNT_W-1:0] dec_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cit_fifo #(
      .WIDTH($bits(kvq_work_t)),
      .DEPTH(WORK_DEPTH)
  ) u_work_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(stmu_kvq_work_valid),
      .push_ready(kvq_stmu_work_ready),
      .push_data (stmu_kvq_work),
      .pop_valid (work_pop_valid),
      .pop_ready (work_pop_ready),
      .pop_data  (work_head),
      .count     (work_count)
  );

  // LANDING SNOOP
  logic dec_handshake;
  kvq_dec_entry_t dec_head;

  assign dec_handshake = kvq_gbuf_dec_valid && gbuf_kvq_dec_ready;

  cit_kvq_land #(
      .BEAT_COUNT_W(KVQ_BEAT_COUNT_W)
  ) u_land (
      .clk               (clk),
      .rst_n             (rst_n),
      .dma_kvq_land_valid(dma_kvq_land_valid),
      .dma_kvq_land      (dma_kvq_land),
      .clear_valid       (dec_handshake),
      .clear_slot        (dec_head.stage.slot[KVQ_STAGE_SEL_W-1:0]),
      .landed_count      (landed_count),
      .bound_slot        (bound_slot),
      .bound_block       (bound_block),
      .bound_pair        (bound_pair)
  );

  // DRAIN AGE
  logic [NUM_JOB_TAGS-1:0][DROP_AGE_W-1:0] drain_age_q;
  logic [NUM_JOB_TAGS-1:0]                 drop_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_age_q <= '0;
    end else begin
      for (int t = 0; t < NUM_JOB_TAGS; t++) begin
        if (!cmd_unit_drain[t]) begin
          drain_age_q[t] <= '0;
        end else if (drain_age_q[t] != DROP_AGE_W'(DROP_DELAY)) begin
          drain_age_q[t] <= drain_age_q[t] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_JOB_TAGS; t++) begin
      drop_ready[t] = cmd_unit_drain[t] && (drain_age_q[t] == DROP_AGE_W'(DROP_DELAY));
    end
  end

  // PREPARATION STAGE
  // A V item starts its scales once its tile has landed and a scale store is free, and moves
  // on at once; its words wait in the input queue for their inverse entries.
  prep_state_e prep_state_q;
  logic prep_landed;
  logic prep_drop;
  logic [KVQ_V_BANKS-1:0] bank_busy_q;
  logic free_bank;

  assign free_bank = bank_busy_q[0];
  assign prep_landed = landed_count[prep_work.stage_slot[KVQ_STAGE_SEL_W-1:0]] >=
      prep_work.stage_beats;
  assign prep_start = (prep_state_q == PREP_WAIT) && prep_landed && !vscale_busy &&
      !bank_busy_q[free_bank] && !cmd_unit_drain[prep_work.tag];
  assign prep_start_bank = free_bank;
  assign prep_valid = (prep_state_q == PREP_READY) && !cmd_unit_drain[prep_work.tag];
  assign work_pop_ready = prep_state_q == PREP_IDLE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_state_q <= PREP_IDLE;
    end else begin
      case (prep_state_q)
        PREP_IDLE: begin
          if (work_pop_valid) begin
            prep_state_q <= (work_head.kind == KVQ_V) ? PREP_WAIT : PREP_READY;
          end
        end
        PREP_WAIT: begin
          if (prep_drop) begin
            prep_state_q <= PREP_IDLE;
          end else if (prep_start) begin
            prep_state_q <= PREP_READY;
          end
        end
        default: begin
          if (prep_take || prep_drop) begin
            prep_state_q <= PREP_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (work_pop_valid && work_pop_ready) begin
      prep_work <= work_head;
    end
    if (prep_start) begin
      prep_bank <= free_bank;
    end
  end

  // SCALE STORES
  // A store is held from the start of its item's scales until the corner turn has read its
  // scale words. A dropped V item that holds a store is never drained, so the drop frees it.
  logic prep_drop_release;
  logic main_drop_release;

  assign prep_drop_release = prep_drop && (prep_state_q == PREP_READY) && (prep_work.kind == KVQ_V);
  assign main_drop_release = main_drop && (main_work.kind == KVQ_V);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_busy_q <= '0;
    end else begin
      for (int bank = 0; bank < KVQ_V_BANKS; bank++) begin
        if (prep_start && (free_bank == 1'(bank))) begin
          bank_busy_q[bank] <= 1'b1;
        end else if ((bank_release_valid && (bank_release == 1'(bank))) ||
                     (prep_drop_release && (prep_bank == 1'(bank))) ||
                     (main_drop_release && (main_bank == 1'(bank)))) begin
          bank_busy_q[bank] <= 1'b0;
        end
      end
    end
  end

  // DROPS
  // Work of a draining tag that has issued no read is dropped and its staging slot is
  // decremented: the item waiting in main first, then the one in preparation. An item that has
  // issued a read has its whole staging tile landed, so it reads to the end with its writes
  // and done message suppressed.
  logic [DEC_COUNT_W-1:0] dec_pending_q;
  logic drop_room;
  logic drop_push;
  kvq_dec_entry_t drop_entry;

  assign dec_room = 32'(dec_pending_q) < DEC_DEPTH;
  assign drop_room = dec_room && !item_dec_valid;
  assign main_drop = main_valid && main_read_first && !read_handshake &&
      drop_ready[main_work.tag] && drop_room;
  assign prep_drop = ((prep_state_q == PREP_WAIT) || (prep_state_q == PREP_READY)) &&
      drop_ready[prep_work.tag] && drop_room && !main_drop;
  assign drop_push = main_drop || prep_drop;

  always_comb begin
    if (main_drop) begin
      drop_entry = '{
          tag: main_work.tag,
          stage: '{slot: main_work.stage_slot, gen: main_work.stage_gen}
      };
    end else begin
      drop_entry = '{
          tag: prep_work.tag,
          stage: '{slot: prep_work.stage_slot, gen: prep_work.stage_gen}
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_pending_q <= '0;
    end else begin
      dec_pending_q <= dec_pending_q + DEC_COUNT_W'(read_handshake && main_read_first) +
          DEC_COUNT_W'(drop_push) - DEC_COUNT_W'(dec_handshake);
    end
  end

  // STAGING RELEASE
  logic dec_push_valid;
  kvq_dec_entry_t dec_push;
  // A credit bounds the queue; the checker reads push_ready.
  /* verilator lint_off UNUSEDSIGNAL */
  logic dec_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign dec_push_valid = item_dec_valid || drop_push;
  assign dec_push = drop_push ? drop_entry : item_dec;

  cit_fifo #(
      .WIDTH($bits(kvq_dec_entry_t)),
      .DEPTH(DEC_DEPTH)
  ) u_dec_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(dec_push_valid),
      .push_ready(dec_push_ready),
      .push_data (dec_push),
      .pop_valid (kvq_gbuf_dec_valid),
      .pop_ready (gbuf_kvq_dec_ready),
      .pop_data  (dec_head),
      .count     (dec_count)
  );

  assign kvq_gbuf_dec = dec_head.stage;

  // DRAINED FLAGS
  // Work of a tag is counted in the work queue, preparation, the issued items and the staging
  // decrements not yet taken by the global buffer.
  logic     [NUM_JOB_TAGS-1:0][WORK_COUNT_W-1:0] work_tag_count_q;
  logic     [NUM_JOB_TAGS-1:0][ DEC_COUNT_W-1:0] dec_tag_count_q;
  logic     [NUM_JOB_TAGS-1:0]                   item_busy;
  logic                                          work_push;
  logic                                          work_pop;
  kvq_seq_t                                      items_open;

  assign work_push  = stmu_kvq_work_valid && kvq_stmu_work_ready;
  assign work_pop   = work_pop_valid && work_pop_ready;
  assign items_open = issue_seq - done_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_tag_count_q <= '0;
      dec_tag_count_q  <= '0;
    end else begin
      for (int t = 0; t < NUM_JOB_TAGS; t++) begin
        work_tag_count_q[t] <= work_tag_count_q[t] +
            WORK_COUNT_W'(work_push && stmu_kvq_work.tag == job_tag_t'(t)) -
            WORK_COUNT_W'(work_pop && work_head.tag == job_tag_t'(t));
        dec_tag_count_q[t] <= dec_tag_count_q[t] +
            DEC_COUNT_W'(dec_push_valid && dec_push.tag == job_tag_t'(t)) -
            DEC_COUNT_W'(dec_handshake && dec_head.tag == job_tag_t'(t));
      end
    end
  end

  always_comb begin
    item_busy = '0;
    for (int s = 0; s < KVQ_ITEMS; s++) begin
      if (kvq_seq_t'(kvq_seq_t'(s) - done_seq) < items_open) begin
        item_busy[item_table[s].tag] = 1'b1;
      end
    end
    if (prep_state_q != PREP_IDLE) begin
      item_busy[prep_work.tag] = 1'b1;
    end
    if (main_valid) begin
      item_busy[main_work.tag] = 1'b1;
    end
    for (int t = 0; t < NUM_JOB_TAGS; t++) begin
      kvq_stmu_drained[t] = (work_tag_count_q[t] == '0) && (dec_tag_count_q[t] == '0) &&
          !item_busy[t];
    end
  end

endmodule
