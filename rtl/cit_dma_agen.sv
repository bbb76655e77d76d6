// Address generator that walks 3D strided read requests and forms AXI read bursts.
module cit_dma_agen
  import cit_pkg::*;
  import cit_dma_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        stmu_dma_rd_valid,
    input  dma_rd_req_t stmu_dma_rd_req,
    output logic        dma_stmu_rd_ready,
    output logic        agen_rd_accept_valid,
    output job_tag_t    agen_rd_accept_tag,
    input  logic        rd_agen_step,
    output logic        agen_rd_burst_valid,
    output rd_burst_t   agen_rd_burst
);

  localparam int unsigned COUNT_W = 7;
  localparam int unsigned PRODUCT_W = COUNT_W + 32;
  localparam int unsigned PAGE_OFFSET_W = $clog2(PAGE_BYTES);
  localparam int unsigned PAGE_W = AXI_ADDR_W - PAGE_OFFSET_W;
  localparam int unsigned BEAT_COUNT_W = 4;  // 1..8 beats
  localparam int unsigned PAGE_BEAT_W = $clog2(PAGE_BEATS) + 1;

  typedef logic [COUNT_W-1:0] elem_count_t;
  typedef logic [PRODUCT_W-1:0] product_t;
  typedef logic [BEAT_COUNT_W-1:0] beat_count_t;

  // Element after the multiply stage
  typedef struct packed {
    logic        request_first;
    logic        request_last;
    job_tag_t    tag;
    gbuf_addr_t  land_addr;
    beat_index_t elem_last;
  } elem_info_t;

  logic        ports_enabled_q;
  logic        advance;
  logic        split_hold;

  // REQUEST WALK
  // The landing fields are used at accept only.
  /* verilator lint_off UNUSEDSIGNAL */
  dma_rd_req_t request_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        request_valid_q;
  logic        request_first_q;
  elem_count_t index0_q;
  elem_count_t index1_q;
  elem_count_t index2_q;
  gbuf_addr_t  land_q;
  logic        last0;
  logic        last1;
  logic        last2;
  logic        elem_last_of_request;
  logic        walk_fire;
  logic        accept;

  assign advance = rd_agen_step && !split_hold;
  assign last0 = index0_q == request_q.count0 - elem_count_t'(1);
  assign last1 = index1_q == request_q.count1 - elem_count_t'(1);
  assign last2 = index2_q == request_q.count2 - elem_count_t'(1);
  assign elem_last_of_request = last0 && last1 && last2;
  assign walk_fire = request_valid_q && advance;
  assign dma_stmu_rd_ready = ports_enabled_q &&
      (!request_valid_q || (advance && elem_last_of_request));
  assign accept = stmu_dma_rd_valid && dma_stmu_rd_ready;
  assign agen_rd_accept_valid = accept;
  assign agen_rd_accept_tag = stmu_dma_rd_req.tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ports_enabled_q <= 1'b0;
      request_valid_q <= 1'b0;
      request_first_q <= 1'b0;
    end else begin
      ports_enabled_q <= 1'b1;
      if (accept) begin
        request_valid_q <= 1'b1;
      end else if (walk_fire && elem_last_of_request) begin
        request_valid_q <= 1'b0;
      end
      if (accept) begin
        request_first_q <= 1'b1;
      end else if (walk_fire) begin
        request_first_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      request_q <= stmu_dma_rd_req;
      index0_q <= '0;
      index1_q <= '0;
      index2_q <= '0;
      land_q <= slot_base(
          stmu_dma_rd_req.dest_slot
      ) + gbuf_addr_t'(stmu_dma_rd_req.dest_word_offset);
    end else if (walk_fire) begin
      land_q <= land_q + gbuf_addr_t'(STAGE_ROW_WORDS);
      if (!last0) begin
        index0_q <= index0_q + elem_count_t'(1);
      end else begin
        index0_q <= '0;
        if (!last1) begin
          index1_q <= index1_q + elem_count_t'(1);
        end else begin
          index1_q <= '0;
          index2_q <= index2_q + elem_count_t'(1);
        end
      end
    end
  end

  // STRIDE PRODUCTS
  logic       mul_valid_q;
  elem_info_t mul_info_q;
  axi_addr_t  mul_base_q;
  product_t   mul_product0_q;
  product_t   mul_product1_q;
  product_t   mul_product2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid_q <= 1'b0;
    end else if (advance) begin
      mul_valid_q <= walk_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_fire) begin
      mul_info_q.request_first <= request_first_q;
      mul_info_q.request_last  <= elem_last_of_request;
      mul_info_q.tag           <= request_q.tag;
      mul_info_q.land_addr     <= land_q;
      mul_info_q.elem_last     <= beat_index_t'(request_q.elem_beats - 4'd1);
      mul_base_q               <= request_q.addr;
      mul_product0_q           <= product_t'(index0_q) * product_t'(request_q.stride0);
      mul_product1_q           <= product_t'(index1_q) * product_t'(request_q.stride1);
      mul_product2_q           <= product_t'(index2_q) * product_t'(request_q.stride2);
    end
  end

  // PARTIAL SUMS
  logic       sum_valid_q;
  elem_info_t sum_info_q;
  axi_addr_t  sum_outer_q;
  axi_addr_t  sum_inner_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_q <= 1'b0;
    end else if (advance) begin
      sum_valid_q <= mul_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && mul_valid_q) begin
      sum_info_q  <= mul_info_q;
      sum_outer_q <= mul_base_q + axi_addr_t'(mul_product2_q);
      sum_inner_q <= axi_addr_t'(mul_product0_q) + axi_addr_t'(mul_product1_q);
    end
  end

  // ELEMENT ADDRESS AND 4 KB SPLIT
  logic                          elem_valid_q;
  elem_info_t                    elem_info_q;
  axi_addr_t                     elem_addr_q;
  logic                          split_phase_q;
  beat_count_t                   elem_beats;
  logic        [PAGE_BEAT_W-1:0] page_beat_end;
  logic                          elem_crosses;
  beat_count_t                   first_part_beats;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elem_valid_q  <= 1'b0;
      split_phase_q <= 1'b0;
    end else if (rd_agen_step) begin
      if (advance) begin
        elem_valid_q <= sum_valid_q;
      end
      split_phase_q <= split_hold;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && sum_valid_q) begin
      elem_info_q <= sum_info_q;
      elem_addr_q <= sum_outer_q + sum_inner_q;
    end
  end

  assign elem_beats = beat_count_t'(elem_info_q.elem_last) + beat_count_t'(1);
  assign page_beat_end = PAGE_BEAT_W'(elem_addr_q[PAGE_OFFSET_W-1:BEAT_SHIFT]) +
      PAGE_BEAT_W'(elem_beats);
  assign elem_crosses = page_beat_end > PAGE_BEAT_W'(PAGE_BEATS);
  assign first_part_beats = beat_count_t'(PAGE_BEAT_W'(PAGE_BEATS) -
                                          PAGE_BEAT_W'(elem_addr_q[PAGE_OFFSET_W-1:BEAT_SHIFT]));
  assign split_hold = elem_valid_q && elem_crosses && !split_phase_q;

  // Piece of an element that stays inside one page
  logic                            piece_valid;
  logic                            piece_first;
  logic                            piece_last;
  logic        [       PAGE_W-1:0] piece_page;
  logic        [PAGE_OFFSET_W-1:0] piece_offset;
  beat_count_t                     piece_beats;
  gbuf_addr_t                      piece_land;
  beat_index_t                     piece_elem_beat;

  always_comb begin
    piece_valid     = elem_valid_q;
    piece_page      = elem_addr_q[AXI_ADDR_W-1:PAGE_OFFSET_W];
    piece_offset    = elem_addr_q[PAGE_OFFSET_W-1:0];
    piece_land      = elem_info_q.land_addr;
    piece_elem_beat = '0;
    piece_first     = elem_info_q.request_first;
    piece_last      = elem_info_q.request_last && !elem_crosses;
    piece_beats     = elem_crosses ? first_part_beats : elem_beats;
    if (split_phase_q) begin
      piece_page      = piece_page + PAGE_W'(1);
      piece_offset    = '0;
      piece_land      = piece_land + gbuf_addr_t'(first_part_beats);
      piece_elem_beat = beat_index_t'(first_part_beats);
      piece_first     = 1'b0;
      piece_last      = elem_info_q.request_last;
      piece_beats     = elem_beats - first_part_beats;
    end
  end

  // BURST MERGE
  logic open_valid_q;
  logic open_close_q;
  rd_burst_t open_q;
  beat_count_t open_beats_q;
  logic [PAGE_OFFSET_W:0] open_end_q;  // page offset after the last beat, bit 12 at the page end
  logic can_merge;
  beat_count_t merged_beats;
  logic [PAGE_OFFSET_W:0] piece_end;
  logic open_emit;

  assign merged_beats = open_beats_q + piece_beats;
  assign piece_end = {1'b0, piece_offset} + (PAGE_OFFSET_W + 1)'({piece_beats, 5'b0});
  assign can_merge = open_valid_q && !open_close_q && !split_phase_q && !piece_first &&
      piece_page == open_q.addr[AXI_ADDR_W-1:PAGE_OFFSET_W] &&
      {1'b0, piece_offset} == open_end_q && merged_beats <= beat_count_t'(MAX_BURST_BEATS);
  assign open_emit = open_valid_q && (open_close_q || (piece_valid && !can_merge));
  assign agen_rd_burst_valid = rd_agen_step && open_emit;

  // The read engine looks up the drain flag of the burst's tag before the burst is valid, and
  // the burst register is not reset, so its tag reads as 0 while no burst is open.
  always_comb begin
    agen_rd_burst = open_q;
    if (!open_valid_q) begin
      agen_rd_burst.tag = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid_q <= 1'b0;
      open_close_q <= 1'b0;
    end else if (rd_agen_step) begin
      if (piece_valid) begin
        open_valid_q <= 1'b1;
        open_close_q <= piece_last || piece_end[PAGE_OFFSET_W] ||
            (can_merge ? merged_beats : piece_beats) == beat_count_t'(MAX_BURST_BEATS);
      end else if (open_emit) begin
        open_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_agen_step && piece_valid) begin
      open_end_q <= piece_end;
      if (can_merge) begin
        open_beats_q <= merged_beats;
        open_q.len <= beat_index_t'(merged_beats - beat_count_t'(1));
        open_q.request_last <= piece_last;
      end else begin
        open_beats_q <= piece_beats;
        open_q.to_cmd <= 1'b0;
        open_q.request_last <= piece_last;
        open_q.tag <= elem_info_q.tag;
        open_q.addr <= {piece_page, piece_offset};
        open_q.len <= beat_index_t'(piece_beats - beat_count_t'(1));
        open_q.land_addr <= piece_land;
        open_q.elem_beat <= piece_elem_beat;
        open_q.elem_last <= elem_info_q.elem_last;
      end
    end
  end

endmodule
