// Double-buffered K and V of two KV tiles, selected by tile tag parity.
module cit_sas_kvbuf
  import cit_pkg::*;
  import cit_sas_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       intake_buf_kv_wr_valid,
    input logic       intake_buf_wr_select,
    input slot_word_t intake_buf_wr_offset,
    input gbuf_word_t intake_buf_wr_data,

    input  logic                   issue_kbuf_rd_valid,
    input  logic                   issue_kbuf_rd_parity,
    input  logic [KEY_W-1:0]       issue_kbuf_rd_key,
    output logic [   1023:0]       kbuf_issue_row,
    output logic [      3:0][15:0] kbuf_issue_scales,

    input  logic                   issue_vbuf_rd_valid,
    input  logic                   issue_vbuf_rd_parity,
    input  logic [KEY_W-1:0]       issue_vbuf_rd_lane,
    output logic [    511:0]       vbuf_issue_lanes,
    output logic [      3:0][15:0] vbuf_issue_scales,
    output logic [      3:0][15:0] vbuf_issue_mids
);

  localparam int unsigned K_DEPTH = 2 * TILE_KEYS;
  localparam int unsigned K_SCALE_DEPTH = 2 * K_SCALE_WORDS;
  localparam int unsigned V_DEPTH = 2 * HALF_LANES;
  localparam int unsigned V_SCALE_DEPTH = 2 * V_SCALE_WORDS / 2;
  localparam int unsigned V_MID_DEPTH = 2 * V_MID_WORDS / 2;
  localparam int unsigned K_ADDR_W = $clog2(K_DEPTH);
  localparam int unsigned K_SCALE_ADDR_W = $clog2(K_SCALE_DEPTH);
  localparam int unsigned V_ADDR_W = $clog2(V_DEPTH);
  localparam int unsigned V_SCALE_ADDR_W = $clog2(V_SCALE_DEPTH);
  localparam int unsigned V_MID_ADDR_W = $clog2(V_MID_DEPTH);

  logic wr_k_s0;
  logic wr_v_s0;
  logic wr_k_scale_s0;
  logic wr_v_scale_s0;
  logic wr_v_mid_s0;
  logic [K_ADDR_W-1:0] wr_k_addr_s0;
  logic [V_ADDR_W-1:0] wr_v_addr_s0;
  logic [K_SCALE_ADDR_W-1:0] wr_k_scale_addr_s0;
  logic [V_SCALE_ADDR_W-1:0] wr_v_scale_addr_s0;
  logic [V_MID_ADDR_W-1:0] wr_v_mid_addr_s0;
  logic [K_ROW_WORDS-1:0] wr_k_s1;  // one enable per K quarter
  logic wr_k_scale_s1;
  logic [1:0] wr_v_s1;  // one enable per V side
  logic [1:0] wr_v_scale_s1;
  logic [1:0] wr_v_mid_s1;
  logic [K_ADDR_W-1:0] wr_k_addr_s1;
  logic [K_SCALE_ADDR_W-1:0] wr_k_scale_addr_s1;
  logic [V_ADDR_W-1:0] wr_v_addr_s1;
  logic [1:0][V_SCALE_ADDR_W-1:0] wr_v_scale_addr_s1;
  logic [1:0][V_MID_ADDR_W-1:0] wr_v_mid_addr_s1;
  gbuf_word_t wr_data_s1;
  logic [K_ADDR_W-1:0] rd_k_addr_s0;
  logic [V_ADDR_W-1:0] rd_v_addr_s0;
  logic [K_SCALE_ADDR_W-1:0] rd_k_scale_addr_s0;
  logic [V_SCALE_ADDR_W-1:0] rd_v_scale_addr_s0;
  logic [V_MID_ADDR_W-1:0] rd_v_mid_addr_s0;
  gbuf_word_t [K_ROW_WORDS-1:0] k_words_s1;
  gbuf_word_t k_scale_word_s1;
  gbuf_word_t [1:0] v_words_s1;
  gbuf_word_t [1:0] v_scale_words_s1;
  gbuf_word_t [1:0] v_mid_words_s1;
  logic [1:0] key_in_word_s1;
  logic [2:0] lane_in_word_s1;

  // WRITE DECODE
  // Slot words 0..255 are K, 256..383 V lanes, 384..399 K scales, 400..415 V scales and
  // 416..431 V middles.
  assign wr_k_s0 = intake_buf_kv_wr_valid && !intake_buf_wr_offset[8];
  assign wr_v_s0 = intake_buf_kv_wr_valid && (intake_buf_wr_offset[8:7] == 2'b10);
  assign wr_k_scale_s0 = intake_buf_kv_wr_valid && (intake_buf_wr_offset[8:7] == 2'b11) &&
      (intake_buf_wr_offset[5:4] == 2'b00);
  assign wr_v_scale_s0 = intake_buf_kv_wr_valid && (intake_buf_wr_offset[8:7] == 2'b11) &&
      (intake_buf_wr_offset[5:4] == 2'b01);
  assign wr_v_mid_s0 = intake_buf_kv_wr_valid && (intake_buf_wr_offset[8:7] == 2'b11) &&
      (intake_buf_wr_offset[5:4] == 2'b10);

  assign wr_k_addr_s0 = {intake_buf_wr_select, intake_buf_wr_offset[7:2]};
  assign wr_v_addr_s0 = {intake_buf_wr_select, intake_buf_wr_offset[5:0]};
  assign wr_k_scale_addr_s0 = {intake_buf_wr_select, intake_buf_wr_offset[3:0]};
  assign wr_v_scale_addr_s0 = {intake_buf_wr_select, intake_buf_wr_offset[2:0]};
  assign wr_v_mid_addr_s0 = {intake_buf_wr_select, intake_buf_wr_offset[2:0]};

  // WRITE STAGE
  // Words are written one cycle after they arrive, to keep the return queue's read pointer off
  // the word decoders of the flop arrays. A tile turns ready in the cycle after its last return
  // and is read only once ready, so no read meets a pending write.
  // Every array has its own enable and address flops, loaded only by its own writes so that
  // synthesis does not merge them, and no enable reaches more than the 16 words of one array.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_k_s1       <= '0;
      wr_k_scale_s1 <= 1'b0;
      wr_v_s1       <= '0;
      wr_v_scale_s1 <= '0;
      wr_v_mid_s1   <= '0;
    end else begin
      for (int quarter = 0; quarter < K_ROW_WORDS; quarter++) begin
        wr_k_s1[quarter] <= wr_k_s0 && (intake_buf_wr_offset[1:0] == 2'(quarter));
      end
      wr_k_scale_s1 <= wr_k_scale_s0;
      for (int side = 0; side < 2; side++) begin
        wr_v_s1[side]       <= wr_v_s0 && (intake_buf_wr_offset[6] == 1'(side));
        wr_v_scale_s1[side] <= wr_v_scale_s0 && (intake_buf_wr_offset[3] == 1'(side));
        wr_v_mid_s1[side]   <= wr_v_mid_s0 && (intake_buf_wr_offset[3] == 1'(side));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_k_addr_s1 <= '0;
    end else if (wr_k_s0) begin
      wr_k_addr_s1 <= wr_k_addr_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_k_scale_addr_s1 <= '0;
    end else if (wr_k_scale_s0) begin
      wr_k_scale_addr_s1 <= wr_k_scale_addr_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_v_addr_s1 <= '0;
    end else if (wr_v_s0) begin
      wr_v_addr_s1 <= wr_v_addr_s0;
    end
  end

  for (genvar side = 0; side < 2; side++) begin : g_v_scale_write
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_v_scale_addr_s1[side] <= '0;
      end else if (wr_v_scale_s0 && (intake_buf_wr_offset[3] == 1'(side))) begin
        wr_v_scale_addr_s1[side] <= wr_v_scale_addr_s0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_v_mid_addr_s1[side] <= '0;
      end else if (wr_v_mid_s0 && (intake_buf_wr_offset[3] == 1'(side))) begin
        wr_v_mid_addr_s1[side] <= wr_v_mid_addr_s0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (intake_buf_kv_wr_valid) begin
      wr_data_s1 <= intake_buf_wr_data;
    end
  end

  assign rd_k_addr_s0 = {issue_kbuf_rd_parity, issue_kbuf_rd_key};
  assign rd_k_scale_addr_s0 = {issue_kbuf_rd_parity, issue_kbuf_rd_key[KEY_W-1:2]};
  assign rd_v_addr_s0 = {issue_vbuf_rd_parity, issue_vbuf_rd_lane};
  assign rd_v_scale_addr_s0 = {issue_vbuf_rd_parity, issue_vbuf_rd_lane[KEY_W-1:3]};
  assign rd_v_mid_addr_s0 = {issue_vbuf_rd_parity, issue_vbuf_rd_lane[KEY_W-1:3]};

  // K ARRAYS
  for (genvar quarter = 0; quarter < K_ROW_WORDS; quarter++) begin : g_k_quarter
    cit_ram_1r1w #(
        .DEPTH(K_DEPTH),
        .WIDTH(GBUF_WORD_W)
    ) u_k (
        .clk  (clk),
        .re   (issue_kbuf_rd_valid),
        .raddr(rd_k_addr_s0),
        .rdata(k_words_s1[quarter]),
        .we   (wr_k_s1[quarter]),
        .waddr(wr_k_addr_s1),
        .wdata(wr_data_s1)
    );
  end

  cit_ram_1r1w #(
      .DEPTH(K_SCALE_DEPTH),
      .WIDTH(GBUF_WORD_W)
  ) u_k_scales (
      .clk  (clk),
      .re   (issue_kbuf_rd_valid),
      .raddr(rd_k_scale_addr_s0),
      .rdata(k_scale_word_s1),
      .we   (wr_k_scale_s1),
      .waddr(wr_k_scale_addr_s1),
      .wdata(wr_data_s1)
  );

  // V ARRAYS
  // Lanes 0..63 and 64..127 sit in separate arrays so that one beat reads lanes a and a + 64.
  for (genvar side = 0; side < 2; side++) begin : g_v_side
    cit_ram_1r1w #(
        .DEPTH(V_DEPTH),
        .WIDTH(GBUF_WORD_W)
    ) u_v (
        .clk  (clk),
        .re   (issue_vbuf_rd_valid),
        .raddr(rd_v_addr_s0),
        .rdata(v_words_s1[side]),
        .we   (wr_v_s1[side]),
        .waddr(wr_v_addr_s1),
        .wdata(wr_data_s1)
    );

    cit_ram_1r1w #(
        .DEPTH(V_SCALE_DEPTH),
        .WIDTH(GBUF_WORD_W)
    ) u_v_scales (
        .clk  (clk),
        .re   (issue_vbuf_rd_valid),
        .raddr(rd_v_scale_addr_s0),
        .rdata(v_scale_words_s1[side]),
        .we   (wr_v_scale_s1[side]),
        .waddr(wr_v_scale_addr_s1[side]),
        .wdata(wr_data_s1)
    );

    cit_ram_1r1w #(
        .DEPTH(V_MID_DEPTH),
        .WIDTH(GBUF_WORD_W)
    ) u_v_mids (
        .clk  (clk),
        .re   (issue_vbuf_rd_valid),
        .raddr(rd_v_mid_addr_s0),
        .rdata(v_mid_words_s1[side]),
        .we   (wr_v_mid_s1[side]),
        .waddr(wr_v_mid_addr_s1[side]),
        .wdata(wr_data_s1)
    );
  end

  // READ SELECT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_in_word_s1 <= '0;
    end else if (issue_kbuf_rd_valid) begin
      key_in_word_s1 <= issue_kbuf_rd_key[1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_in_word_s1 <= '0;
    end else if (issue_vbuf_rd_valid) begin
      lane_in_word_s1 <= issue_vbuf_rd_lane[2:0];
    end
  end

  assign kbuf_issue_row = k_words_s1;
  assign kbuf_issue_scales = k_scale_word_s1[key_in_word_s1*64+:64];
  assign vbuf_issue_lanes = v_words_s1;
  assign vbuf_issue_scales = {
    v_scale_words_s1[1][lane_in_word_s1*32+:32], v_scale_words_s1[0][lane_in_word_s1*32+:32]
  };
  assign vbuf_issue_mids = {
    v_mid_words_s1[1][lane_in_word_s1*32+:32], v_mid_words_s1[0][lane_in_word_s1*32+:32]
  };

endmodule
