// Test top for the rotation: the item table from flat fields, and the word fields flat.
module kvqrot_tb_top
  import cit_pkg::*;
  import cit_kvq_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic       [   KVQ_ITEMS-1:0][          1:0] item_kind,
    input  logic       [   KVQ_ITEMS-1:0][JOB_TAG_W-1:0] item_tag,
    input  logic       [   KVQ_ITEMS-1:0]                item_head_dim_128,
    input  logic                                         in_valid,
    input  logic       [   KVQ_SEQ_W-1:0]                in_seq,
    input  logic       [             5:0]                in_row,
    input  logic       [             2:0]                in_block,
    input  logic                                         in_row_active,
    input  logic                                         in_last,
    input  gbuf_word_t                                   in_data,
    output logic                                         out_valid,
    output logic       [   KVQ_SEQ_W-1:0]                out_seq,
    output logic       [             5:0]                out_row,
    output logic       [             2:0]                out_block,
    output logic                                         out_row_active,
    output logic                                         out_last,
    output gbuf_word_t                                   out_data,
    output logic       [NUM_JOB_TAGS-1:0]                out_nonfinite
);

  kvq_item_table_t item_table;
  kvq_data_entry_t in_entry;
  kvq_data_entry_t out_entry;

  always_comb begin
    item_table = '0;
    for (int s = 0; s < KVQ_ITEMS; s++) begin
      item_table[s].tag  = item_tag[s];
      item_table[s].kind = kvq_kind_e'(item_kind[s]);
    end
  end

  assign in_entry = '{
          meta: '{
              seq: in_seq,
              row: in_row,
              block: in_block,
              row_active: in_row_active,
              last: in_last
          },
          data: in_data
      };

  cit_kvq_rotate u_rotate (
      .clk              (clk),
      .rst_n            (rst_n),
      .item_table       (item_table),
      .item_head_dim_128(item_head_dim_128),
      .in_valid         (in_valid),
      .in_entry         (in_entry),
      .out_valid        (out_valid),
      .out_entry        (out_entry),
      .out_nonfinite    (out_nonfinite)
  );

  assign out_seq = out_entry.meta.seq;
  assign out_row = out_entry.meta.row;
  assign out_block = out_entry.meta.block;
  assign out_row_active = out_entry.meta.row_active;
  assign out_last = out_entry.meta.last;
  assign out_data = out_entry.data;

endmodule
