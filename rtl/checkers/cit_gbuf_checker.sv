// Bound checker of the global buffer ports, request queues, read latency and slot counts.
module cit_gbuf_checker
  import cit_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         dma_gbuf_wr_valid,
    input gbuf_wr_req_t dma_gbuf_wr_req,
    input logic         gbuf_dma_wr_ready,

    input logic         kvq_gbuf_rd_valid,
    input gbuf_rd_req_t kvq_gbuf_rd_req,
    input logic         gbuf_kvq_rd_ready,
    input logic         gbuf_kvq_rdata_valid,

    input logic         kvq_gbuf_wr_valid,
    input gbuf_wr_req_t kvq_gbuf_wr_req,
    input logic         gbuf_kvq_wr_ready,

    input logic         [NUM_CORES-1:0] core_gbuf_rd_valid,
    input gbuf_rd_req_t [NUM_CORES-1:0] core_gbuf_rd_req,
    input logic         [NUM_CORES-1:0] gbuf_core_rd_ready,
    input logic         [NUM_CORES-1:0] gbuf_core_rdata_valid,

    input logic        stmu_gbuf_alloc_valid,
    input slot_class_e stmu_gbuf_alloc_class,
    input logic        gbuf_stmu_alloc_ready,
    input logic        gbuf_stmu_grant_valid,
    input slot_ref_t   gbuf_stmu_grant,
    input logic        stmu_gbuf_grant_ready,

    input logic     stmu_gbuf_slot_valid,
    input slot_op_t stmu_gbuf_slot_op,
    input logic     gbuf_stmu_slot_ready,

    input logic      kvq_gbuf_dec_valid,
    input slot_ref_t kvq_gbuf_dec,
    input logic      gbuf_kvq_dec_ready,

    input logic      [NUM_CORES-1:0] core_gbuf_dec_valid,
    input slot_ref_t [NUM_CORES-1:0] core_gbuf_dec,
    input logic      [NUM_CORES-1:0] gbuf_core_dec_ready,

    input logic [GBUF_BANKS-1:0] bank_access_s1,

    // crossbar queues and grants
    input logic [3+NUM_CORES-1:0] client_ready_q,
    input logic [3+NUM_CORES-1:0][$clog2(GBUF_REQ_DEPTH+1)-1:0] queue_count_q,
    input gbuf_addr_t [3+NUM_CORES-1:0][GBUF_REQ_DEPTH-1:0] queue_addr_q,
    input logic [3+NUM_CORES-1:0] client_grant_s0,
    input logic [3+NUM_CORES-1:0] client_valid_s0,
    input logic [NUM_CORES-1:0][GBUF_REQ_DEPTH-1:0][1:0][$clog2(GBUF_REQ_DEPTH+1)-1:0] core_older_q,
    input logic [NUM_CORES-1:0] core_blocked_s0,

    input logic      [   NUM_SLOTS-1:0]            slot_held_q,
    input logic      [   NUM_SLOTS-1:0][REF_W-1:0] slot_count_q,
    input slot_gen_t [   NUM_SLOTS-1:0]            slot_gen_q,
    input logic      [   NUM_SLOTS-1:0]            slot_free,
    input logic      [   NUM_SLOTS-1:0]            alloc_pick,
    input logic      [NUM_KV_SLOTS-1:0]            gbuf_stmu_kv_idle
);

  localparam int unsigned NUM_CLIENTS = 3 + NUM_CORES;
  localparam int unsigned CLIENT_DMA_WR = 0;
  localparam int unsigned CLIENT_KVQ_RD = 1;
  localparam int unsigned CLIENT_KVQ_WR = 2;
  localparam int unsigned CLIENT_CORE_RD = 3;
  localparam int unsigned QUEUE_COUNT_W = $clog2(GBUF_REQ_DEPTH + 1);
  localparam int unsigned NUM_DECS = 1 + NUM_CORES;
  localparam int unsigned COUNT_MAX = (1 << REF_W) - 1;

  typedef logic [NUM_SLOTS-1:0] slot_mask_t;
  typedef logic [REF_W-1:0] count_t;

  // disable iff reads the asynchronous reset, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */

  // RESET QUIETS THE PORTS
  // Skip the first clock edge of simulation: a reset that powers up low gives the flops behind
  // the synchronizer no falling edge, so they only take their reset value at that edge.
  logic clock_seen_q;
  initial clock_seen_q = 1'b0;
  always @(posedge clk) clock_seen_q <= 1'b1;

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && clock_seen_q |-> !(gbuf_dma_wr_ready || gbuf_kvq_rd_ready
      || gbuf_kvq_rdata_valid || gbuf_kvq_wr_ready || (|gbuf_core_rd_ready)
      || (|gbuf_core_rdata_valid) || gbuf_stmu_alloc_ready || gbuf_stmu_grant_valid
      || gbuf_stmu_slot_ready || gbuf_kvq_dec_ready || (|gbuf_core_dec_ready)))
  else $error("gbuf valid or ready output high in reset");

  // HANDSHAKE STABILITY
  cit_hs_checker #(
      .WIDTH($bits(gbuf_wr_req_t))
  ) u_dma_wr_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (dma_gbuf_wr_valid),
      .ready  (gbuf_dma_wr_ready),
      .payload(dma_gbuf_wr_req)
  );

  cit_hs_checker #(
      .WIDTH($bits(gbuf_rd_req_t))
  ) u_kvq_rd_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (kvq_gbuf_rd_valid),
      .ready  (gbuf_kvq_rd_ready),
      .payload(kvq_gbuf_rd_req)
  );

  cit_hs_checker #(
      .WIDTH($bits(gbuf_wr_req_t))
  ) u_kvq_wr_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (kvq_gbuf_wr_valid),
      .ready  (gbuf_kvq_wr_ready),
      .payload(kvq_gbuf_wr_req)
  );

  cit_hs_checker #(
      .WIDTH($bits(slot_class_e))
  ) u_alloc_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (stmu_gbuf_alloc_valid),
      .ready  (gbuf_stmu_alloc_ready),
      .payload(stmu_gbuf_alloc_class)
  );

  cit_hs_checker #(
      .WIDTH($bits(slot_ref_t))
  ) u_grant_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (gbuf_stmu_grant_valid),
      .ready  (stmu_gbuf_grant_ready),
      .payload(gbuf_stmu_grant)
  );

  cit_hs_checker #(
      .WIDTH($bits(slot_op_t))
  ) u_slot_op_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (stmu_gbuf_slot_valid),
      .ready  (gbuf_stmu_slot_ready),
      .payload(stmu_gbuf_slot_op)
  );

  cit_hs_checker #(
      .WIDTH($bits(slot_ref_t))
  ) u_kvq_dec_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (kvq_gbuf_dec_valid),
      .ready  (gbuf_kvq_dec_ready),
      .payload(kvq_gbuf_dec)
  );

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_hs
    cit_hs_checker #(
        .WIDTH($bits(gbuf_rd_req_t))
    ) u_rd_hs (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (core_gbuf_rd_valid[core]),
        .ready  (gbuf_core_rd_ready[core]),
        .payload(core_gbuf_rd_req[core])
    );

    cit_hs_checker #(
        .WIDTH($bits(slot_ref_t))
    ) u_dec_hs (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (core_gbuf_dec_valid[core]),
        .ready  (gbuf_core_dec_ready[core]),
        .payload(core_gbuf_dec[core])
    );
  end

  // REQUEST QUEUES
  typedef logic [NUM_CLIENTS-1:0] client_mask_t;
  typedef logic [QUEUE_COUNT_W-1:0] queue_count_t;

  client_mask_t client_fire;
  client_mask_t client_head_valid;

  assign client_fire = {
    core_gbuf_rd_valid & gbuf_core_rd_ready,
    kvq_gbuf_wr_valid && gbuf_kvq_wr_ready,
    kvq_gbuf_rd_valid && gbuf_kvq_rd_ready,
    dma_gbuf_wr_valid && gbuf_dma_wr_ready
  };

  for (genvar client = 0; client < NUM_CLIENTS; client++) begin : g_queue
    assign client_head_valid[client] = queue_count_q[client] != '0;

    a_queue_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        queue_count_q[client] <= queue_count_t'(GBUF_REQ_DEPTH))
    else $error("gbuf request queue %0d over its depth", client);

    a_queue_count :
    assert property (@(posedge clk) disable iff (!rst_n) queue_count_q[client] == $past(
        queue_count_q[client]
    ) + queue_count_t'($past(
        client_fire[client]
    )) - queue_count_t'($past(
        client_grant_s0[client]
    )))
    else $error("gbuf request queue %0d count differs from its handshakes and grants", client);

    a_grant_from_head :
    assert property (@(posedge clk) disable iff (!rst_n)
        client_grant_s0[client] |-> client_head_valid[client])
    else $error("gbuf client %0d granted with an empty queue", client);

    a_ready_not_full :
    assert property (@(posedge clk) disable iff (!rst_n)
        client_ready_q[client] |-> queue_count_q[client] != queue_count_t'(GBUF_REQ_DEPTH))
    else $error("gbuf client %0d ready with a full queue", client);

    if (client != CLIENT_KVQ_RD) begin : g_ready
      a_ready_matches_room :
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          rst_n
      ) |-> client_ready_q[client] == (queue_count_q[client] != queue_count_t'(GBUF_REQ_DEPTH)))
      else $error("gbuf client %0d ready does not follow its queue room", client);
    end
  end

  // The quantizer's read head never waits, so its read latency is exact.
  a_kvq_head_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      client_head_valid[CLIENT_KVQ_RD] |-> client_grant_s0[CLIENT_KVQ_RD])
  else $error("gbuf quantizer read head not granted");

  // QUANTIZER SHARE
  // A head that asks for the bank of the quantizer's read head loses it, and the read's ready
  // drops for a cycle after a head has lost to the read in two cycles in a row, and only then.
  // The quantizer's write wins over the DMA and the cores, except that a write head yields once
  // to a head of theirs on its bank that lost to the quantizer's read or write in the cycle
  // before.
  client_mask_t                 client_asking;
  logic         [NUM_CORES-1:0] core_waiting;  // an older write of the word is queued
  client_mask_t                 client_on_write_bank;
  client_mask_t                 client_lost_read;
  client_mask_t                 client_lost_read_q;
  client_mask_t                 client_lost;
  client_mask_t                 client_lost_q;
  logic                         write_read_bank;
  logic                         write_yield;
  logic                         write_yielded_q;

  function automatic logic same_bank(int client, int other);
    return queue_addr_q[client][0][GBUF_BANK_W-1:0] == queue_addr_q[other][0][GBUF_BANK_W-1:0];
  endfunction

  always_comb begin
    write_yield = 1'b0;
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      client_on_write_bank[client] = same_bank(client, CLIENT_KVQ_WR);
      client_asking[client] = client_head_valid[client] && ((client < CLIENT_CORE_RD)
          || !core_waiting[(client-CLIENT_CORE_RD)%NUM_CORES]);
      client_lost_read[client] = (client != CLIENT_KVQ_RD) && client_asking[client]
          && client_head_valid[CLIENT_KVQ_RD] && same_bank(client, CLIENT_KVQ_RD);
      client_lost[client] = (client != CLIENT_KVQ_RD) && client_asking[client]
          && !client_grant_s0[client]
          && ((client_grant_s0[CLIENT_KVQ_RD] && same_bank(client, CLIENT_KVQ_RD)) ||
          (client_grant_s0[CLIENT_KVQ_WR] && same_bank(client, CLIENT_KVQ_WR)));
      if ((client != CLIENT_KVQ_RD) && (client != CLIENT_KVQ_WR) && client_lost_q[client]
          && client_asking[client] && client_on_write_bank[client]) begin
        write_yield = 1'b1;
      end
    end
    write_read_bank = client_head_valid[CLIENT_KVQ_RD] && same_bank(CLIENT_KVQ_WR, CLIENT_KVQ_RD);
    write_yield = write_yield && !write_yielded_q && !write_read_bank;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      client_lost_read_q <= '0;
      client_lost_q      <= '0;
      write_yielded_q    <= 1'b0;
    end else begin
      client_lost_read_q <= client_lost_read;
      client_lost_q <= client_lost;
      write_yielded_q    <= client_head_valid[CLIENT_KVQ_WR] && !client_grant_s0[CLIENT_KVQ_WR]
          && (write_yielded_q || write_yield);
    end
  end

  a_read_lost_not_granted :
  assert property (@(posedge clk) disable iff (!rst_n) !(|(client_lost_read & client_grant_s0)))
  else $error("gbuf head granted the bank of the quantizer's read");

  a_kvq_ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> client_ready_q[CLIENT_KVQ_RD] ==
      ((queue_count_q[CLIENT_KVQ_RD] != queue_count_t'(GBUF_REQ_DEPTH)) && !$past(
      |(client_lost_read & client_lost_read_q)
  )))
  else $error("gbuf quantizer read ready does not follow the two-loss rule");

  a_write_precedence :
  assert property (@(posedge clk) disable iff (!rst_n)
      client_head_valid[CLIENT_KVQ_WR]
      |-> client_grant_s0[CLIENT_KVQ_WR] == (!write_read_bank && !write_yield))
  else $error("gbuf quantizer write grant does not follow its precedence and yield");

  // SHARED ROUND ROBIN
  // A bank the quantizer leaves free goes to the first asking DMA or core head after the one
  // served there last, in client order. The cycle in which the write head yields is one of
  // these, so the yield moves the turn on like any other grant.
  localparam int unsigned CLIENT_ID_W = $clog2(NUM_CLIENTS);

  typedef logic [CLIENT_ID_W-1:0] client_id_t;

  client_id_t   [GBUF_BANKS-1:0] shared_last_q;
  client_id_t   [GBUF_BANKS-1:0] shared_pick;
  logic         [GBUF_BANKS-1:0] bank_shared;
  client_mask_t                  shared_granted_off_turn;

  function automatic logic is_shared(int client);
    return (client != CLIENT_KVQ_RD) && (client != CLIENT_KVQ_WR);
  endfunction

  always_comb begin
    shared_granted_off_turn = '0;
    for (int bank = 0; bank < GBUF_BANKS; bank++) begin
      logic quantizer_takes;
      logic found;
      quantizer_takes = (client_head_valid[CLIENT_KVQ_RD]
          && queue_addr_q[CLIENT_KVQ_RD][0][GBUF_BANK_W-1:0] == GBUF_BANK_W'(bank))
          || (client_grant_s0[CLIENT_KVQ_WR]
          && queue_addr_q[CLIENT_KVQ_WR][0][GBUF_BANK_W-1:0] == GBUF_BANK_W'(bank));
      found = 1'b0;
      shared_pick[bank] = '0;
      for (int offset = 1; offset <= NUM_CLIENTS; offset++) begin
        int   candidate;
        logic eligible;
        candidate = int'(shared_last_q[bank]) + offset;
        if (candidate >= NUM_CLIENTS) candidate = candidate - NUM_CLIENTS;
        eligible = is_shared(candidate) && client_asking[candidate];
        if (!found && eligible
            && queue_addr_q[candidate][0][GBUF_BANK_W-1:0] == GBUF_BANK_W'(bank)) begin
          found = 1'b1;
          shared_pick[bank] = client_id_t'(candidate);
        end
      end
      bank_shared[bank] = !quantizer_takes && found;
    end

    // Cores on the word of the pick ride on its access
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      logic on_turn;
      int   bank;
      bank = int'(queue_addr_q[client][0][GBUF_BANK_W-1:0]);
      on_turn = bank_shared[bank] && ((client == int'(shared_pick[bank]))
          || ((client >= CLIENT_CORE_RD) && (shared_pick[bank] >= client_id_t'(CLIENT_CORE_RD))
          && (queue_addr_q[client][0] == queue_addr_q[shared_pick[bank]][0])));
      shared_granted_off_turn[client] = is_shared(client) && client_grant_s0[client] && !on_turn;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_last_q <= {GBUF_BANKS{client_id_t'(NUM_CLIENTS - 1)}};
    end else begin
      for (int bank = 0; bank < GBUF_BANKS; bank++) begin
        if (bank_shared[bank]) begin
          shared_last_q[bank] <= shared_pick[bank];
        end
      end
    end
  end

  for (genvar bank = 0; bank < GBUF_BANKS; bank++) begin : g_shared_turn
    a_shared_round_robin :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_shared[bank] |-> client_grant_s0[shared_pick[bank]])
    else
      $error("gbuf bank %0d not granted to client %0d, whose turn it is", bank, shared_pick[bank]);
  end

  a_shared_grant_on_turn :
  assert property (@(posedge clk) disable iff (!rst_n) shared_granted_off_turn == '0)
  else $error("gbuf DMA or core head granted out of its round-robin turn");

  a_yield_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n) write_yield |-> client_grant_s0[shared_pick[
      queue_addr_q[CLIENT_KVQ_WR][0][GBUF_BANK_W-1:0]]])
  else $error("gbuf quantizer write yielded to a head out of the round robin");

  // HEAD WAIT BOUNDS
  // The write order never holds a write back. A DMA head has at most one grant of each core
  // before its own, in the cycles the quantizer leaves free, and is granted by cycle
  // 5 (NUM_CORES + 1) at the head, counted from 0. The quantizer's write head is granted by
  // cycle 5.
  localparam int unsigned DMA_WAIT_MAX = 5 * (NUM_CORES + 1);
  localparam int unsigned KVQ_WRITE_WAIT_MAX = 5;
  localparam int unsigned HEAD_WAIT_W = $clog2(DMA_WAIT_MAX + 2);

  typedef logic [HEAD_WAIT_W-1:0] head_wait_t;

  for (genvar writer = 0; writer < 2; writer++) begin : g_write_wait
    localparam int unsigned WRITER_CLIENT = (writer == 0) ? CLIENT_DMA_WR : CLIENT_KVQ_WR;
    localparam int unsigned WAIT_MAX = (writer == 0) ? DMA_WAIT_MAX : KVQ_WRITE_WAIT_MAX;
    head_wait_t head_wait_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_wait_q <= '0;
      end else if (!client_head_valid[WRITER_CLIENT] || client_grant_s0[WRITER_CLIENT]) begin
        head_wait_q <= '0;
      end else if (head_wait_q != head_wait_t'(WAIT_MAX + 1)) begin
        head_wait_q <= head_wait_q + head_wait_t'(1);
      end
    end

    a_write_head_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
        client_head_valid[WRITER_CLIENT] && (head_wait_q >= head_wait_t'(WAIT_MAX))
        |-> client_grant_s0[WRITER_CLIENT])
    else $error("gbuf write client %0d waited past its bound at its queue head", WRITER_CLIENT);
  end

  // READ LATENCY
  // The quantizer's handshakes, shifted by GBUF_RD_LATENCY, must equal its data valid. Core words
  // come back in request order, each no earlier than GBUF_RD_LATENCY cycles after its handshake.
  logic [GBUF_RD_LATENCY-1:0]                kvq_fire_pipe;
  logic [GBUF_RD_LATENCY-1:0][NUM_CORES-1:0] core_fire_pipe;
  logic [      NUM_CORES-1:0][          3:0] core_due_q;
  logic [      NUM_CORES-1:0][          3:0] core_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kvq_fire_pipe  <= '0;
      core_fire_pipe <= '0;
      core_due_q     <= '0;
    end else begin
      kvq_fire_pipe <= {kvq_fire_pipe[GBUF_RD_LATENCY-2:0], client_fire[CLIENT_KVQ_RD]};
      core_fire_pipe <= {
        core_fire_pipe[GBUF_RD_LATENCY-2:0], client_fire[CLIENT_CORE_RD+:NUM_CORES]
      };
      for (int core = 0; core < NUM_CORES; core++) begin
        core_due_q[core] <= core_due[core] - 4'(gbuf_core_rdata_valid[core]);
      end
    end
  end

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      core_due[core] = core_due_q[core] + 4'(core_fire_pipe[GBUF_RD_LATENCY-1][core]);
    end
  end

  a_kvq_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      gbuf_kvq_rdata_valid == kvq_fire_pipe[GBUF_RD_LATENCY-1])
  else $error("gbuf quantizer read response missing, extra or late");

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_return
    a_core_read_not_early :
    assert property (@(posedge clk) disable iff (!rst_n)
        gbuf_core_rdata_valid[core] |-> core_due[core] != '0)
    else $error("gbuf core %0d read response without a request old enough", core);
  end

  // WRITE ORDER
  // A queued core read counts the writes queued ahead of it, which can never be more than the
  // writes still queued. The data seen by each read is checked by the unit testbench.
  // The exact count comes from running totals: each read keeps the number of writes accepted
  // before its own cycle, and the writes granted since then are taken off, down to zero. A
  // write granted in the cycle the read is accepted is therefore not counted.
  localparam int unsigned SNAP_PTR_W = (GBUF_REQ_DEPTH > 1) ? $clog2(GBUF_REQ_DEPTH) : 1;
  localparam int unsigned SNAP_DEPTH = 1 << SNAP_PTR_W;

  typedef logic [15:0] tally_t;
  typedef logic [SNAP_PTR_W-1:0] snap_ptr_t;

  tally_t    [          1:0]                          write_fires_q;
  tally_t    [          1:0]                          write_grants_q;
  tally_t    [NUM_CORES-1:0][    SNAP_DEPTH-1:0][1:0] read_snap_q;
  snap_ptr_t [NUM_CORES-1:0]                          snap_head_q;
  snap_ptr_t [NUM_CORES-1:0]                          snap_tail_q;
  tally_t    [NUM_CORES-1:0][GBUF_REQ_DEPTH-1:0][1:0] older_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_fires_q  <= '0;
      write_grants_q <= '0;
      snap_head_q    <= '0;
      snap_tail_q    <= '0;
    end else begin
      write_fires_q[0]  <= write_fires_q[0] + tally_t'(client_fire[CLIENT_DMA_WR]);
      write_fires_q[1]  <= write_fires_q[1] + tally_t'(client_fire[CLIENT_KVQ_WR]);
      write_grants_q[0] <= write_grants_q[0] + tally_t'(client_grant_s0[CLIENT_DMA_WR]);
      write_grants_q[1] <= write_grants_q[1] + tally_t'(client_grant_s0[CLIENT_KVQ_WR]);
      for (int core = 0; core < NUM_CORES; core++) begin
        if (client_fire[CLIENT_CORE_RD+core]) begin
          read_snap_q[core][snap_tail_q[core]] <= write_fires_q;
          snap_tail_q[core] <= snap_tail_q[core] + snap_ptr_t'(1);
        end
        if (client_grant_s0[CLIENT_CORE_RD+core]) begin
          snap_head_q[core] <= snap_head_q[core] + snap_ptr_t'(1);
        end
      end
    end
  end

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      for (int entry = 0; entry < GBUF_REQ_DEPTH; entry++) begin
        for (int writer = 0; writer < 2; writer++) begin
          tally_t ahead;
          ahead = read_snap_q[core][snap_head_q[core]+snap_ptr_t'(entry)][writer]
              - write_grants_q[writer];
          older_expected[core][entry][writer] = ahead[15] ? '0 : ahead;
        end
      end
    end
  end

  // A core read waits while a write accepted before it, of its word, is still queued. A waiting
  // read asks for no bank, so it is never granted, never loses to the quantizer and never takes
  // a write head's yield.
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      core_waiting[core] = 1'b0;
      for (int writer = 0; writer < 2; writer++) begin
        int writer_client;
        writer_client = (writer == 0) ? CLIENT_DMA_WR : CLIENT_KVQ_WR;
        for (int entry = 0; entry < GBUF_REQ_DEPTH; entry++) begin
          if (client_head_valid[CLIENT_CORE_RD+core]
              && (older_expected[core][0][writer] > tally_t'(entry))
              && (queue_addr_q[writer_client][entry] == queue_addr_q[CLIENT_CORE_RD+core][0]))
          begin
            core_waiting[core] = 1'b1;
          end
        end
      end
    end
  end

  a_waiting_read_not_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(|(core_waiting & client_grant_s0[CLIENT_CORE_RD+:NUM_CORES])))
  else $error("gbuf core read granted while an older write of its word is queued");

  a_waiting_read_no_request :
  assert property (@(posedge clk) disable iff (!rst_n) client_valid_s0 == client_asking)
  else $error("gbuf bank requests differ from the heads that may ask, waiting reads excluded");

  a_core_wait_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      (core_blocked_s0 & client_head_valid[CLIENT_CORE_RD+:NUM_CORES]) == core_waiting)
  else $error("gbuf core read wait flag differs from the older writes of its word");

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_order
    for (genvar entry = 0; entry < GBUF_REQ_DEPTH; entry++) begin : g_entry
      for (genvar writer = 0; writer < 2; writer++) begin : g_writer
        localparam int unsigned WRITER_CLIENT = (writer == 0) ? CLIENT_DMA_WR : CLIENT_KVQ_WR;

        a_core_older_bound :
        assert property (@(posedge clk) disable iff (!rst_n)
            queue_count_q[CLIENT_CORE_RD+core] > queue_count_t'(entry)
            |-> core_older_q[core][entry][writer] <= queue_count_q[WRITER_CLIENT])
        else $error("gbuf core %0d read counts more older writes than are queued", core);

        a_core_older_exact :
        assert property (@(posedge clk) disable iff (!rst_n)
            queue_count_q[CLIENT_CORE_RD+core] > queue_count_t'(entry)
            |-> tally_t'(core_older_q[core][entry][writer]) == older_expected[core][entry][writer])
        else
          $error(
              "gbuf core %0d read counts %0d older writes, %0d are queued ahead of it",
              core,
              core_older_q[core][entry][writer],
              older_expected[core][entry][writer]
          );
      end
    end
  end

  // ONE ACCESS PER GRANTED BANK
  // Cores merged on one word share a bank, so the granted-bank set is exactly
  // the set of banks accessed a cycle later.
  logic [GBUF_BANKS-1:0] granted_banks;
  logic [GBUF_BANKS-1:0] granted_banks_q;

  always_comb begin
    granted_banks = '0;
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      if (client_grant_s0[client]) begin
        granted_banks[queue_addr_q[client][0][GBUF_BANK_W-1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_banks_q <= '0;
    end else begin
      granted_banks_q <= granted_banks;
    end
  end

  a_bank_access :
  assert property (@(posedge clk) disable iff (!rst_n) bank_access_s1 == granted_banks_q)
  else $error("gbuf bank access does not match the granted banks");

  // SHADOW SLOT STATE
  // The shadow follows the ports only. A grant is applied when it appears on
  // the grant register, the cycle after its alloc was accepted, and a decrement
  // the cycle after its handshake. The tile manager keeps the count, with the
  // decrements still in the input register, within REF_W bits.
  slot_mask_t                 shadow_held_q;
  count_t     [NUM_SLOTS-1:0] shadow_count_q;
  slot_gen_t  [NUM_SLOTS-1:0] shadow_gen_q;
  logic                       alloc_fire_q;
  slot_mask_t                 alloc_candidates_q;

  slot_mask_t                 held_granted;
  count_t     [NUM_SLOTS-1:0] count_granted;
  slot_gen_t  [NUM_SLOTS-1:0] gen_granted;
  slot_mask_t                 shadow_free;
  slot_mask_t                 class_slots;
  slot_mask_t                 held_next;
  count_t     [NUM_SLOTS-1:0] count_next;
  logic                       alloc_fire;
  logic                       grant_not_free;
  logic                       grant_gen_wrong;
  logic                       count_underflow;
  logic                       count_overflow;
  logic                       op_slot_unknown;

  logic       [ NUM_DECS-1:0] dec_valid;
  slot_ref_t  [ NUM_DECS-1:0] dec_ref;
  logic       [ NUM_DECS-1:0] dec_valid_q;
  slot_ref_t  [ NUM_DECS-1:0] dec_ref_q;
  slot_mask_t                 dec_pending;  // current-generation decrement not yet applied

  assign alloc_fire = stmu_gbuf_alloc_valid && gbuf_stmu_alloc_ready;

  always_comb begin
    held_granted    = shadow_held_q;
    count_granted   = shadow_count_q;
    gen_granted     = shadow_gen_q;
    grant_not_free  = 1'b0;
    grant_gen_wrong = 1'b0;
    if (alloc_fire_q) begin
      if (32'(gbuf_stmu_grant.slot) < NUM_SLOTS) begin
        grant_not_free = !alloc_candidates_q[gbuf_stmu_grant.slot];
        grant_gen_wrong =
            gbuf_stmu_grant.gen != shadow_gen_q[gbuf_stmu_grant.slot] + slot_gen_t'(1);
        held_granted[gbuf_stmu_grant.slot] = 1'b1;
        count_granted[gbuf_stmu_grant.slot] = '0;
        gen_granted[gbuf_stmu_grant.slot] = gbuf_stmu_grant.gen;
      end else begin
        grant_not_free = 1'b1;
      end
    end

    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      shadow_free[slot] = !held_granted[slot] && (count_granted[slot] == '0);
    end
    case (stmu_gbuf_alloc_class)
      SLOT_STAGE: class_slots = slot_mask_t'((64'd1 << NUM_STAGE_SLOTS) - 64'd1);
      SLOT_Q: class_slots = slot_mask_t'(((64'd1 << NUM_Q_SLOTS) - 64'd1) << FIRST_Q_SLOT);
      SLOT_KV: class_slots = slot_mask_t'(((64'd1 << NUM_KV_SLOTS) - 64'd1) << FIRST_KV_SLOT);
      default: class_slots = '0;
    endcase

    dec_valid = {
      core_gbuf_dec_valid & gbuf_core_dec_ready, kvq_gbuf_dec_valid && gbuf_kvq_dec_ready
    };
    dec_ref[0] = kvq_gbuf_dec;
    for (int core = 0; core < NUM_CORES; core++) begin
      dec_ref[1+core] = core_gbuf_dec[core];
    end

    op_slot_unknown = stmu_gbuf_slot_valid && (32'(stmu_gbuf_slot_op.slot) >= NUM_SLOTS);
    count_underflow = 1'b0;
    count_overflow  = 1'b0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      int unsigned dec_total;
      int unsigned new_total;
      int unsigned add_total;
      logic        op_hit;
      dec_total = 0;
      new_total = 0;
      for (int dec = 0; dec < NUM_DECS; dec++) begin
        if (dec_valid_q[dec] && 32'(dec_ref_q[dec].slot) == slot
            && dec_ref_q[dec].gen == gen_granted[slot]) begin
          dec_total++;
        end
        if (dec_valid[dec] && 32'(dec_ref[dec].slot) == slot
            && dec_ref[dec].gen == gen_granted[slot]) begin
          new_total++;
        end
      end
      dec_pending[slot] = dec_total != 0;
      op_hit = stmu_gbuf_slot_valid && gbuf_stmu_slot_ready && 32'(stmu_gbuf_slot_op.slot) == slot
          && stmu_gbuf_slot_op.gen == gen_granted[slot];
      add_total = (op_hit && stmu_gbuf_slot_op.op == SLOT_OP_ADD)
          ? 32'(stmu_gbuf_slot_op.count) : 0;
      held_next[slot] = held_granted[slot] && !(op_hit && stmu_gbuf_slot_op.op == SLOT_OP_RELEASE);
      if (32'(count_granted[slot]) + add_total < dec_total + new_total) begin
        count_underflow = 1'b1;
      end else if (32'(count_granted[slot]) + add_total - dec_total > COUNT_MAX) begin
        count_overflow = 1'b1;
      end
      count_next[slot] = count_t'(32'(count_granted[slot]) + add_total - dec_total);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_held_q      <= '0;
      shadow_count_q     <= '0;
      shadow_gen_q       <= '0;
      alloc_fire_q       <= 1'b0;
      alloc_candidates_q <= '0;
      dec_valid_q        <= '0;
      dec_ref_q          <= '0;
    end else begin
      shadow_held_q  <= held_next;
      shadow_count_q <= count_next;
      shadow_gen_q   <= gen_granted;
      alloc_fire_q   <= alloc_fire;
      dec_valid_q    <= dec_valid;
      dec_ref_q      <= dec_ref;
      if (alloc_fire) begin
        alloc_candidates_q <= shadow_free & class_slots;
      end
    end
  end

  a_grant_was_free :
  assert property (@(posedge clk) disable iff (!rst_n) !grant_not_free)
  else $error("slot granted while not free or outside its class");

  a_grant_gen_increments :
  assert property (@(posedge clk) disable iff (!rst_n) !grant_gen_wrong)
  else $error("slot grant generation did not increment");

  a_grant_follows_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire_q |-> gbuf_stmu_grant_valid)
  else $error("slot grant missing after an accepted alloc");

  a_alloc_has_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire |-> |(shadow_free & class_slots))
  else $error("alloc accepted with no free slot of its class");

  // Ports accept from the second cycle after reset ends.
  logic out_of_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // The alloc ready is a flop. It may refuse a request in its first cycle unless every class
  // has a free slot, and it waits for the grant register to empty.
  logic alloc_offered_q;
  logic every_class_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_offered_q <= 1'b0;
    end else begin
      alloc_offered_q <= stmu_gbuf_alloc_valid && !gbuf_stmu_alloc_ready;
    end
  end

  assign every_class_free = (|(shadow_free & slot_mask_t'((64'd1 << NUM_STAGE_SLOTS) - 64'd1)))
      && (|(shadow_free & slot_mask_t'(((64'd1 << NUM_Q_SLOTS) - 64'd1) << FIRST_Q_SLOT)))
      && (|(shadow_free & slot_mask_t'(((64'd1 << NUM_KV_SLOTS) - 64'd1) << FIRST_KV_SLOT)));

  a_alloc_not_held_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset_q && stmu_gbuf_alloc_valid && (|(shadow_free & class_slots))
      && !gbuf_stmu_grant_valid && (alloc_offered_q || every_class_free) |-> gbuf_stmu_alloc_ready)
  else $error("alloc refused with a free slot of its class");

  a_alloc_ready_grant_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      gbuf_stmu_alloc_ready |-> !gbuf_stmu_grant_valid)
  else $error("alloc ready with the grant register full");

  a_alloc_class_known :
  assert property (@(posedge clk) disable iff (!rst_n) stmu_gbuf_alloc_valid |-> class_slots != '0)
  else $error("alloc of an unknown slot class");

  a_count_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !count_underflow)
  else $error("slot count underflow");

  a_count_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !count_overflow)
  else $error("slot count overflow");

  // The slot op and decrement readies are the reset flop alone, so they never wait on a valid.
  a_dec_ready_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset_q |-> gbuf_stmu_slot_ready && gbuf_kvq_dec_ready && (&gbuf_core_dec_ready))
  else $error("slot op or decrement ready low out of reset");

  // The allocator's own hold flags and counts follow the shadow exactly.
  a_slot_state_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_held_q == held_granted && slot_count_q == count_granted)
  else $error("slot hold flags or counts differ from the port history");

  a_op_slot_known :
  assert property (@(posedge clk) disable iff (!rst_n) !op_slot_unknown)
  else $error("slot op names no slot");

  // SLOT ALLOCATOR TWINS
  // Concurrent forms of the slot-allocator proof. The shadow above is the reference model, and
  // each grant is followed for as long as it is shown.
  slot_mask_t                 delivered_q;  // grant taken by the tile manager
  slot_gen_t  [NUM_SLOTS-1:0] step_gen_q;
  slot_mask_t                 step_pick_q;
  logic                       grant_fire;
  logic                       grant_slot_known;

  assign grant_fire = gbuf_stmu_grant_valid && stmu_gbuf_grant_ready;
  assign grant_slot_known = 32'(gbuf_stmu_grant.slot) < NUM_SLOTS;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delivered_q <= '0;
      step_gen_q  <= '0;
      step_pick_q <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (alloc_fire && alloc_pick[slot]) begin
          delivered_q[slot] <= 1'b0;
        end else if (grant_fire && (32'(gbuf_stmu_grant.slot) == slot)) begin
          delivered_q[slot] <= 1'b1;
        end
      end
      step_gen_q  <= slot_gen_q;
      step_pick_q <= alloc_fire ? alloc_pick : '0;
    end
  end

  a_alloc_pick_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire |-> $onehot(alloc_pick))
  else $error("slot alloc picked no slot or more than one");

  a_slot_gen_matches :
  assert property (@(posedge clk) disable iff (!rst_n) slot_gen_q == gen_granted)
  else $error("slot generations differ from the port history");

  a_slot_free_matches :
  assert property (@(posedge clk) disable iff (!rst_n) slot_free == shadow_free)
  else $error("slot free decode differs from the port history");

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_gen_step
    a_slot_gen_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_gen_q[slot] == step_gen_q[slot] + slot_gen_t'(step_pick_q[slot]))
    else $error("slot %0d generation moved without a grant or by more than one", slot);
  end

  a_grant_slot_known :
  assert property (@(posedge clk) disable iff (!rst_n) gbuf_stmu_grant_valid |-> grant_slot_known)
  else $error("slot grant names no slot");

  a_grant_gen_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      gbuf_stmu_grant_valid && grant_slot_known
      |-> gbuf_stmu_grant.gen == gen_granted[gbuf_stmu_grant.slot])
  else $error("slot grant shows a generation other than the slot's own");

  a_grant_not_repeated :
  assert property (@(posedge clk) disable iff (!rst_n)
      gbuf_stmu_grant_valid && grant_slot_known |-> !delivered_q[gbuf_stmu_grant.slot])
  else $error("slot grant shown again after the tile manager took it");

  // KV IDLE VECTOR
  // A KV slot is idle from the cycle after its count reaches zero. It is not idle in the cycle
  // after an add of the current generation, nor while a decrement waits in the input register.
  logic [NUM_KV_SLOTS-1:0] kv_add_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kv_add_q <= '0;
    end else begin
      for (int slot = 0; slot < NUM_KV_SLOTS; slot++) begin
        kv_add_q[slot] <= stmu_gbuf_slot_valid && gbuf_stmu_slot_ready
            && (stmu_gbuf_slot_op.op == SLOT_OP_ADD) && (stmu_gbuf_slot_op.count != '0)
            && (32'(stmu_gbuf_slot_op.slot) == FIRST_KV_SLOT + slot)
            && (stmu_gbuf_slot_op.gen == slot_gen_q[FIRST_KV_SLOT+slot]);
      end
    end
  end

  for (genvar slot = 0; slot < NUM_KV_SLOTS; slot++) begin : g_kv_idle
    a_kv_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        gbuf_stmu_kv_idle[slot] == (slot_count_q[FIRST_KV_SLOT+slot] == '0))
    else $error("KV idle bit does not follow the slot count");

    a_kv_idle_not_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        dec_pending[FIRST_KV_SLOT+slot] |-> !gbuf_stmu_kv_idle[slot])
    else $error("KV slot idle with a decrement still in the input register");

    a_kv_idle_after_add :
    assert property (@(posedge clk) disable iff (!rst_n)
        kv_add_q[slot] |-> !gbuf_stmu_kv_idle[slot])
    else $error("KV slot idle in the cycle after an add");
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind cit_gbuf cit_gbuf_checker u_gbuf_checker (
    .*,
    .client_ready_q (u_xbar.client_ready_q),
    .queue_count_q  (u_xbar.queue_count_q),
    .queue_addr_q   (u_xbar.queue_addr_q),
    .client_grant_s0(u_xbar.client_grant_s0),
    .client_valid_s0(u_xbar.client_valid_s0),
    .core_older_q   (u_xbar.core_older_q),
    .core_blocked_s0(u_xbar.core_blocked_s0),
    .slot_held_q    (u_slots.slot_held_q),
    .slot_count_q   (u_slots.slot_count_q),
    .slot_gen_q     (u_slots.slot_gen_q),
    .slot_free      (u_slots.slot_free),
    .alloc_pick     (u_slots.alloc_pick)
);
