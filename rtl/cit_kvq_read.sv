// Quantizer read sequencer: staging reads of one item after the other, read return and masking.
module cit_kvq_read
  import cit_pkg::*;
  import cit_fp_pkg::*;
  import cit_kvq_pkg::*;
#(
    parameter  int unsigned READ_LATENCY = GBUF_RD_LATENCY,
    parameter  int unsigned DATA_DEPTH   = 48,
    localparam int unsigned DATA_COUNT_W = $clog2(DATA_DEPTH + 3)
) (
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    // Item from the preparation stage
    input  logic                                                        prep_valid,
    input  kvq_work_t                                                   prep_work,
    input  logic                                                        prep_bank,
    output logic                                                        prep_take,
    input  logic            [NUM_STAGE_SLOTS-1:0][KVQ_BEAT_COUNT_W-1:0] landed_count,
    // Read state for drops and releases
    output logic                                                        main_valid,
    output kvq_work_t                                                   main_work,
    output logic                                                        main_bank,
    output logic                                                        main_read_first,
    output logic                                                        read_handshake,
    input  logic                                                        main_drop,
    input  logic                                                        dec_room,
    // Issued items
    output kvq_item_table_t                                             item_table,
    output logic            [      KVQ_ITEMS-1:0]                       item_head_dim_128,
    output kvq_seq_t                                                    issue_seq,
    input  kvq_seq_t                                                    done_seq,
    input  logic                                                        turn_done,
    // Global buffer reads
    output logic                                                        kvq_gbuf_rd_valid,
    output gbuf_rd_req_t                                                kvq_gbuf_rd_req,
    input  logic                                                        gbuf_kvq_rd_ready,
    input  gbuf_word_t                                                  gbuf_kvq_rdata,
    // Masked words to the rotation, and their push into the input queue
    input  logic            [   DATA_COUNT_W-1:0]                       data_count,
    input  logic                                                        data_push,
    output logic                                                        mask_push,
    output kvq_data_entry_t                                             mask_push_entry,
    output logic                                                        item_dec_valid,
    output kvq_dec_entry_t                                              item_dec,
    // Non-finite input seen, by job tag
    output logic            [   NUM_JOB_TAGS-1:0]                       read_nonfinite
);

  localparam int unsigned READ_INDEX_W = $clog2(KVQ_TILE_WORDS);
  localparam int unsigned ITEMS_IN_FLIGHT = KVQ_ITEMS - 2;
  localparam int unsigned INFLIGHT_W = DATA_COUNT_W;
  localparam int unsigned V_COUNT_W = 2;

  // MAIN READ SEQUENCER
  kvq_seq_t main_seq_q;
  kvq_seq_t items_open;
  logic [READ_INDEX_W-1:0] read_index_q;
  logic main_landed;
  logic [INFLIGHT_W-1:0] reads_inflight_q;
  logic [V_COUNT_W-1:0] v_turn_count_q;
  logic read_credit;
  logic read_last;
  logic first_ready;

  assign items_open = issue_seq - done_seq;

  // The next item moves up in the cycle of the last read, so items stream back to back.
  assign prep_take = prep_valid && (!main_valid || (read_handshake && read_last)) &&
      (32'(items_open) < ITEMS_IN_FLIGHT);
  assign main_landed = landed_count[main_work.stage_slot[KVQ_STAGE_SEL_W-1:0]] >=
      main_work.stage_beats;
  assign main_read_first = read_index_q == '0;
  assign read_last = read_index_q == READ_INDEX_W'(KVQ_TILE_WORDS - 1);
  // A word counts from its read until it enters the input queue, which covers the rotation.
  // The input queue's head buffer adds two entries beyond its RAM depth.
  assign read_credit = (32'(data_count) + 32'(reads_inflight_q)) < DATA_DEPTH + 2;

  // The corner turn holds one V item, so a V item starts reading only once the V item before
  // it has left the turn. A K or Q item sits between two V items in normal streams.
  assign first_ready = dec_room && !((main_work.kind == KVQ_V) && (v_turn_count_q != '0));

  assign kvq_gbuf_rd_valid = main_valid && main_landed && read_credit &&
      (!main_read_first || first_ready);
  assign kvq_gbuf_rd_req.addr = slot_base(main_work.stage_slot) + gbuf_addr_t'(read_index_q);
  assign read_handshake = kvq_gbuf_rd_valid && gbuf_kvq_rd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid   <= 1'b0;
      main_seq_q   <= '0;
      read_index_q <= '0;
      issue_seq    <= '0;
    end else begin
      if (prep_take) begin
        main_valid   <= 1'b1;
        main_seq_q   <= issue_seq;
        read_index_q <= '0;
        issue_seq    <= issue_seq + 1'b1;
      end else if (main_drop) begin
        // The main item is the latest issued, so its sequence number is taken back.
        main_valid <= 1'b0;
        issue_seq  <= main_seq_q;
      end else if (read_handshake) begin
        read_index_q <= read_index_q + 1'b1;
        if (read_last) begin
          main_valid <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (prep_take) begin
      main_work <= prep_work;
      main_bank <= prep_bank;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_turn_count_q <= '0;
    end else begin
      v_turn_count_q <= v_turn_count_q +
          V_COUNT_W'(read_handshake && main_read_first && (main_work.kind == KVQ_V)) -
          V_COUNT_W'(turn_done);
    end
  end

  // ITEM TABLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_table <= '0;
      item_head_dim_128 <= '0;
    end else if (prep_take) begin
      item_head_dim_128[issue_seq] <= prep_work.head_dim_128;
      item_table[issue_seq] <= '{
          tag: prep_work.tag,
          kind: prep_work.kind,
          group_shift: kvq_group_shift(prep_work.group, prep_work.head_dim_128),
          one_key_group: prep_work.group != GROUP_32,
          half_valid: prep_work.half_valid,
          v_bank: prep_bank,
          dest_slot: prep_work.dest_slot,
          dest_base: slot_base(prep_work.dest_slot),
          dest_upper: prep_work.dest_upper,
          stage: '{slot: prep_work.stage_slot, gen: prep_work.stage_gen}
      };
    end
  end

  // READ RETURN
  logic [READ_LATENCY-1:0] return_valid_q;
  kvq_word_meta_t [READ_LATENCY-1:0] return_meta_q;
  kvq_word_meta_t read_meta;

  assign read_meta = '{
          seq: main_seq_q,
          row: read_index_q[READ_INDEX_W-1:3],
          block: read_index_q[2:0],
          row_active: main_work.row_valid[read_index_q[READ_INDEX_W-1:3]],
          last: read_last
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_valid_q <= '0;
    end else begin
      return_valid_q <= {return_valid_q[READ_LATENCY-2:0], read_handshake};
    end
  end

  always_ff @(posedge clk) begin
    return_meta_q <= {return_meta_q[READ_LATENCY-2:0], read_meta};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_inflight_q <= '0;
    end else begin
      reads_inflight_q <= reads_inflight_q + INFLIGHT_W'(read_handshake) - INFLIGHT_W'(data_push);
    end
  end

  // MASKING
  // Masked rows and lanes read as zero before the max-abs, the quantizer and
  // the non-finite flag, so stale staging contents never reach a scale.
  logic return_valid;
  kvq_word_meta_t return_meta;
  // Each pipeline point reads only some fields of its item.
  /* verilator lint_off UNUSEDSIGNAL */
  kvq_item_t return_item;
  kvq_item_t masked_item;
  /* verilator lint_on UNUSEDSIGNAL */
  logic return_lanes_active;
  logic [KVQ_BLOCK_LANES-1:0] return_nonfinite;
  gbuf_word_t return_masked;

  assign return_valid = return_valid_q[READ_LATENCY-1];
  assign return_meta = return_meta_q[READ_LATENCY-1];
  assign return_item = item_table[return_meta.seq];
  assign return_lanes_active = return_meta.row_active &&
      (return_meta.block[2] ? return_item.half_valid[1] : return_item.half_valid[0]);

  always_comb begin
    for (int lane = 0; lane < KVQ_BLOCK_LANES; lane++) begin
      return_nonfinite[lane] = bf16_is_nonfinite(gbuf_kvq_rdata[16*lane+:16]);
      if (return_lanes_active && !return_nonfinite[lane]) begin
        return_masked[16*lane+:16] = gbuf_kvq_rdata[16*lane+:16];
      end else begin
        return_masked[16*lane+:16] = 16'h0000;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_push <= 1'b0;
      read_nonfinite <= '0;
    end else begin
      mask_push <= return_valid;
      for (int t = 0; t < NUM_JOB_TAGS; t++) begin
        read_nonfinite[t] <= return_valid && return_lanes_active && (return_nonfinite != '0) &&
            (return_item.tag == job_tag_t'(t));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (return_valid) begin
      mask_push_entry <= '{meta: return_meta, data: return_masked};
    end
  end

  // The staging slot is released after the item's last word has been read back.
  assign masked_item = item_table[mask_push_entry.meta.seq];
  assign item_dec_valid = mask_push && mask_push_entry.meta.last;
  assign item_dec = '{tag: masked_item.tag, stage: masked_item.stage};

endmodule
