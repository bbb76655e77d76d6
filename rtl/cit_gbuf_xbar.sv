// Global buffer crossbar with client request queues, per-bank arbitration and read return.
module cit_gbuf_xbar
  import cit_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic         dma_gbuf_wr_valid,
    input  gbuf_wr_req_t dma_gbuf_wr_req,
    output logic         gbuf_dma_wr_ready,

    input  logic         kvq_gbuf_rd_valid,
    input  gbuf_rd_req_t kvq_gbuf_rd_req,
    output logic         gbuf_kvq_rd_ready,
    output logic         gbuf_kvq_rdata_valid,
    output gbuf_word_t   gbuf_kvq_rdata,

    input  logic         kvq_gbuf_wr_valid,
    input  gbuf_wr_req_t kvq_gbuf_wr_req,
    output logic         gbuf_kvq_wr_ready,

    input  logic         [NUM_CORES-1:0] core_gbuf_rd_valid,
    input  gbuf_rd_req_t [NUM_CORES-1:0] core_gbuf_rd_req,
    output logic         [NUM_CORES-1:0] gbuf_core_rd_ready,
    output logic         [NUM_CORES-1:0] gbuf_core_rdata_valid,
    output gbuf_word_t   [NUM_CORES-1:0] gbuf_core_rdata,

    output logic       [GBUF_BANKS-1:0]                              xbar_bank_valid_s0,
    output logic       [GBUF_BANKS-1:0]                              xbar_bank_write_s0,
    output logic       [GBUF_BANKS-1:0][GBUF_ADDR_W-GBUF_BANK_W-1:0] xbar_bank_row_s0,
    output gbuf_word_t [GBUF_BANKS-1:0]                              xbar_bank_wdata_s1,
    input  gbuf_word_t [GBUF_BANKS-1:0]                              bank_xbar_rdata_s3
);

  localparam int unsigned ROW_W = GBUF_ADDR_W - GBUF_BANK_W;
  localparam int unsigned NUM_CLIENTS = 3 + NUM_CORES;
  localparam int unsigned NUM_READERS = 1 + NUM_CORES;
  localparam int unsigned NUM_WRITERS = 2;
  localparam int unsigned CLIENT_DMA_WR = 0;
  localparam int unsigned CLIENT_KVQ_RD = 1;
  localparam int unsigned CLIENT_KVQ_WR = 2;
  localparam int unsigned CLIENT_CORE_RD = 3;
  localparam int unsigned WRITER_DMA = 0;
  localparam int unsigned WRITER_KVQ = 1;
  localparam int unsigned WRITER_CLIENT[NUM_WRITERS] = '{CLIENT_DMA_WR, CLIENT_KVQ_WR};
  localparam int unsigned QUEUE_COUNT_W = $clog2(GBUF_REQ_DEPTH + 1);

  typedef logic [NUM_CLIENTS-1:0] client_mask_t;
  typedef logic [NUM_CORES-1:0] core_mask_t;
  typedef logic [GBUF_BANK_W-1:0] bank_id_t;
  typedef logic [QUEUE_COUNT_W-1:0] queue_count_t;

  localparam client_mask_t WRITE_CLIENTS =
      client_mask_t'((1 << CLIENT_DMA_WR) | (1 << CLIENT_KVQ_WR));
  localparam client_mask_t KVQ_RD_CLIENT = client_mask_t'(1 << CLIENT_KVQ_RD);
  localparam client_mask_t KVQ_WR_CLIENT = client_mask_t'(1 << CLIENT_KVQ_WR);
  localparam queue_count_t QUEUE_FULL = queue_count_t'(GBUF_REQ_DEPTH);

  client_mask_t                                                        client_valid_in;
  gbuf_addr_t   [NUM_CLIENTS-1:0]                                      client_addr_in;
  gbuf_word_t   [NUM_WRITERS-1:0]                                      writer_data_in;
  client_mask_t                                                        client_ready_q;
  client_mask_t                                                        client_push;
  queue_count_t [NUM_CLIENTS-1:0]                                      queue_count_q;
  queue_count_t [NUM_CLIENTS-1:0]                                      queue_count_next;
  queue_count_t [NUM_CLIENTS-1:0]                                      queue_push_index;
  gbuf_addr_t   [NUM_CLIENTS-1:0][GBUF_REQ_DEPTH-1:0]                  queue_addr_q;
  gbuf_word_t   [NUM_WRITERS-1:0][GBUF_REQ_DEPTH-1:0]                  queue_data_q;
  // writes queued ahead of each core read, per write client
  queue_count_t [  NUM_CORES-1:0][GBUF_REQ_DEPTH-1:0][NUM_WRITERS-1:0] core_older_q;
  logic                                                                kvq_read_allowed;
  client_mask_t                                                        client_lost_read_s0;
  client_mask_t                                                        client_lost_read_q;
  client_mask_t                                                        client_lost_s0;
  client_mask_t                                                        client_lost_q;
  logic                                                                write_yield_s0;
  logic                                                                write_yielded_q;
  logic                                                                forward_hit_s0;
  gbuf_word_t                                                          forward_data_s0;
  logic                                                                forward_valid_s1;
  logic                                                                forward_valid_s2;
  logic                                                                forward_valid_s3;
  gbuf_word_t                                                          forward_data_s1;
  gbuf_word_t                                                          forward_data_s2;
  gbuf_word_t                                                          forward_data_s3;

  client_mask_t                                                        head_valid_s0;
  gbuf_addr_t   [NUM_CLIENTS-1:0]                                      head_addr_s0;
  core_mask_t                                                          core_blocked_s0;
  client_mask_t                                                        client_valid_s0;
  client_mask_t [ GBUF_BANKS-1:0]                                      bank_request_s0;
  client_mask_t [ GBUF_BANKS-1:0]                                      bank_winner_s0;
  client_mask_t [ GBUF_BANKS-1:0]                                      bank_priority_q;
  logic         [ GBUF_BANKS-1:0]                                      bank_write_yield_s0;
  client_mask_t                                                        client_win_s0;
  core_mask_t                                                          core_grant_s0;
  client_mask_t                                                        client_grant_s0;

  gbuf_word_t                                                          dma_wdata_s1;
  gbuf_word_t                                                          kvq_wdata_s1;
  logic         [ GBUF_BANKS-1:0]                                      bank_kvq_write_s1;

  logic         [NUM_READERS-1:0]                                      reader_grant_s0;
  bank_id_t     [NUM_READERS-1:0]                                      reader_bank_s0;
  logic         [NUM_READERS-1:0]                                      reader_valid_s1;
  logic         [NUM_READERS-1:0]                                      reader_valid_s2;
  logic         [NUM_READERS-1:0]                                      reader_valid_s3;
  logic         [NUM_READERS-1:0]                                      reader_valid_s4;
  bank_id_t     [NUM_READERS-1:0]                                      reader_bank_s1;
  bank_id_t     [NUM_READERS-1:0]                                      reader_bank_s2;
  bank_id_t     [NUM_READERS-1:0]                                      reader_bank_s3;
  gbuf_word_t   [NUM_READERS-1:0]                                      reader_rdata_s4;

  // CLIENT REQUESTS
  always_comb begin
    client_valid_in = {core_gbuf_rd_valid, kvq_gbuf_wr_valid, kvq_gbuf_rd_valid, dma_gbuf_wr_valid};
    client_addr_in[CLIENT_DMA_WR] = dma_gbuf_wr_req.addr;
    client_addr_in[CLIENT_KVQ_RD] = kvq_gbuf_rd_req.addr;
    client_addr_in[CLIENT_KVQ_WR] = kvq_gbuf_wr_req.addr;
    for (int core = 0; core < NUM_CORES; core++) begin
      client_addr_in[CLIENT_CORE_RD+core] = core_gbuf_rd_req[core].addr;
    end
    writer_data_in[WRITER_DMA] = dma_gbuf_wr_req.data;
    writer_data_in[WRITER_KVQ] = kvq_gbuf_wr_req.data;
    client_push = client_valid_in & client_ready_q;
  end

  // REQUEST QUEUES
  // Every ready is a flop, so no path runs from a request input to a ready output. A granted
  // head leaves at once, and entries behind it shift up.
  always_comb begin
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      queue_push_index[client] = queue_count_q[client] - queue_count_t'(client_grant_s0[client]);
      queue_count_next[client] = queue_push_index[client] + queue_count_t'(client_push[client]);
      head_valid_s0[client] = queue_count_q[client] != '0;
      head_addr_s0[client] = queue_addr_q[client][0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
    end else begin
      queue_count_q <= queue_count_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      for (int entry = 0; entry < GBUF_REQ_DEPTH; entry++) begin
        if (client_push[client] && (queue_push_index[client] == queue_count_t'(entry))) begin
          queue_addr_q[client][entry] <= client_addr_in[client];
        end else if (client_grant_s0[client] && (entry < GBUF_REQ_DEPTH - 1)) begin
          queue_addr_q[client][entry] <= queue_addr_q[client][(entry+1)%GBUF_REQ_DEPTH];
        end
      end
    end
    for (int writer = 0; writer < NUM_WRITERS; writer++) begin
      for (int entry = 0; entry < GBUF_REQ_DEPTH; entry++) begin
        if (client_push[WRITER_CLIENT[writer]]
            && (queue_push_index[WRITER_CLIENT[writer]] == queue_count_t'(entry))) begin
          queue_data_q[writer][entry] <= writer_data_in[writer];
        end else if (client_grant_s0[WRITER_CLIENT[writer]] && (entry < GBUF_REQ_DEPTH - 1)) begin
          queue_data_q[writer][entry] <= queue_data_q[writer][(entry+1)%GBUF_REQ_DEPTH];
        end
      end
    end
  end

  // Each core read counts the writes queued ahead of it, and the count falls as they are granted.
  function automatic queue_count_t older_left(queue_count_t older, logic writer_grant);
    return older - queue_count_t'(writer_grant && (older != '0));
  endfunction

  always_ff @(posedge clk) begin
    for (int core = 0; core < NUM_CORES; core++) begin
      for (int entry = 0; entry < GBUF_REQ_DEPTH; entry++) begin
        for (int writer = 0; writer < NUM_WRITERS; writer++) begin
          if (client_push[CLIENT_CORE_RD+core]
              && (queue_push_index[CLIENT_CORE_RD+core] == queue_count_t'(entry))) begin
            core_older_q[core][entry][writer] <= queue_count_q[WRITER_CLIENT[writer]]
                - queue_count_t'(client_grant_s0[WRITER_CLIENT[writer]]);
          end else if (client_grant_s0[CLIENT_CORE_RD+core] && (entry < GBUF_REQ_DEPTH - 1)) begin
            core_older_q[core][entry][writer] <= older_left(
                core_older_q[core][(entry+1)%GBUF_REQ_DEPTH][writer],
                client_grant_s0[WRITER_CLIENT[writer]]
            );
          end else if (client_grant_s0[WRITER_CLIENT[writer]]) begin
            core_older_q[core][entry][writer] <= older_left(core_older_q[core][entry][writer],
                                                            client_grant_s0[WRITER_CLIENT[writer]]);
          end
        end
      end
    end
  end

  // QUANTIZER SHARE
  // The read's ready drops for a cycle once a head has lost its bank to the read in two cycles
  // in a row. The quantizer reads in address order, so in a read stream its next head is on the
  // next bank and the drop does not arise.
  always_comb begin
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      client_lost_read_s0[client] = (client != CLIENT_KVQ_RD) && client_valid_s0[client]
          && head_valid_s0[CLIENT_KVQ_RD]
          && (head_addr_s0[client][GBUF_BANK_W-1:0]
              == head_addr_s0[CLIENT_KVQ_RD][GBUF_BANK_W-1:0]);
    end
    kvq_read_allowed = !(|(client_lost_read_s0 & client_lost_read_q));
  end

  // A head of the DMA or a core loses to the quantizer when its read or write takes the bank.
  // The write head yields its bank once to a head that lost in the cycle before.
  always_comb begin
    client_lost_s0 = '0;
    for (int bank = 0; bank < GBUF_BANKS; bank++) begin
      if (|(bank_winner_s0[bank] & (KVQ_RD_CLIENT | KVQ_WR_CLIENT))) begin
        client_lost_s0 = client_lost_s0 | (bank_request_s0[bank] & ~bank_winner_s0[bank]);
      end
    end
    write_yield_s0 = head_valid_s0[CLIENT_KVQ_WR]
        && !bank_request_s0[head_addr_s0[CLIENT_KVQ_WR][GBUF_BANK_W-1:0]][CLIENT_KVQ_RD]
        && bank_write_yield_s0[head_addr_s0[CLIENT_KVQ_WR][GBUF_BANK_W-1:0]];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      client_lost_read_q <= '0;
      client_lost_q      <= '0;
      write_yielded_q    <= 1'b0;
    end else begin
      client_lost_read_q <= client_lost_read_s0;
      client_lost_q <= client_lost_s0;
      write_yielded_q    <= head_valid_s0[CLIENT_KVQ_WR] && !client_grant_s0[CLIENT_KVQ_WR]
          && (write_yielded_q || write_yield_s0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      client_ready_q <= '0;
    end else begin
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        client_ready_q[client] <= (queue_count_next[client] != QUEUE_FULL)
            && ((client != CLIENT_KVQ_RD) || kvq_read_allowed);
      end
    end
  end

  assign gbuf_dma_wr_ready  = client_ready_q[CLIENT_DMA_WR];
  assign gbuf_kvq_rd_ready  = client_ready_q[CLIENT_KVQ_RD];
  assign gbuf_kvq_wr_ready  = client_ready_q[CLIENT_KVQ_WR];
  assign gbuf_core_rd_ready = client_ready_q[CLIENT_CORE_RD+:NUM_CORES];

  // WRITE ORDER
  // A core read waits while an older write of its word is queued, so it sees every write
  // accepted before it. The quantizer's read cannot wait, so the youngest queued write of its
  // word is forwarded to it instead.
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      core_blocked_s0[core] = 1'b0;
      for (int writer = 0; writer < NUM_WRITERS; writer++) begin
        for (int entry = 0; entry < GBUF_REQ_DEPTH; entry++) begin
          if ((core_older_q[core][0][writer] > queue_count_t'(entry))
              && (queue_addr_q[WRITER_CLIENT[writer]][entry] == head_addr_s0[CLIENT_CORE_RD+core]))
          begin
            core_blocked_s0[core] = 1'b1;
          end
        end
      end
    end
    forward_hit_s0  = 1'b0;
    forward_data_s0 = queue_data_q[WRITER_DMA][0];
    for (int writer = 0; writer < NUM_WRITERS; writer++) begin
      for (int entry = 0; entry < GBUF_REQ_DEPTH; entry++) begin
        if ((queue_count_q[WRITER_CLIENT[writer]] > queue_count_t'(entry))
            && (queue_addr_q[WRITER_CLIENT[writer]][entry] == head_addr_s0[CLIENT_KVQ_RD])) begin
          forward_hit_s0  = 1'b1;
          forward_data_s0 = queue_data_q[writer][entry];
        end
      end
    end
    client_valid_s0 = head_valid_s0;
    client_valid_s0[CLIENT_CORE_RD+:NUM_CORES] = head_valid_s0[CLIENT_CORE_RD+:NUM_CORES]
        & ~core_blocked_s0;
  end

  // Lowest set bit by prefix OR
  function automatic client_mask_t lowest_one(client_mask_t request);
    client_mask_t below;
    below = request << 1;
    for (int shift = 1; shift < NUM_CLIENTS; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return request & ~below;
  endfunction

  // Bits above a one-hot winner
  function automatic client_mask_t above_one(client_mask_t winner);
    client_mask_t above;
    above = winner << 1;
    for (int shift = 1; shift < NUM_CLIENTS; shift = shift * 2) begin
      above = above | (above << shift);
    end
    return above;
  endfunction

  // BANK ARBITRATION
  // The quantizer's read wins its bank outright, and its write wins over the DMA and the cores.
  // A write head that has not yielded yet yields to them when one of their heads on the bank lost
  // to the quantizer in the cycle before. The DMA and the cores share by round robin: the
  // priority mask holds the clients above the last winner.
  always_comb begin
    client_win_s0 = '0;
    for (int bank = 0; bank < GBUF_BANKS; bank++) begin
      client_mask_t shared;
      client_mask_t masked;
      client_mask_t source;
      logic         write_wins;
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        bank_request_s0[bank][client] = client_valid_s0[client]
            && (head_addr_s0[client][GBUF_BANK_W-1:0] == bank_id_t'(bank));
      end
      shared = bank_request_s0[bank] & ~(KVQ_RD_CLIENT | KVQ_WR_CLIENT);
      masked = shared & bank_priority_q[bank];
      source = (|masked) ? masked : shared;
      bank_write_yield_s0[bank] = (|(shared & client_lost_q)) && !write_yielded_q;
      write_wins = bank_request_s0[bank][CLIENT_KVQ_WR] && !bank_write_yield_s0[bank];
      if (bank_request_s0[bank][CLIENT_KVQ_RD]) begin
        bank_winner_s0[bank] = KVQ_RD_CLIENT;
      end else if (write_wins) begin
        bank_winner_s0[bank] = KVQ_WR_CLIENT;
      end else begin
        bank_winner_s0[bank] = lowest_one(source);
      end
      client_win_s0 = client_win_s0 | bank_winner_s0[bank];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_priority_q <= '0;
    end else begin
      for (int bank = 0; bank < GBUF_BANKS; bank++) begin
        if (|(bank_winner_s0[bank] & ~(KVQ_RD_CLIENT | KVQ_WR_CLIENT))) begin
          bank_priority_q[bank] <= above_one(bank_winner_s0[bank]);
        end
      end
    end
  end

  // CORE READ MERGE
  // A core reading the same word as a winning core rides on its bank access.
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      core_mask_t same_word;
      for (int other = 0; other < NUM_CORES; other++) begin
        same_word[other] = client_valid_s0[CLIENT_CORE_RD+other]
            && (head_addr_s0[CLIENT_CORE_RD+other] == head_addr_s0[CLIENT_CORE_RD+core]);
      end
      core_grant_s0[core] = client_valid_s0[CLIENT_CORE_RD+core]
          && |(same_word & client_win_s0[CLIENT_CORE_RD+:NUM_CORES]);
    end
    client_grant_s0 = client_win_s0;
    client_grant_s0[CLIENT_CORE_RD+:NUM_CORES] = core_grant_s0;
  end

  // BANK REQUEST MUX
  always_comb begin
    for (int bank = 0; bank < GBUF_BANKS; bank++) begin
      xbar_bank_valid_s0[bank] = |bank_request_s0[bank];
      xbar_bank_write_s0[bank] = |(bank_winner_s0[bank] & WRITE_CLIENTS);
      xbar_bank_row_s0[bank]   = '0;
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        xbar_bank_row_s0[bank] = xbar_bank_row_s0[bank]
            | (head_addr_s0[client][GBUF_ADDR_W-1:GBUF_BANK_W]
               & {ROW_W{bank_winner_s0[bank][client]}});
      end
    end
  end

  // WRITE DATA
  // The two write words are registered once and picked per bank a cycle
  // later, which saves a 256-bit register in every bank.
  always_ff @(posedge clk) begin
    if (client_grant_s0[CLIENT_DMA_WR]) begin
      dma_wdata_s1 <= queue_data_q[WRITER_DMA][0];
    end
    if (client_grant_s0[CLIENT_KVQ_WR]) begin
      kvq_wdata_s1 <= queue_data_q[WRITER_KVQ][0];
    end
    for (int bank = 0; bank < GBUF_BANKS; bank++) begin
      if (xbar_bank_valid_s0[bank]) begin
        bank_kvq_write_s1[bank] <= bank_winner_s0[bank][CLIENT_KVQ_WR];
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < GBUF_BANKS; bank++) begin
      xbar_bank_wdata_s1[bank] = bank_kvq_write_s1[bank] ? kvq_wdata_s1 : dma_wdata_s1;
    end
  end

  // READ RETURN TRACKING
  // A head granted in its first cycle returns its word GBUF_RD_LATENCY cycles after the request
  // handshake: one cycle in the queue and four from the grant.
  always_comb begin
    reader_grant_s0   = {core_grant_s0, client_grant_s0[CLIENT_KVQ_RD]};
    reader_bank_s0[0] = head_addr_s0[CLIENT_KVQ_RD][GBUF_BANK_W-1:0];
    for (int core = 0; core < NUM_CORES; core++) begin
      reader_bank_s0[1+core] = head_addr_s0[CLIENT_CORE_RD+core][GBUF_BANK_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader_valid_s1  <= '0;
      reader_valid_s2  <= '0;
      reader_valid_s3  <= '0;
      reader_valid_s4  <= '0;
      forward_valid_s1 <= 1'b0;
      forward_valid_s2 <= 1'b0;
      forward_valid_s3 <= 1'b0;
    end else begin
      reader_valid_s1  <= reader_grant_s0;
      reader_valid_s2  <= reader_valid_s1;
      reader_valid_s3  <= reader_valid_s2;
      reader_valid_s4  <= reader_valid_s3;
      forward_valid_s1 <= client_grant_s0[CLIENT_KVQ_RD] && forward_hit_s0;
      forward_valid_s2 <= forward_valid_s1;
      forward_valid_s3 <= forward_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    for (int reader = 0; reader < NUM_READERS; reader++) begin
      if (reader_grant_s0[reader]) begin
        reader_bank_s1[reader] <= reader_bank_s0[reader];
      end
      if (reader_valid_s1[reader]) begin
        reader_bank_s2[reader] <= reader_bank_s1[reader];
      end
      if (reader_valid_s2[reader]) begin
        reader_bank_s3[reader] <= reader_bank_s2[reader];
      end
      if (reader_valid_s3[reader]) begin
        reader_rdata_s4[reader] <= bank_xbar_rdata_s3[reader_bank_s3[reader]];
      end
    end
    if (client_grant_s0[CLIENT_KVQ_RD] && forward_hit_s0) begin
      forward_data_s1 <= forward_data_s0;
    end
    if (forward_valid_s1) begin
      forward_data_s2 <= forward_data_s1;
    end
    if (forward_valid_s2) begin
      forward_data_s3 <= forward_data_s2;
    end
    if (forward_valid_s3) begin
      reader_rdata_s4[0] <= forward_data_s3;
    end
  end

  assign gbuf_kvq_rdata_valid  = reader_valid_s4[0];
  assign gbuf_kvq_rdata        = reader_rdata_s4[0];
  assign gbuf_core_rdata_valid = reader_valid_s4[NUM_READERS-1:1];
  assign gbuf_core_rdata       = reader_rdata_s4[NUM_READERS-1:1];

endmodule
