// Self-checking unit testbench of the global buffer.
module cit_gbuf_tb;
  import cit_pkg::*;

  localparam int unsigned NUM_CLIENTS = 3 + NUM_CORES;
  localparam int unsigned NUM_READERS = 1 + NUM_CORES;
  localparam int unsigned NUM_DECS = 1 + NUM_CORES;
  localparam int unsigned CLIENT_DMA_WR = 0;
  localparam int unsigned CLIENT_KVQ_RD = 1;
  localparam int unsigned CLIENT_KVQ_WR = 2;
  localparam int unsigned CLIENT_CORE_RD = 3;
  localparam int unsigned COUNT_MAX = (1 << REF_W) - 1;

  // A full request queue frees when its head is granted. The head shares its bank by round
  // robin with five other clients, and the quantizer's read leaves the bank free in two of every
  // five cycles. A core read also lets the four writes queued ahead of it go first.
  localparam int unsigned WRITES_AHEAD = 2 * GBUF_REQ_DEPTH;
  localparam int unsigned WAIT_LIMIT = 5 * (NUM_CLIENTS - 2) * (WRITES_AHEAD + 1) / 2;
  // A core response may trail its request by the waits of its queue on top of the read latency.
  localparam int unsigned CORE_LATE_LIMIT = GBUF_REQ_DEPTH * WAIT_LIMIT;
  // A hotspot wait longer than one turn of the other clients
  localparam int unsigned LONG_WAIT = NUM_CLIENTS - 1;
  // On a hot bank the quantizer takes up to four cycles in five, and a head of the DMA or a core
  // shares the rest by round robin, so it is served at least once per 5 (NUM_CORES + 1) + 1
  // cycles.
  localparam int unsigned HOT_CYCLES = 1500;
  localparam int unsigned HOT_SERVED_MIN = HOT_CYCLES / (5 * (NUM_CORES + 1) + 1);
  // Writes of one word from the two write clients within this many cycles may land in either
  // order, and writes this recent may still be queued at a reset.
  localparam longint WRITE_WINDOW = 64;
  localparam longint WATCHDOG_CYCLES = 400_000;
  localparam longint SEED = 64'h0C17_7E4B_2F19_A5D3;

  typedef struct packed {
    longint     due;
    logic       known;
    gbuf_addr_t addr;
    gbuf_word_t data;
  } expect_t;

  typedef enum int {
    MODE_IDLE,
    MODE_RANDOM,
    MODE_HOTSPOT,
    MODE_BROADCAST,
    MODE_RAW,
    MODE_STREAM
  } mode_e;

  // DUT PORTS
  logic                         clk;
  logic                         rst_n;
  logic                         dma_gbuf_wr_valid;
  gbuf_wr_req_t                 dma_gbuf_wr_req;
  logic                         gbuf_dma_wr_ready;
  logic                         kvq_gbuf_rd_valid;
  gbuf_rd_req_t                 kvq_gbuf_rd_req;
  logic                         gbuf_kvq_rd_ready;
  logic                         gbuf_kvq_rdata_valid;
  gbuf_word_t                   gbuf_kvq_rdata;
  logic                         kvq_gbuf_wr_valid;
  gbuf_wr_req_t                 kvq_gbuf_wr_req;
  logic                         gbuf_kvq_wr_ready;
  logic         [NUM_CORES-1:0] core_gbuf_rd_valid;
  gbuf_rd_req_t [NUM_CORES-1:0] core_gbuf_rd_req;
  logic         [NUM_CORES-1:0] gbuf_core_rd_ready;
  logic         [NUM_CORES-1:0] gbuf_core_rdata_valid;
  gbuf_word_t   [NUM_CORES-1:0] gbuf_core_rdata;
  logic                         stmu_gbuf_alloc_valid;
  slot_class_e                  stmu_gbuf_alloc_class;
  logic                         gbuf_stmu_alloc_ready;
  logic                         gbuf_stmu_grant_valid;
  slot_ref_t                    gbuf_stmu_grant;
  logic                         stmu_gbuf_grant_ready;
  logic                         stmu_gbuf_slot_valid;
  slot_op_t                     stmu_gbuf_slot_op;
  logic                         gbuf_stmu_slot_ready;
  logic                         kvq_gbuf_dec_valid;
  slot_ref_t                    kvq_gbuf_dec;
  logic                         gbuf_kvq_dec_ready;
  logic         [NUM_CORES-1:0] core_gbuf_dec_valid;
  slot_ref_t    [NUM_CORES-1:0] core_gbuf_dec;
  logic         [NUM_CORES-1:0] gbuf_core_dec_ready;
  // Checked by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [NUM_KV_SLOTS-1:0] gbuf_stmu_kv_idle;
  /* verilator lint_on UNUSEDSIGNAL */

  cit_gbuf dut (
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

  // TESTBENCH STATE
  longint                     cycle;
  int                         errors;
  logic       [         63:0] rng_state;
  mode_e                      mode;
  int                         request_percent    [NUM_CLIENTS];
  int                         window_words;
  gbuf_addr_t                 window_base;
  int                         hot_bank;
  gbuf_addr_t                 raw_words          [          2];
  logic                       alloc_traffic;
  logic                       wait_check;
  int                         cycles_since_reset;

  logic                       client_valid       [NUM_CLIENTS];
  gbuf_addr_t                 client_addr        [NUM_CLIENTS];
  gbuf_word_t                 client_data        [NUM_CLIENTS];
  int                         client_wait        [NUM_CLIENTS];
  int                         client_fires       [NUM_CLIENTS];
  int                         max_wait;
  gbuf_addr_t                 stream_addr        [NUM_CLIENTS];
  int                         kvq_ready_drops;
  int                         kvq_write_yields;
  int                         stream_kvq_stalls;
  int                         stream_kvq_reads;

  gbuf_word_t                 memory_image       [ GBUF_WORDS];
  logic                       memory_known       [ GBUF_WORDS];
  expect_t                    expect_q           [NUM_READERS] [$];
  gbuf_addr_t                 writes_last_cycle  [          $];
  gbuf_addr_t                 writes_this_cycle  [          $];
  gbuf_addr_t                 recent_write_addr  [          $];
  longint                     recent_write_cycle [          $];
  longint                     last_write_cycle   [2][gbuf_addr_t];
  int                         banks_granted_last;

  int                         raw_adjacent_hits;
  int                         forward_hits;
  int                         held_core_reads;
  int                         broadcast_hits;
  int                         same_cycle_cases;
  int                         yield_cases;
  int                         latest_grant_cases;
  int                         checked_reads;
  int                         post_reset_fires;
  logic                       post_reset_watch;

  // Slot model
  logic                       slot_held          [  NUM_SLOTS];
  int                         slot_count         [  NUM_SLOTS];
  slot_gen_t                  slot_gen           [  NUM_SLOTS];
  int                         slot_pending_decs  [  NUM_SLOTS];
  int                         slot_pending_adds  [  NUM_SLOTS];
  logic                       alloc_fired_last;
  logic                       alloc_offered_last;
  logic       [NUM_SLOTS-1:0] alloc_snapshot;
  longint                     allocs_accepted;
  longint                     grants_taken;
  slot_ref_t                  granted_q          [          $];
  logic                       dec_legal          [   NUM_DECS];
  logic                       dec_taken          [   NUM_DECS];  // applied next cycle
  slot_ref_t                  dec_taken_ref      [   NUM_DECS];
  logic                       dec_taken_legal    [   NUM_DECS];
  logic                       op_legal;
  int                         stale_drops;
  int                         applied_decs;
  int                         grants_seen;
  int                         grants_consumed;
  logic                       client_retire      [NUM_CLIENTS];
  logic                       alloc_retire;
  logic                       op_retire;
  logic       [ NUM_DECS-1:0] dec_retire;

  // DRIVE
  always_comb begin
    dma_gbuf_wr_valid    = client_valid[CLIENT_DMA_WR];
    dma_gbuf_wr_req.addr = client_addr[CLIENT_DMA_WR];
    dma_gbuf_wr_req.data = client_data[CLIENT_DMA_WR];
    kvq_gbuf_rd_valid    = client_valid[CLIENT_KVQ_RD];
    kvq_gbuf_rd_req.addr = client_addr[CLIENT_KVQ_RD];
    kvq_gbuf_wr_valid    = client_valid[CLIENT_KVQ_WR];
    kvq_gbuf_wr_req.addr = client_addr[CLIENT_KVQ_WR];
    kvq_gbuf_wr_req.data = client_data[CLIENT_KVQ_WR];
    for (int core = 0; core < NUM_CORES; core++) begin
      core_gbuf_rd_valid[core]    = client_valid[CLIENT_CORE_RD+core];
      core_gbuf_rd_req[core].addr = client_addr[CLIENT_CORE_RD+core];
    end
  end

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR: watchdog expired at cycle %0d", cycle);
      $fatal(1, "gbuf testbench hang");
    end
  end

  // RANDOM NUMBERS
  function automatic logic [63:0] rand64();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state;
  endfunction

  function automatic int rand_below(int limit);
    return int'(rand64() % 64'(limit));
  endfunction

  function automatic gbuf_word_t rand_word();
    gbuf_word_t word;
    for (int part = 0; part < GBUF_WORD_W / 64; part++) begin
      word[part*64+:64] = rand64();
    end
    return word;
  endfunction

  function automatic void fail(string message);
    errors++;
    $display("ERROR: cycle %0d: %s", cycle, message);
  endfunction

  function automatic logic is_write_client(int client);
    return client == CLIENT_DMA_WR || client == CLIENT_KVQ_WR;
  endfunction

  function automatic logic client_ready(int client);
    case (client)
      CLIENT_DMA_WR: return gbuf_dma_wr_ready;
      CLIENT_KVQ_RD: return gbuf_kvq_rd_ready;
      CLIENT_KVQ_WR: return gbuf_kvq_wr_ready;
      default: return gbuf_core_rd_ready[client-CLIENT_CORE_RD];
    endcase
  endfunction

  function automatic logic [NUM_SLOTS-1:0] class_slots(slot_class_e slot_class);
    logic [NUM_SLOTS-1:0] slots;
    slots = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      case (slot_class)
        SLOT_STAGE: slots[slot] = slot < FIRST_Q_SLOT;
        SLOT_Q: slots[slot] = slot >= FIRST_Q_SLOT && slot < FIRST_KV_SLOT;
        SLOT_KV: slots[slot] = slot >= FIRST_KV_SLOT;
        default: slots[slot] = 1'b0;
      endcase
    end
    return slots;
  endfunction

  function automatic logic [NUM_SLOTS-1:0] model_free();
    logic [NUM_SLOTS-1:0] free;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      free[slot] = !slot_held[slot] && slot_count[slot] == 0;
    end
    return free;
  endfunction

  function automatic logic every_class_free(logic [NUM_SLOTS-1:0] free);
    return (|(free & class_slots(SLOT_STAGE))) && (|(free & class_slots(SLOT_Q)))
        && (|(free & class_slots(SLOT_KV)));
  endfunction

  function automatic slot_ref_t dec_port(int dec);
    return (dec == 0) ? kvq_gbuf_dec : core_gbuf_dec[dec-1];
  endfunction

  function automatic logic dec_valid_port(int dec);
    return (dec == 0) ? kvq_gbuf_dec_valid : core_gbuf_dec_valid[dec-1];
  endfunction

  function automatic logic dec_ready_port(int dec);
    return (dec == 0) ? gbuf_kvq_dec_ready : gbuf_core_dec_ready[dec-1];
  endfunction

  function automatic void set_dec(int dec, logic valid, slot_ref_t ref_value);
    if (dec == 0) begin
      kvq_gbuf_dec_valid = valid;
      kvq_gbuf_dec = ref_value;
    end else begin
      core_gbuf_dec_valid[dec-1] = valid;
      core_gbuf_dec[dec-1] = ref_value;
    end
  endfunction

  // MODEL RESET
  function automatic void clear_model();
    for (int reader = 0; reader < NUM_READERS; reader++) begin
      expect_q[reader].delete();
    end
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      client_valid[client] = 1'b0;
      client_wait[client]  = 0;
    end
    // Writes accepted shortly before the reset may have been dropped from their queue.
    foreach (recent_write_addr[index]) begin
      memory_known[recent_write_addr[index]] = 1'b0;
    end
    recent_write_addr.delete();
    recent_write_cycle.delete();
    writes_last_cycle.delete();
    banks_granted_last = 0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      slot_held[slot] = 1'b0;
      slot_count[slot] = 0;
      slot_gen[slot] = '0;
      slot_pending_decs[slot] = 0;
      slot_pending_adds[slot] = 0;
    end
    alloc_fired_last = 1'b0;
    alloc_offered_last = 1'b0;
    allocs_accepted = 0;
    grants_taken = 0;
    granted_q.delete();
    grants_consumed = 0;
    stmu_gbuf_alloc_valid = 1'b0;
    stmu_gbuf_slot_valid = 1'b0;
    op_legal = 1'b0;
    for (int dec = 0; dec < NUM_DECS; dec++) begin
      set_dec(dec, 1'b0, '0);
      dec_legal[dec] = 1'b0;
      dec_taken[dec] = 1'b0;
    end
    cycles_since_reset = 0;
    for (int client = 0; client < NUM_CLIENTS; client++) client_retire[client] = 1'b0;
    alloc_retire = 1'b0;
    op_retire = 1'b0;
    dec_retire = '0;
  endfunction

  // SAMPLE AND CHECK
  // Runs mid-cycle on settled inputs: records this cycle's handshakes, checks
  // responses due now and advances the reference models.
  function automatic void sample_cycle();
    int                          accesses;
    logic                        fire        [NUM_CLIENTS];
    logic       [GBUF_BANKS-1:0] banks;
    logic                        head_grant  [NUM_CLIENTS];
    logic                        head_valid  [NUM_CLIENTS];
    gbuf_addr_t                  head_addr   [NUM_CLIENTS];
    logic                        rdata_valid;
    gbuf_word_t                  rdata;
    expect_t                     entry;
    gbuf_addr_t                  address;

    if (!rst_n) begin
      if (gbuf_dma_wr_ready || gbuf_kvq_rd_ready || gbuf_kvq_wr_ready || (|gbuf_core_rd_ready)
          || gbuf_kvq_rdata_valid || (|gbuf_core_rdata_valid) || gbuf_stmu_alloc_ready
          || gbuf_stmu_grant_valid || gbuf_stmu_slot_ready || gbuf_kvq_dec_ready
          || (|gbuf_core_dec_ready)) begin
        fail("valid or ready output high during reset");
      end
      return;
    end

    // Responses: the quantizer's exactly GBUF_RD_LATENCY cycles after its request, a core's in
    // request order and no earlier than that
    for (int reader = 0; reader < NUM_READERS; reader++) begin
      rdata_valid = (reader == 0) ? gbuf_kvq_rdata_valid : gbuf_core_rdata_valid[reader-1];
      rdata = (reader == 0) ? gbuf_kvq_rdata : gbuf_core_rdata[reader-1];
      if (rdata_valid && (expect_q[reader].size() == 0)) begin
        fail($sformatf("reader %0d: response without a request", reader));
      end else if (rdata_valid && (expect_q[reader][0].due > cycle)) begin
        fail($sformatf("reader %0d: response for word 0x%0h early", reader,
                       expect_q[reader][0].addr));
        void'(expect_q[reader].pop_front());
      end else if (rdata_valid) begin
        entry = expect_q[reader].pop_front();
        if (reader == 0 && entry.due != cycle) begin
          fail($sformatf("reader 0: response for word 0x%0h late", entry.addr));
        end else if (entry.known && rdata !== entry.data) begin
          fail($sformatf("reader %0d: word 0x%0h read wrong data", reader, entry.addr));
          $display("  read     0x%0h", rdata);
          $display("  expected 0x%0h", entry.data);
        end else if (entry.known) begin
          checked_reads++;
        end
      end
      if (expect_q[reader].size() > 0) begin
        if ((reader == 0 && expect_q[reader][0].due <= cycle)
            || (expect_q[reader][0].due + longint'(CORE_LATE_LIMIT) < cycle)) begin
          fail($sformatf("reader %0d: response for word 0x%0h missing", reader,
                         expect_q[reader][0].addr));
          void'(expect_q[reader].pop_front());
        end
      end
    end

    // Bank accesses of last cycle's grants
    accesses = $countones(dut.bank_access_s1);
    if (accesses != banks_granted_last) begin
      fail($sformatf("%0d bank accesses for %0d granted banks", accesses, banks_granted_last));
    end

    // Grants at the queue heads
    banks = '0;
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      head_grant[client] = dut.u_xbar.client_grant_s0[client];
      head_valid[client] = dut.u_xbar.client_valid_s0[client];
      head_addr[client]  = dut.u_xbar.head_addr_s0[client];
      if (head_grant[client]) banks[head_addr[client][GBUF_BANK_W-1:0]] = 1'b1;
    end
    banks_granted_last = $countones(banks);

    // Cores asking for one word are granted together
    for (int first = CLIENT_CORE_RD; first < NUM_CLIENTS; first++) begin
      for (int second = first + 1; second < NUM_CLIENTS; second++) begin
        if (head_valid[first] && head_valid[second] && head_addr[first] == head_addr[second]
            && head_grant[first] != head_grant[second]) begin
          fail($sformatf("clients %0d and %0d split on one word", first, second));
        end
      end
    end

    // Same-bank grants must be core reads of one word
    for (int first = 0; first < NUM_CLIENTS; first++) begin
      for (int second = first + 1; second < NUM_CLIENTS; second++) begin
        if (head_grant[first] && head_grant[second]
            && head_addr[first][GBUF_BANK_W-1:0] == head_addr[second][GBUF_BANK_W-1:0]) begin
          if (first < CLIENT_CORE_RD || head_addr[first] != head_addr[second]) begin
            fail($sformatf("clients %0d and %0d granted one bank in one cycle", first, second));
          end
        end
      end
    end

    // Quantizer reads served from a queued write, and core reads held behind an older write
    if (dut.u_xbar.forward_valid_s1) forward_hits++;
    held_core_reads += $countones(
        dut.u_xbar.core_blocked_s0 & dut.u_xbar.head_valid_s0[CLIENT_CORE_RD+:NUM_CORES]
    );

    if (head_grant[CLIENT_CORE_RD] && head_grant[CLIENT_CORE_RD+1] && head_grant[CLIENT_CORE_RD+2]
        && head_grant[CLIENT_CORE_RD+3]
        && head_addr[CLIENT_CORE_RD] == head_addr[CLIENT_CORE_RD+1]
        && head_addr[CLIENT_CORE_RD] == head_addr[CLIENT_CORE_RD+2]
        && head_addr[CLIENT_CORE_RD] == head_addr[CLIENT_CORE_RD+3]) begin
      broadcast_hits++;
    end

    // Quantizer ready drops, and its stalls in an address-order stream
    if (cycles_since_reset > 1 && !gbuf_kvq_rd_ready
        && 32'(dut.u_xbar.queue_count_q[CLIENT_KVQ_RD]) != GBUF_REQ_DEPTH) begin
      kvq_ready_drops++;
    end
    if (dut.u_xbar.write_yield_s0) kvq_write_yields++;
    if (mode == MODE_STREAM && client_valid[CLIENT_KVQ_RD]) begin
      if (gbuf_kvq_rd_ready) stream_kvq_reads++;
      else stream_kvq_stalls++;
    end

    // Handshakes
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      fire[client] = client_valid[client] && client_ready(client);
      if (client_valid[client] && !fire[client]) begin
        if (wait_check && cycles_since_reset > 0) begin
          client_wait[client]++;
          if (client_wait[client] > max_wait) max_wait = client_wait[client];
          if (client_wait[client] > WAIT_LIMIT) begin
            fail($sformatf("client %0d waited %0d cycles", client, client_wait[client]));
          end
        end
      end
      if (fire[client]) begin
        client_wait[client] = 0;
        client_fires[client]++;
        if (post_reset_watch) post_reset_fires++;
      end
    end

    // Reads see every write accepted in an earlier cycle. A write accepted in the cycle of a read
    // or while it is outstanding may or may not be seen.
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      if (fire[client] && !is_write_client(client)) begin
        address = client_addr[client];
        entry.due = cycle + longint'(GBUF_RD_LATENCY);
        entry.known = memory_known[address];
        entry.addr = address;
        entry.data = memory_image[address];
        expect_q[(client==CLIENT_KVQ_RD)?0 : client-CLIENT_CORE_RD+1].push_back(entry);
        foreach (writes_last_cycle[index]) begin
          if (writes_last_cycle[index] == address && entry.known) raw_adjacent_hits++;
        end
      end
    end
    writes_this_cycle.delete();
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      if (fire[client] && is_write_client(client)) begin
        int writer;
        address = client_addr[client];
        writer = (client == CLIENT_DMA_WR) ? 0 : 1;
        memory_image[address] = client_data[client];
        memory_known[address] = 1'b1;
        if (last_write_cycle[1-writer].exists(address)
            && cycle - last_write_cycle[1-writer][address] < WRITE_WINDOW) begin
          memory_known[address] = 1'b0;
        end
        last_write_cycle[writer][address] = cycle;
        for (int reader = 0; reader < NUM_READERS; reader++) begin
          foreach (expect_q[reader][index]) begin
            if (expect_q[reader][index].addr == address) expect_q[reader][index].known = 1'b0;
          end
        end
        writes_this_cycle.push_back(address);
        recent_write_addr.push_back(address);
        recent_write_cycle.push_back(cycle);
      end
    end
    writes_last_cycle = writes_this_cycle;
    while (recent_write_cycle.size() > 0 && cycle - recent_write_cycle[0] >= WRITE_WINDOW) begin
      void'(recent_write_cycle.pop_front());
      void'(recent_write_addr.pop_front());
    end

    for (int client = 0; client < NUM_CLIENTS; client++) begin
      client_retire[client] = fire[client];
    end

    sample_slots();
    cycles_since_reset++;
  endfunction

  function automatic void sample_slots();
    logic      [NUM_SLOTS-1:0] free;
    logic      [NUM_SLOTS-1:0] candidates;
    logic                      alloc_fire;
    slot_ref_t                 dec_ref;
    int                        slot;

    // Grant of last cycle's alloc
    if (gbuf_stmu_grant_valid != (alloc_fired_last || allocs_accepted > grants_taken)) begin
      fail("grant valid does not match the accepted allocs");
    end
    if (alloc_fired_last) begin
      slot = int'(gbuf_stmu_grant.slot);
      if (!gbuf_stmu_grant_valid) begin
        fail("grant missing after an accepted alloc");
      end else if (slot >= NUM_SLOTS || !alloc_snapshot[slot]) begin
        fail($sformatf("slot %0d granted but not a free slot of the class", slot));
      end else begin
        if (gbuf_stmu_grant.gen != slot_gen[slot] + slot_gen_t'(1)) begin
          fail($sformatf("slot %0d gen %0d after %0d", slot, gbuf_stmu_grant.gen, slot_gen[slot]));
        end
        slot_held[slot]  = 1'b1;
        slot_count[slot] = 0;
        slot_gen[slot]   = gbuf_stmu_grant.gen;
        grants_seen++;
      end
      allocs_accepted++;
    end

    // KV idle vector, low while a decrement of the slot waits in the input register
    for (int index = 0; index < NUM_KV_SLOTS; index++) begin
      if (gbuf_stmu_kv_idle[index] != (slot_count[FIRST_KV_SLOT+index] == 0)) begin
        fail($sformatf("KV slot %0d idle bit %0d with count %0d", index, gbuf_stmu_kv_idle[index],
                       slot_count[FIRST_KV_SLOT+index]));
      end
    end

    // Alloc handshake
    free = model_free();
    candidates = free & class_slots(stmu_gbuf_alloc_class);
    alloc_fire = stmu_gbuf_alloc_valid && gbuf_stmu_alloc_ready;
    if (alloc_fire && candidates == '0) begin
      fail("alloc accepted with no free slot of its class");
    end
    // The registered ready may refuse a request in its first cycle unless every class has a
    // free slot, and it waits for the grant register to empty.
    if (stmu_gbuf_alloc_valid && !gbuf_stmu_alloc_ready && candidates != '0
        && !gbuf_stmu_grant_valid && (alloc_offered_last || every_class_free(free))
        && cycles_since_reset > 0) begin
      fail("alloc held back while a slot of its class is free");
    end
    if (gbuf_stmu_alloc_ready && gbuf_stmu_grant_valid) begin
      fail("alloc ready with the grant register full");
    end
    alloc_offered_last = stmu_gbuf_alloc_valid && !gbuf_stmu_alloc_ready;
    alloc_fired_last = alloc_fire;
    alloc_snapshot = candidates;
    alloc_retire = alloc_fire;

    // Op and decrements
    op_retire = 1'b0;
    dec_retire = '0;
    if (stmu_gbuf_slot_valid && gbuf_stmu_slot_ready) begin
      slot = int'(stmu_gbuf_slot_op.slot);
      if (slot_gen[slot] == stmu_gbuf_slot_op.gen) begin
        if (stmu_gbuf_slot_op.op == SLOT_OP_ADD) begin
          slot_count[slot] += int'(stmu_gbuf_slot_op.count);
          if (op_legal) slot_pending_adds[slot] -= int'(stmu_gbuf_slot_op.count);
        end else begin
          slot_held[slot] = 1'b0;
        end
      end else begin
        stale_drops++;
      end
      op_retire = 1'b1;
    end
    // A decrement is applied the cycle after its handshake, against the generation of then.
    for (int dec = 0; dec < NUM_DECS; dec++) begin
      if (dec_taken[dec]) begin
        slot = int'(dec_taken_ref[dec].slot);
        if (slot_gen[slot] == dec_taken_ref[dec].gen) begin
          slot_count[slot]--;
          applied_decs++;
        end else begin
          stale_drops++;
        end
        if (dec_taken_legal[dec]) slot_pending_decs[slot]--;
      end
      dec_taken[dec] = 1'b0;
      if (dec_valid_port(dec) && dec_ready_port(dec)) begin
        dec_taken[dec] = 1'b1;
        dec_taken_ref[dec] = dec_port(dec);
        dec_taken_legal[dec] = dec_legal[dec];
        dec_retire[dec] = 1'b1;
      end
    end
    for (int index = 0; index < NUM_SLOTS; index++) begin
      if (slot_count[index] < 0) fail($sformatf("testbench drove slot %0d below zero", index));
    end

    // Grant handshake
    if (gbuf_stmu_grant_valid && stmu_gbuf_grant_ready) begin
      granted_q.push_back(gbuf_stmu_grant);
      grants_taken++;
    end
  endfunction

  // Requests that were accepted at the last edge leave the ports.
  function automatic void retire();
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      if (client_retire[client]) client_valid[client] = 1'b0;
      client_retire[client] = 1'b0;
    end
    if (alloc_retire) stmu_gbuf_alloc_valid = 1'b0;
    if (op_retire) begin
      stmu_gbuf_slot_valid = 1'b0;
      op_legal = 1'b0;
    end
    for (int dec = 0; dec < NUM_DECS; dec++) begin
      if (dec_retire[dec]) begin
        set_dec(dec, 1'b0, dec_port(dec));
        dec_legal[dec] = 1'b0;
      end
    end
    alloc_retire = 1'b0;
    op_retire = 1'b0;
    dec_retire = '0;
  endfunction

  // CYCLE
  // One process samples just after the falling edge and drives just after the
  // rising edge; the test sequence waits on its cycle event.
  event cycle_done;

  always begin
    @(negedge clk);
    #1;
    sample_cycle();
    @(posedge clk);
    #1;
    cycle++;
    retire();
    if (mode != MODE_IDLE) drive_traffic();
    if (alloc_traffic) drive_slots();
    ->cycle_done;
  end

  task automatic tick();
    @(cycle_done);
  endtask

  task automatic ticks(int count);
    repeat (count) tick();
  endtask

  // TRAFFIC
  function automatic gbuf_addr_t pick_address();
    gbuf_addr_t address;
    case (mode)
      MODE_HOTSPOT: begin
        address = gbuf_addr_t'(rand_below(8) * GBUF_BANKS + hot_bank);
      end
      MODE_RAW: begin
        address = raw_words[rand_below(2)];
      end
      default: begin
        address = window_base + gbuf_addr_t'(rand_below(window_words));
      end
    endcase
    return address;
  endfunction

  function automatic void drive_traffic();
    logic       cores_idle;
    gbuf_addr_t shared;
    // Stream: the quantizer and the cores read in address order, each core with a pause now
    // and then, beside random writes
    if (mode == MODE_STREAM) begin
      for (int client = CLIENT_KVQ_RD; client < NUM_CLIENTS; client++) begin
        if (client == CLIENT_KVQ_WR || client_valid[client]) continue;
        if (client != CLIENT_KVQ_RD && rand_below(100) < 3) continue;
        client_valid[client] = 1'b1;
        client_addr[client]  = stream_addr[client];
        stream_addr[client]  = stream_addr[client] + gbuf_addr_t'(1);
      end
    end
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      if (mode == MODE_STREAM && client != CLIENT_DMA_WR && client != CLIENT_KVQ_WR) continue;
      if (!client_valid[client] && rand_below(100) < request_percent[client]) begin
        if (mode == MODE_BROADCAST && client >= CLIENT_CORE_RD) continue;
        client_valid[client] = 1'b1;
        client_addr[client]  = pick_address();
        client_data[client]  = rand_word();
      end
    end

    // Broadcast: the four cores ask for one word in the same cycle
    if (mode == MODE_BROADCAST) begin
      cores_idle = 1'b1;
      for (int core = 0; core < NUM_CORES; core++) begin
        if (client_valid[CLIENT_CORE_RD+core]) cores_idle = 1'b0;
      end
      if (cores_idle && rand_below(100) < 70) begin
        shared = pick_address();
        for (int core = 0; core < NUM_CORES; core++) begin
          client_valid[CLIENT_CORE_RD+core] = 1'b1;
          client_addr[CLIENT_CORE_RD+core]  = shared;
        end
      end
    end
  endfunction

  function automatic void set_traffic(mode_e new_mode, int percent);
    mode = new_mode;
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      request_percent[client] = percent;
    end
  endfunction

  // Random slot traffic follows the slot rules: ops and decrements with the
  // current generation go to held slots only, within the count, and stale ones
  // use an older generation.
  function automatic void drive_slots();
    slot_id_t  slot;
    slot_ref_t dec_ref;
    int        add;
    logic      choose_add;

    if (!stmu_gbuf_alloc_valid && rand_below(100) < 25) begin
      stmu_gbuf_alloc_valid = 1'b1;
      stmu_gbuf_alloc_class = slot_class_e'(rand_below(3));
    end
    stmu_gbuf_grant_ready = rand_below(100) < 70;

    if (!stmu_gbuf_slot_valid && rand_below(100) < 40) begin
      slot = slot_id_t'(rand_below(NUM_SLOTS));
      stmu_gbuf_slot_op.slot = slot;
      if (slot_held[slot] && rand_below(100) < 85) begin
        stmu_gbuf_slot_op.gen = slot_gen[slot];
        add = 1 + rand_below(3);
        choose_add = rand_below(100) < 60;
        if (choose_add && slot_count[slot] + slot_pending_adds[slot] + add <= COUNT_MAX) begin
          stmu_gbuf_slot_op.op = SLOT_OP_ADD;
          stmu_gbuf_slot_op.count = REF_W'(add);
          slot_pending_adds[slot] += add;
        end else begin
          stmu_gbuf_slot_op.op = SLOT_OP_RELEASE;
          stmu_gbuf_slot_op.count = '0;
        end
        stmu_gbuf_slot_valid = 1'b1;
        op_legal = 1'b1;
      end else begin
        stmu_gbuf_slot_op.gen = slot_gen[slot] - slot_gen_t'(1 + rand_below(3));
        stmu_gbuf_slot_op.op = slot_op_e'(rand_below(2));
        stmu_gbuf_slot_op.count = REF_W'(rand_below(COUNT_MAX + 1));
        stmu_gbuf_slot_valid = 1'b1;
        op_legal = 1'b0;
      end
    end

    for (int dec = 0; dec < NUM_DECS; dec++) begin
      if (!dec_valid_port(dec) && rand_below(100) < 40) begin
        slot = slot_id_t'(rand_below(NUM_SLOTS));
        dec_ref.slot = slot;
        if (slot_count[slot] - slot_pending_decs[slot] > 0 && rand_below(100) < 85) begin
          dec_ref.gen = slot_gen[slot];
          slot_pending_decs[slot]++;
          dec_legal[dec] = 1'b1;
        end else begin
          dec_ref.gen = slot_gen[slot] - slot_gen_t'(1 + rand_below(3));
          dec_legal[dec] = 1'b0;
        end
        set_dec(dec, 1'b1, dec_ref);
      end
    end
  endfunction

  // DIRECTED SLOT STEPS
  function automatic slot_ref_t make_ref(slot_id_t slot, slot_gen_t gen);
    slot_ref_t ref_value;
    ref_value.slot = slot;
    ref_value.gen  = gen;
    return ref_value;
  endfunction

  // Waits for the next grant of the directed sequence, raising an alloc only
  // when none is already pending.
  task automatic alloc_slot(slot_class_e slot_class, output slot_ref_t granted);
    int timeout;
    stmu_gbuf_grant_ready = 1'b1;
    if (granted_q.size() == grants_consumed && !stmu_gbuf_alloc_valid && !alloc_fired_last) begin
      stmu_gbuf_alloc_valid = 1'b1;
      stmu_gbuf_alloc_class = slot_class;
    end
    timeout = 0;
    while (granted_q.size() == grants_consumed && timeout <= 10) begin
      tick();
      timeout++;
    end
    if (granted_q.size() == grants_consumed) begin
      fail($sformatf("alloc of class %0d not granted", slot_class));
      granted = '0;
    end else begin
      granted = granted_q[grants_consumed];
      grants_consumed++;
    end
  endtask

  task automatic expect_blocked(slot_class_e slot_class, int count);
    stmu_gbuf_grant_ready = 1'b1;
    if (!stmu_gbuf_alloc_valid) begin
      stmu_gbuf_alloc_valid = 1'b1;
      stmu_gbuf_alloc_class = slot_class;
    end
    repeat (count) begin
      tick();
      if (granted_q.size() != grants_consumed) begin
        fail($sformatf("alloc of class %0d granted with no free slot", slot_class));
      end
    end
  endtask

  task automatic expect_grant(slot_id_t slot, slot_gen_t gen);
    slot_ref_t granted;
    alloc_slot(stmu_gbuf_alloc_class, granted);
    if (granted.slot != slot || granted.gen != gen) begin
      fail($sformatf("grant %0d/%0d, expected %0d/%0d", granted.slot, granted.gen, slot, gen));
    end
  endtask

  task automatic send_op(slot_op_e op, slot_ref_t target, logic [REF_W-1:0] count);
    stmu_gbuf_slot_valid = 1'b1;
    stmu_gbuf_slot_op.op = op;
    stmu_gbuf_slot_op.slot = target.slot;
    stmu_gbuf_slot_op.gen = target.gen;
    stmu_gbuf_slot_op.count = count;
    op_legal = 1'b0;
  endtask

  task automatic send_decs(logic [NUM_DECS-1:0] mask, slot_ref_t target);
    for (int dec = 0; dec < NUM_DECS; dec++) begin
      if (mask[dec]) begin
        set_dec(dec, 1'b1, target);
        dec_legal[dec] = 1'b0;
      end
    end
  endtask

  task automatic settle_slots();
    int timeout;
    timeout = 0;
    do begin
      tick();
      timeout++;
    end while ((stmu_gbuf_slot_valid || kvq_gbuf_dec_valid || (|core_gbuf_dec_valid)) &&
               timeout < 20);
    if (timeout >= 20) fail("slot op or decrement not accepted");
  endtask

  task automatic fill_class(slot_class_e slot_class, int count, output slot_ref_t refs[$]);
    slot_ref_t granted;
    refs.delete();
    for (int index = 0; index < count; index++) begin
      alloc_slot(slot_class, granted);
      refs.push_back(granted);
      if (granted.gen != slot_gen_t'(1)) begin
        fail($sformatf("first grant of slot %0d after reset has gen %0d", granted.slot, granted.gen
             ));
      end
      if (!class_slots(slot_class) [granted.slot]) begin
        fail($sformatf("slot %0d outside class %0d", granted.slot, slot_class));
      end
    end
  endtask

  task automatic slot_directed();
    slot_ref_t stage_refs[$];
    slot_ref_t q_refs[$];
    slot_ref_t kv_refs[$];
    slot_ref_t target;
    slot_ref_t stale;

    // Exhaust each class, then free one slot to release the waiting alloc
    fill_class(SLOT_STAGE, NUM_STAGE_SLOTS, stage_refs);
    expect_blocked(SLOT_STAGE, 20);
    send_op(SLOT_OP_RELEASE, stage_refs[2], 0);
    settle_slots();
    expect_grant(stage_refs[2].slot, stage_refs[2].gen + 1'b1);

    fill_class(SLOT_Q, NUM_Q_SLOTS, q_refs);
    expect_blocked(SLOT_Q, 20);
    send_op(SLOT_OP_RELEASE, q_refs[0], 0);
    settle_slots();
    expect_grant(q_refs[0].slot, q_refs[0].gen + 1'b1);

    fill_class(SLOT_KV, NUM_KV_SLOTS, kv_refs);
    expect_blocked(SLOT_KV, 20);

    // Stale decrements and ops are dropped
    target = kv_refs[5];
    stale = target;
    stale.gen = target.gen - 1'b1;
    send_op(SLOT_OP_ADD, target, 2);
    settle_slots();
    send_op(SLOT_OP_RELEASE, target, 0);
    settle_slots();
    send_decs('1, stale);
    send_op(SLOT_OP_ADD, stale, 3);
    settle_slots();
    expect_blocked(SLOT_KV, 10);
    send_decs(5'b00011, target);
    settle_slots();
    expect_grant(target.slot, target.gen + 1'b1);
    target.gen = target.gen + 1'b1;

    // Five decrements and an add in one cycle
    send_op(SLOT_OP_ADD, target, 4);
    settle_slots();
    send_op(SLOT_OP_ADD, target, 1);
    send_decs('1, target);
    settle_slots();
    expect_blocked(SLOT_KV, 10);
    send_op(SLOT_OP_RELEASE, target, 0);
    settle_slots();
    expect_grant(target.slot, target.gen + 1'b1);
    target.gen = target.gen + 1'b1;

    // An add in the cycle of four decrements, which reach the count a cycle after the add
    send_op(SLOT_OP_ADD, target, 4);
    settle_slots();
    send_op(SLOT_OP_ADD, target, 3);
    send_decs(5'b01111, target);
    settle_slots();
    send_decs(5'b00111, target);
    settle_slots();
    send_op(SLOT_OP_RELEASE, target, 0);
    settle_slots();
    expect_grant(target.slot, target.gen + 1'b1);
    target.gen = target.gen + 1'b1;

    // Five decrements and the release in one cycle free the slot
    send_op(SLOT_OP_ADD, target, 5);
    settle_slots();
    send_op(SLOT_OP_RELEASE, target, 0);
    send_decs('1, target);
    settle_slots();
    expect_grant(target.slot, target.gen + 1'b1);
    target.gen = target.gen + 1'b1;

    // A stale release leaves the slot held
    stale = target;
    stale.gen = target.gen + 1'b1;
    send_op(SLOT_OP_RELEASE, stale, 0);
    settle_slots();
    expect_blocked(SLOT_KV, 10);

    // A stale add does not hold back the free
    stale.gen = target.gen - 1'b1;
    send_op(SLOT_OP_ADD, stale, 2);
    settle_slots();
    send_op(SLOT_OP_RELEASE, target, 0);
    settle_slots();
    expect_grant(target.slot, target.gen + 1'b1);
    target.gen = target.gen + 1'b1;

    // Generation wraps over many grants of one slot
    for (int round = 0; round < 20; round++) begin
      send_op(SLOT_OP_RELEASE, target, 0);
      settle_slots();
      expect_grant(target.slot, target.gen + 1'b1);
      target.gen = target.gen + 1'b1;
    end

    // Release everything
    foreach (stage_refs[index]) begin
      if (index != 2) send_op(SLOT_OP_RELEASE, stage_refs[index], 0);
      else send_op(SLOT_OP_RELEASE, make_ref(stage_refs[2].slot, stage_refs[2].gen + 1'b1), 0);
      settle_slots();
    end
    foreach (q_refs[index]) begin
      if (index != 0) send_op(SLOT_OP_RELEASE, q_refs[index], 0);
      else send_op(SLOT_OP_RELEASE, make_ref(q_refs[0].slot, q_refs[0].gen + 1'b1), 0);
      settle_slots();
    end
    foreach (kv_refs[index]) begin
      if (kv_refs[index].slot != target.slot) begin
        send_op(SLOT_OP_RELEASE, kv_refs[index], 0);
        settle_slots();
      end
    end
    send_op(SLOT_OP_RELEASE, target, 0);
    settle_slots();
    stmu_gbuf_alloc_valid = 1'b0;
    ticks(2);
    if (model_free() != '1) fail("slots still held after the directed sequence");
  endtask

  // WRITE GRANTED AS A READ IS ACCEPTED
  // A core read of a word is accepted in the cycle a queued write of that word is granted. The
  // granted write must not count as queued ahead of the read. With both write clients on the
  // word, one write waits for the bank and must still count.
  task automatic write_grant_read(int core, int writer_client, logic both_writers);
    int         reader_client;
    int         other_client;
    int         seen_writer;
    int         expected_older;
    gbuf_addr_t word;
    logic       met;
    int         waited;

    reader_client = CLIENT_CORE_RD + core;
    other_client = (writer_client == CLIENT_DMA_WR) ? CLIENT_KVQ_WR : CLIENT_DMA_WR;
    word = gbuf_addr_t'(rand_below(GBUF_WORDS));

    // Writes accepted in one cycle, so they are queued in the next
    client_valid[writer_client] = 1'b1;
    client_addr[writer_client]  = word;
    client_data[writer_client]  = rand_word();
    if (both_writers) begin
      client_valid[other_client] = 1'b1;
      client_addr[other_client]  = word;
      client_data[other_client]  = rand_word();
    end
    tick();
    if (client_valid[writer_client] || (both_writers && client_valid[other_client])) begin
      fail("directed write not accepted at once");
    end

    // The read is offered in the cycle the first write reaches the head of its queue
    client_valid[reader_client] = 1'b1;
    client_addr[reader_client]  = word;
    @(negedge clk);
    #2;
    met = gbuf_core_rd_ready[core] && (dut.u_xbar.client_grant_s0[CLIENT_DMA_WR]
        || dut.u_xbar.client_grant_s0[CLIENT_KVQ_WR]);
    seen_writer = dut.u_xbar.client_grant_s0[CLIENT_DMA_WR] ? 0 : 1;
    expected_older = both_writers ? 1 : 0;
    if (!met) begin
      fail($sformatf("core %0d read not accepted in the cycle of a write grant", core));
    end
    tick();

    // Counts of the accepted read: the granted write is gone, a waiting one is ahead
    @(negedge clk);
    #2;
    if (met && dut.u_xbar.queue_count_q[reader_client] != '0) begin
      if (32'(dut.u_xbar.core_older_q[core][0][seen_writer]) != 0) begin
        fail($sformatf("core %0d read counts the write granted as it was accepted", core));
      end
      if (32'(dut.u_xbar.core_older_q[core][0][1-seen_writer]) != expected_older) begin
        fail($sformatf("core %0d read counts %0d writes of the other client, expected %0d", core,
                       dut.u_xbar.core_older_q[core][0][1-seen_writer], expected_older));
      end
      same_cycle_cases++;
    end
    tick();

    // The read is served
    waited = 0;
    while (expect_q[core+1].size() > 0 && waited < 4 * WAIT_LIMIT) begin
      tick();
      waited++;
    end
    if (expect_q[core+1].size() > 0) begin
      fail($sformatf("core %0d read behind a granted write never served", core));
    end
    ticks(2);
  endtask

  task automatic write_grant_read_directed();
    for (int core = 0; core < NUM_CORES; core++) begin
      write_grant_read(core, CLIENT_DMA_WR, 1'b0);
      write_grant_read(core, CLIENT_KVQ_WR, 1'b0);
      write_grant_read(core, CLIENT_DMA_WR, 1'b1);
    end
    if (same_cycle_cases != 3 * NUM_CORES) begin
      fail($sformatf("only %0d of %0d same-cycle write and read cases reached", same_cycle_cases,
                     3 * NUM_CORES));
    end
  endtask

  // YIELD PAST A WAITING READ
  // Two quantizer writes queue on one bank behind a quantizer read, and a core read of a word
  // written by one of them arrives while the first write yields to the DMA. From then on the
  // core read waits for that write, and the second write's yield must go to the DMA head that
  // lost to the first write, never to the waiting read. With dma_word set the older write of
  // the word is the DMA's second entry instead, which must not wait for the read's turn.
  task automatic check_step(int step, int client, logic granted);
    if (dut.u_xbar.client_grant_s0[client] != granted) begin
      fail($sformatf("yield case cycle %0d: client %0d grant %0d, expected %0d", step, client,
                     dut.u_xbar.client_grant_s0[client], granted));
    end
  endtask

  task automatic yield_past_waiting_read(int core, logic dma_word);
    int         reader_client;
    int         bank;
    gbuf_addr_t words             [5];
    logic       known;

    reader_client = CLIENT_CORE_RD + core;
    bank = rand_below(GBUF_BANKS);
    for (int index = 0; index < 5; index++) begin
      words[index] = gbuf_addr_t'((128 + 16 * core + 2 * index + (dma_word ? 1 : 0)) * GBUF_BANKS
          + bank);
    end

    // Cycle 0: the first write, the quantizer read and the first DMA write are accepted
    client_valid[CLIENT_KVQ_WR] = 1'b1;
    client_addr[CLIENT_KVQ_WR]  = words[0];
    client_data[CLIENT_KVQ_WR]  = rand_word();
    client_valid[CLIENT_KVQ_RD] = 1'b1;
    client_addr[CLIENT_KVQ_RD]  = words[1];
    client_valid[CLIENT_DMA_WR] = 1'b1;
    client_addr[CLIENT_DMA_WR]  = words[2];
    client_data[CLIENT_DMA_WR]  = rand_word();
    tick();

    // Cycle 1: the read takes the bank, and the second writes are accepted
    client_valid[CLIENT_KVQ_WR] = 1'b1;
    client_addr[CLIENT_KVQ_WR]  = dma_word ? words[4] : words[3];
    client_data[CLIENT_KVQ_WR]  = rand_word();
    client_valid[CLIENT_DMA_WR] = 1'b1;
    client_addr[CLIENT_DMA_WR]  = dma_word ? words[3] : words[4];
    client_data[CLIENT_DMA_WR]  = rand_word();
    @(negedge clk);
    #2;
    if (!(gbuf_kvq_wr_ready && gbuf_dma_wr_ready)) fail("yield case: second writes not accepted");
    check_step(1, CLIENT_KVQ_RD, 1'b1);
    check_step(1, CLIENT_KVQ_WR, 1'b0);
    check_step(1, CLIENT_DMA_WR, 1'b0);
    tick();

    // Cycle 2: the first write yields to the DMA, and the core read of words[3] is accepted
    client_valid[reader_client] = 1'b1;
    client_addr[reader_client]  = words[3];
    @(negedge clk);
    #2;
    if (!gbuf_core_rd_ready[core]) fail("yield case: core read not accepted");
    if (!dut.u_xbar.write_yield_s0) fail("yield case: first write did not yield");
    check_step(2, CLIENT_DMA_WR, 1'b1);
    check_step(2, CLIENT_KVQ_WR, 1'b0);
    tick();

    // Cycle 3: the first write takes the bank, and the read waits
    @(negedge clk);
    #2;
    if (!dut.u_xbar.core_blocked_s0[core]) fail("yield case: core read not waiting in cycle 3");
    check_step(3, CLIENT_KVQ_WR, 1'b1);
    check_step(3, CLIENT_DMA_WR, 1'b0);
    check_step(3, reader_client, 1'b0);
    tick();

    // Cycle 4: the second write yields to the DMA head, never to the waiting read
    @(negedge clk);
    #2;
    if (!dut.u_xbar.write_yield_s0) fail("yield case: second write did not yield");
    if (!dut.u_xbar.core_blocked_s0[core]) fail("yield case: core read not waiting in cycle 4");
    check_step(4, CLIENT_DMA_WR, 1'b1);
    check_step(4, CLIENT_KVQ_WR, 1'b0);
    check_step(4, reader_client, 1'b0);
    tick();

    // Cycle 5: the second write takes the bank, and in cycle 6 the read follows it
    @(negedge clk);
    #2;
    check_step(5, CLIENT_KVQ_WR, 1'b1);
    check_step(5, reader_client, 1'b0);
    known = expect_q[core+1].size() == 1 && expect_q[core+1][0].known;
    tick();
    @(negedge clk);
    #2;
    check_step(6, reader_client, 1'b1);
    if (!known) fail("yield case: the word of the core read is not known to the model");
    tick();
    ticks(GBUF_RD_LATENCY + 2);
    if (expect_q[core+1].size() > 0) fail("yield case: core read not served");
    yield_cases++;
    ticks(2);
  endtask

  task automatic yield_past_waiting_read_directed();
    for (int core = 0; core < NUM_CORES; core++) begin
      yield_past_waiting_read(core, 1'b0);
      yield_past_waiting_read(core, 1'b1);
    end
    if (yield_cases != 2 * NUM_CORES) begin
      fail($sformatf("only %0d of %0d yield cases past a waiting read ran", yield_cases,
                     2 * NUM_CORES));
    end
  endtask

  // LATEST DMA GRANT
  // Plays the worst case of the DMA head's wait on one bank. From cycle 0 the DMA head and four
  // core heads wait on the bank, and the DMA is last in the round robin. The quantizer reads in
  // cycle 0, its write head that yielded in cycle -1 takes cycle 1, and then three reads, a core
  // grant and a write head that needs no yield repeat until the DMA head is granted in cycle 25.
  // A DMA beat held at the port behind the full queue is accepted in cycle 26.
  function automatic gbuf_addr_t bank_word(int bank, int row);
    return gbuf_addr_t'(row * GBUF_BANKS + bank);
  endfunction

  function automatic int latest_grant_winner(int step);
    int phase;
    phase = step % 5;
    if (step == 25) return CLIENT_DMA_WR;
    if (step == 1) return CLIENT_KVQ_WR;
    if (step == 0 || (step >= 2 && phase >= 2)) return CLIENT_KVQ_RD;
    if (phase == 0) return CLIENT_CORE_RD + step / 5 - 1;
    return CLIENT_KVQ_WR;
  endfunction

  task automatic dma_latest_grant();
    int   bank;
    int   row;
    int   winner;
    int   errors_before;
    logic held_taken;

    bank = rand_below(GBUF_BANKS);
    row  = 300;
    held_taken = 1'b0;
    errors_before = errors;
    for (int step = -3; step <= 26; step++) begin
      int phase;
      phase = (step + 10) % 5;

      // Requests accepted in this cycle
      if (step == -3 || step == -1 || (step >= 1 && step <= 23 && phase >= 1 && phase <= 3)) begin
        client_valid[CLIENT_KVQ_RD] = 1'b1;
        client_addr[CLIENT_KVQ_RD]  = bank_word(bank, row);
        row++;
      end
      if (step == -2 || (step >= 5 && step <= 20 && phase == 0)) begin
        client_valid[CLIENT_KVQ_WR] = 1'b1;
        client_addr[CLIENT_KVQ_WR]  = bank_word(bank, row);
        row++;
        client_data[CLIENT_KVQ_WR]  = rand_word();
      end
      if (step == -3 || step == -2 || step == 0 || step == 1) begin
        client_valid[CLIENT_DMA_WR] = 1'b1;
        client_addr[CLIENT_DMA_WR]  = bank_word(bank, row);
        row++;
        client_data[CLIENT_DMA_WR]  = rand_word();
      end
      if (step == -1) begin
        for (int core = 0; core < NUM_CORES; core++) begin
          client_valid[CLIENT_CORE_RD+core] = 1'b1;
          client_addr[CLIENT_CORE_RD+core]  = bank_word(bank, row);
          row++;
        end
      end

      @(negedge clk);
      #2;
      if (client_valid[CLIENT_KVQ_RD] && !gbuf_kvq_rd_ready) begin
        fail($sformatf("latest grant case: quantizer read not accepted in cycle %0d", step));
      end
      if (client_valid[CLIENT_KVQ_WR] && !gbuf_kvq_wr_ready) begin
        fail($sformatf("latest grant case: quantizer write not accepted in cycle %0d", step));
      end
      if (step == -1 && !dut.u_xbar.write_yield_s0) fail("latest grant case: no yield in cycle -1");
      if (step == 1 && !dut.u_xbar.write_yielded_q) fail("latest grant case: write not yielded");
      if (step >= 0 && step <= 25) begin
        winner = latest_grant_winner(step);
        if (!dut.u_xbar.client_grant_s0[winner]
            || dut.u_xbar.head_addr_s0[winner][GBUF_BANK_W-1:0] != GBUF_BANK_W'(bank)) begin
          fail($sformatf("latest grant case: cycle %0d not granted to client %0d", step, winner));
        end
        if (step < 25 && dut.u_xbar.client_grant_s0[CLIENT_DMA_WR]) begin
          fail($sformatf("latest grant case: DMA granted early, in cycle %0d", step));
        end
      end
      if (step >= 1 && step <= 25 && gbuf_dma_wr_ready) begin
        fail($sformatf("latest grant case: held DMA beat accepted in cycle %0d", step));
      end
      if (step == 26) held_taken = client_valid[CLIENT_DMA_WR] && gbuf_dma_wr_ready;
      tick();
    end
    if (!held_taken) fail("latest grant case: held DMA beat not accepted in cycle 26");
    ticks(20);
    if (errors == errors_before) latest_grant_cases++;
  endtask

  // RESET
  task automatic apply_reset(int cycles);
    // Assert between edges, as an asynchronous reset may.
    rst_n = 1'b0;
    clear_model();
    ticks(cycles);
  endtask

  task automatic release_reset_with_requests();
    rst_n = 1'b1;
    // Every port makes a request in the first cycle after reset ends.
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      client_valid[client] = 1'b1;
      client_addr[client]  = pick_address();
      client_data[client]  = rand_word();
    end
    stmu_gbuf_alloc_valid = 1'b1;
    stmu_gbuf_alloc_class = SLOT_KV;
    stmu_gbuf_grant_ready = 1'b1;
    post_reset_watch = 1'b1;
  endtask

  task automatic drain();
    mode_e saved;
    saved = mode;
    mode  = MODE_IDLE;
    for (int count = 0; count < 40; count++) begin
      logic busy;
      busy = 1'b0;
      for (int client = 0; client < NUM_CLIENTS; client++) busy |= client_valid[client];
      for (int reader = 0; reader < NUM_READERS; reader++) busy |= expect_q[reader].size() > 0;
      if (!busy) break;
      tick();
    end
    for (int reader = 0; reader < NUM_READERS; reader++) begin
      if (expect_q[reader].size() > 0) fail($sformatf("reader %0d responses outstanding", reader));
    end
    mode = saved;
  endtask

  // TEST SEQUENCE
  initial begin
    int     fires_before  [NUM_CLIENTS];
    longint seed_override;
    int     served;

    rng_state = SEED;
    if ($value$plusargs("seed=%d", seed_override)) rng_state = SEED ^ 64'(seed_override);
    cycle = 0;
    errors = 0;
    mode = MODE_IDLE;
    alloc_traffic = 1'b0;
    wait_check = 1'b0;
    max_wait = 0;
    kvq_ready_drops = 0;
    kvq_write_yields = 0;
    stream_kvq_stalls = 0;
    stream_kvq_reads = 0;
    post_reset_watch = 1'b0;
    post_reset_fires = 0;
    raw_adjacent_hits = 0;
    forward_hits = 0;
    held_core_reads = 0;
    broadcast_hits = 0;
    same_cycle_cases = 0;
    yield_cases = 0;
    latest_grant_cases = 0;
    checked_reads = 0;
    stale_drops = 0;
    applied_decs = 0;
    grants_seen = 0;
    window_words = 512;
    window_base = '0;
    hot_bank = 0;
    stmu_gbuf_grant_ready = 1'b0;
    stmu_gbuf_alloc_class = SLOT_STAGE;
    stmu_gbuf_slot_op = '0;
    for (int address = 0; address < GBUF_WORDS; address++) begin
      memory_known[address] = 1'b0;
    end
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      client_fires[client] = 0;
      client_addr[client]  = '0;
      client_data[client]  = '0;
    end
    // Give rst_n a falling edge before the first clock edge, because the
    // asynchronous resets act on that edge in simulation.
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    clear_model();
    #2;
    ticks(4);
    rst_n = 1'b1;
    ticks(2);

    // Allocator
    $display("[gbuf] slot allocator directed");
    slot_directed();

    // Core reads accepted as a write of their word is granted
    $display("[gbuf] write granted as a read is accepted");
    write_grant_read_directed();

    // A write head's yield with a core read waiting on its bank
    $display("[gbuf] write yield past a waiting core read");
    yield_past_waiting_read_directed();

    // The DMA head's latest grant
    $display("[gbuf] DMA head granted in cycle 25");
    dma_latest_grant();
    if (latest_grant_cases != 1) fail("DMA latest grant case did not complete");

    // Random traffic on every client
    $display("[gbuf] random traffic");
    wait_check = 1'b1;
    alloc_traffic = 1'b1;
    for (int round = 0; round < 8; round++) begin
      window_base  = gbuf_addr_t'(rand_below(GBUF_WORDS));
      window_words = (round % 2 == 0) ? 64 : 4096;
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        request_percent[client] = 10 + rand_below(91);
      end
      mode = MODE_RANDOM;
      ticks(2500);
    end

    // Every client on one bank
    $display("[gbuf] hotspot");
    for (int round = 0; round < 4; round++) begin
      hot_bank = rand_below(GBUF_BANKS);
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        fires_before[client] = client_fires[client];
      end
      set_traffic(MODE_HOTSPOT, 100);
      ticks(HOT_CYCLES);
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        served = client_fires[client] - fires_before[client];
        if (served < HOT_SERVED_MIN) begin
          fail($sformatf("client %0d served %0d times on the hot bank", client, served));
        end
      end
    end

    // Four cores on one word
    $display("[gbuf] broadcast");
    window_words = 32;
    set_traffic(MODE_BROADCAST, 60);
    ticks(3000);
    set_traffic(MODE_BROADCAST, 0);
    ticks(500);

    // The quantizer reading in address order beside four core streams and random writes: its
    // ready never drops
    $display("[gbuf] quantizer stream");
    window_base  = gbuf_addr_t'(8192);
    window_words = 4096;
    stream_addr[CLIENT_KVQ_RD] = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      stream_addr[CLIENT_CORE_RD+core] = gbuf_addr_t'(2048 + 432 * core + rand_below(GBUF_BANKS));
    end
    set_traffic(MODE_STREAM, 30);
    ticks(4000);
    set_traffic(MODE_STREAM, 0);
    ticks(50);
    if (stream_kvq_stalls != 0 || stream_kvq_reads < 3900) begin
      fail($sformatf("quantizer stream read %0d words and stalled %0d cycles", stream_kvq_reads,
                     stream_kvq_stalls));
    end

    // Writes and reads meeting on two words
    $display("[gbuf] write then read");
    raw_words[0] = gbuf_addr_t'(rand_below(GBUF_WORDS));
    raw_words[1] = raw_words[0] ^ gbuf_addr_t'(1 << GBUF_BANK_W);
    set_traffic(MODE_RAW, 70);
    ticks(3000);

    // Reset in mid-traffic, then requests in the first cycle after it
    $display("[gbuf] reset under traffic");
    window_words = 128;
    for (int round = 0; round < 6; round++) begin
      set_traffic(MODE_RANDOM, 80);
      ticks(200 + rand_below(300));
      #2;
      apply_reset(2 + rand_below(4));
      post_reset_fires = 0;
      release_reset_with_requests();
      ticks(6);
      post_reset_watch = 1'b0;
      if (post_reset_fires < NUM_CLIENTS - 1) begin
        fail($sformatf("only %0d requests served just after reset", post_reset_fires));
      end
    end
    set_traffic(MODE_RANDOM, 50);
    ticks(1000);

    // Drain, leaving a pending alloc up because its valid may not drop
    alloc_traffic = 1'b0;
    stmu_gbuf_grant_ready = 1'b1;
    drain();
    ticks(4);

    // Coverage of the cases above
    if (raw_adjacent_hits == 0) fail("no read met a write of the previous cycle");
    if (broadcast_hits == 0) fail("no four-core broadcast read");
    if (forward_hits == 0) fail("no quantizer read served from a queued write");
    if (held_core_reads == 0) fail("no core read held behind an older write");
    if (checked_reads < 10000) fail($sformatf("only %0d reads compared", checked_reads));
    if (stale_drops == 0) fail("no stale op or decrement");
    if (applied_decs < 1000) fail($sformatf("only %0d decrements applied", applied_decs));
    if (grants_seen < 100) fail($sformatf("only %0d grants", grants_seen));
    if (max_wait < LONG_WAIT)
      fail($sformatf("hotspot never reached a long wait (%0d)", max_wait));
    if (kvq_ready_drops == 0) fail("quantizer read ready never dropped");
    if (kvq_write_yields == 0) fail("quantizer write never yielded its bank");

    $display("[gbuf] cycles %0d, reads checked %0d, broadcasts %0d, read-after-write %0d", cycle,
             checked_reads, broadcast_hits, raw_adjacent_hits);
    $display("[gbuf] grants %0d, decrements %0d, stale drops %0d, longest wait %0d", grants_seen,
             applied_decs, stale_drops, max_wait);
    $display("[gbuf] forwarded reads %0d, core reads held behind a write %0d", forward_hits,
             held_core_reads);
    $display("[gbuf] reads accepted as a write of their word was granted %0d", same_cycle_cases);
    $display("[gbuf] write yields past a waiting core read %0d", yield_cases);
    $display("[gbuf] DMA head granted in cycle 25 of its wait with a beat held behind it %0d",
             latest_grant_cases);
    $display("[gbuf] quantizer ready drops %0d, write yields %0d, stream reads %0d with %0d stalls",
             kvq_ready_drops, kvq_write_yields, stream_kvq_reads, stream_kvq_stalls);
    if (errors != 0) begin
      $fatal(1, "gbuf unit test FAILED with %0d errors", errors);
    end
    $display("[gbuf] PASSED");
    $finish;
  end

endmodule
