// Code range, ordering and queue checks of the P quantizer.
module cit_pquant_checker
  import cit_pkg::*;
#(
    parameter int unsigned CHUNK_VALUES = 16,
    parameter int unsigned WAIT_DEPTH   = 32,
    parameter int unsigned WAIT_COUNT_W = $clog2(WAIT_DEPTH + 1)
) (
    // The checks read only some fields of each stream.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n,

    input logic   rfu_pquant_p_valid,
    input rfu_p_t rfu_pquant_p,

    input logic        pquant_sas_row_valid,
    input pquant_row_t pquant_sas_row,

    input logic                         quant_valid_q3,
    input logic [CHUNK_VALUES-1:0][8:0] quant_value_q3,
    input logic                         in_valid_s1,
    input logic [WAIT_COUNT_W-1:0]      wait_count_q,
    input logic                         scale_push_valid,
    input logic                         scale_push_ready
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned PENDING_DEPTH = 16;
  localparam int unsigned PENDING_PTR_W = $clog2(PENDING_DEPTH);
  localparam int unsigned PENDING_COUNT_W = $clog2(PENDING_DEPTH + 1);

  typedef struct packed {
    tile_tag_t  tag;
    logic [3:0] row_group;
    logic [2:0] row;
    logic       half;
    logic       last;
  } row_half_t;

  // disable iff reads the asynchronous reset, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */

  // CODE RANGE
  logic codes_in_range;

  always_comb begin
    codes_in_range = 1'b1;
    for (int value = 0; value < CHUNK_VALUES; value++) begin
      codes_in_range = codes_in_range && (quant_value_q3[value] <= 9'd255);
    end
  end

  a_code_range :
  assert property (@(posedge clk) disable iff (!rst_n) quant_valid_q3 |-> codes_in_range)
  else $error("P code above 255");

  // CODE SUMS
  // The sums of the two key groups add up to the sum of the row half's codes, whatever the width.
  localparam int unsigned ROW_CODES = 64;

  logic [P_CODE_SUM_W:0] row_code_total;

  always_comb begin
    row_code_total = '0;
    for (int code = 0; code < ROW_CODES; code++) begin
      row_code_total = row_code_total + (P_CODE_SUM_W + 1)'(pquant_sas_row.data[8*code+:8]);
    end
  end

  a_code_sums :
  assert property (@(posedge clk) disable iff (!rst_n)
      pquant_sas_row_valid |->
      row_code_total == (P_CODE_SUM_W + 1)'(pquant_sas_row.sums[0]) +
      (P_CODE_SUM_W + 1)'(pquant_sas_row.sums[1]))
  else $error("P code sums do not add up to the codes of the row half");

  // INPUT ORDER
  logic [1:0] next_chunk_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_chunk_q <= '0;
    end else if (rfu_pquant_p_valid) begin
      next_chunk_q <= rfu_pquant_p.chunk + 2'd1;
    end
  end

  a_chunk_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rfu_pquant_p_valid |-> rfu_pquant_p.chunk == next_chunk_q)
  else $error("P chunks of a row half out of order");

  // ONE OUTPUT PER ROW HALF
  row_half_t pending_q[PENDING_DEPTH];
  logic [PENDING_PTR_W-1:0] pending_write_q;
  logic [PENDING_PTR_W-1:0] pending_read_q;
  logic [PENDING_COUNT_W-1:0] pending_count_q;
  logic row_in;
  row_half_t row_in_id;
  row_half_t row_out_id;

  assign row_in = rfu_pquant_p_valid && (rfu_pquant_p.chunk == 2'd3);
  assign row_in_id = '{
          tag: rfu_pquant_p.tag,
          row_group: rfu_pquant_p.row_group,
          row: rfu_pquant_p.row,
          half: rfu_pquant_p.half,
          last: rfu_pquant_p.last
      };
  assign row_out_id = '{
          tag: pquant_sas_row.tag,
          row_group: pquant_sas_row.row_group,
          row: pquant_sas_row.row,
          half: pquant_sas_row.half,
          last: pquant_sas_row.last
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_write_q <= '0;
      pending_read_q  <= '0;
      pending_count_q <= '0;
    end else begin
      if (row_in) begin
        pending_write_q <= pending_write_q + PENDING_PTR_W'(1);
      end
      if (pquant_sas_row_valid) begin
        pending_read_q <= pending_read_q + PENDING_PTR_W'(1);
      end
      pending_count_q <= pending_count_q + PENDING_COUNT_W'(row_in) -
          PENDING_COUNT_W'(pquant_sas_row_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (row_in) begin
      pending_q[pending_write_q] <= row_in_id;
    end
  end

  a_no_extra_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      pquant_sas_row_valid |-> pending_count_q != '0)
  else $error("P row out without its row half in");

  a_row_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      pquant_sas_row_valid |-> row_out_id == pending_q[pending_read_q])
  else $error("P row out of order or with the wrong identity");

  a_rows_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending_count_q < PENDING_COUNT_W'(PENDING_DEPTH))
  else $error("P row halves are not coming out");

  // QUERY HALVES
  // A tile's P rows cover the row groups of the query halves it serves, in order, so a new tile
  // starts at row group 0 or 8.
  logic row_group_end;
  logic seen_q;
  tile_tag_t prev_tag_q;
  logic [3:0] prev_row_group_q;

  assign row_group_end = pquant_sas_row_valid && pquant_sas_row.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q           <= 1'b0;
      prev_tag_q       <= '0;
      prev_row_group_q <= '0;
    end else if (row_group_end) begin
      seen_q           <= 1'b1;
      prev_tag_q       <= pquant_sas_row.tag;
      prev_row_group_q <= pquant_sas_row.row_group;
    end
  end

  a_tile_starts_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_group_end && (!seen_q || (pquant_sas_row.tag != prev_tag_q)) |->
      pquant_sas_row.row_group[2:0] == 3'd0)
  else $error("P rows of a tile start inside a query half");

  a_row_groups_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_group_end && seen_q && (pquant_sas_row.tag == prev_tag_q) &&
      (pquant_sas_row.row_group[2:0] != 3'd0) |->
      pquant_sas_row.row_group == prev_row_group_q + 4'd1)
  else $error("P row groups of a tile skip or repeat a row group");

  // QUEUES
  a_wait_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid_s1 |-> wait_count_q < WAIT_COUNT_W'(WAIT_DEPTH))
  else $error("P wait queue overflow");

  a_scale_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) scale_push_valid |-> scale_push_ready)
  else $error("P scale queue overflow");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind cit_pquant cit_pquant_checker #(
    .CHUNK_VALUES(CHUNK_VALUES),
    .WAIT_DEPTH  (WAIT_DEPTH)
) u_pquant_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .rfu_pquant_p_valid  (rfu_pquant_p_valid),
    .rfu_pquant_p        (rfu_pquant_p),
    .pquant_sas_row_valid(pquant_sas_row_valid),
    .pquant_sas_row      (pquant_sas_row),
    .quant_valid_q3      (quant_side_q3.valid),
    .quant_value_q3      (quant_value_q3),
    .in_valid_s1         (in_valid_s1),
    .wait_count_q        (wait_count_q),
    .scale_push_valid    (scale_push_valid),
    .scale_push_ready    (scale_push_ready)
);
