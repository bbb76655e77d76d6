// Bound assertions for the rotation of Q and K.
module cit_kvq_rotate_checker
  import cit_pkg::*;
  import cit_kvq_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  in_valid,
    // Only the beat index of the word fields is checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input kvq_data_entry_t       in_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  row_complete,
    input logic                  leave_active_q,
    input logic                  leave_valid,
    input logic            [2:0] leave_beat
);

  localparam int unsigned ROW_BEATS = STAGE_ROW_WORDS;

  // disable iff reads the asynchronous reset, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */

  // WHOLE ROWS
  logic [2:0] next_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_beat_q <= '0;
    end else if (in_valid) begin
      next_beat_q <= in_entry.meta.block + 1'b1;
    end
  end

  a_whole_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> in_entry.meta.block == next_beat_q)
  else $error("rotation input is not a sequence of whole rows");

  // ONE ROW IN THE BUFFER
  a_row_after_read_out :
  assert property (@(posedge clk) disable iff (!rst_n) row_complete |-> !leave_active_q)
  else $error("row completed while the row before it still leaves the buffer");

  // ROW BUFFER ACCESS
  // The register file returns X for a read of the beat being written.
  a_row_read_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      leave_valid && in_valid |-> leave_beat != in_entry.meta.block)
  else $error("row buffer read of the beat written in the same cycle");

  // Each beat is read out once between two writes of its word.
  logic [ROW_BEATS-1:0] unread_q;  // beats written and not yet read out

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unread_q <= '0;
    end else begin
      for (int beat = 0; beat < ROW_BEATS; beat++) begin
        if (in_valid && (in_entry.meta.block == 3'(beat))) begin
          unread_q[beat] <= 1'b1;
        end else if (leave_valid && (leave_beat == 3'(beat))) begin
          unread_q[beat] <= 1'b0;
        end
      end
    end
  end

  a_row_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !unread_q[in_entry.meta.block])
  else $error("row buffer beat overwritten before it was read out");

  a_row_read_of_written :
  assert property (@(posedge clk) disable iff (!rst_n) leave_valid |-> unread_q[leave_beat])
  else $error("row buffer read of a beat that was not written since its last read");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind cit_kvq_rotate cit_kvq_rotate_checker u_kvq_rotate_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (in_valid),
    .in_entry      (in_entry),
    .row_complete  (row_complete),
    .leave_active_q(leave_active_q),
    .leave_valid   (leave_valid),
    .leave_beat    (leave_beat)
);
