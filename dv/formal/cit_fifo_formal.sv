// Formal harness for cit_fifo and cit_fifo_ram: every pushed word leaves exactly once and in order.
module cit_fifo_formal #(
    parameter int unsigned DEPTH      = 2,
    parameter bit          RAM_BACKED = 1'b0
) (
    input logic clk,
    input logic push_valid,
    input logic pop_ready
);

  localparam int unsigned WIDTH = 4;  // sequence number, wider than DEPTH
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef logic [WIDTH-1:0] sequence_t;

  // RESET
  logic reset_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    reset_q <= 1'b0;
  end

  assign rst_n = !reset_q;

  // UNIT UNDER PROOF
  // Pushed words carry their sequence number. The FIFO never looks at its data, so this stands
  // for any data.
  logic                    push_ready;
  sequence_t               push_data;
  logic                    pop_valid;
  sequence_t               pop_data;
  logic      [COUNT_W-1:0] count;
  sequence_t               push_sequence_q;
  sequence_t               pop_sequence_q;

  assign push_data = push_sequence_q;

  if (RAM_BACKED) begin : g_ram
    cit_fifo_ram #(
        .WIDTH        (WIDTH),
        .DEPTH        (DEPTH),
        .FLOP_MAX_BITS(0)
    ) u_dut (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(push_valid),
        .push_ready(push_ready),
        .push_data (push_data),
        .pop_valid (pop_valid),
        .pop_ready (pop_ready),
        .pop_data  (pop_data),
        .count     (count)
    );

    // RAM ACCESS
    // The RAM model returns X for a read of the word being written, so the proof also shows that
    // this never happens.
    always_comb begin
      if (rst_n) begin
        assert (!(u_dut.ram_read && u_dut.ram_write) ||
                u_dut.ram_read_ptr_q != u_dut.ram_write_ptr_q);  // a_no_read_of_written_word
        assert (!pop_valid || u_dut.head_count_q != '0);  // a_head_filled_first
      end
    end
  end else begin : g_flop
    cit_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(push_valid),
        .push_ready(push_ready),
        .push_data (push_data),
        .pop_valid (pop_valid),
        .pop_ready (pop_ready),
        .pop_data  (pop_data),
        .count     (count)
    );
  end

  // SCOREBOARD
  logic      push_fire;
  logic      pop_fire;
  sequence_t held;

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;
  assign held      = push_sequence_q - pop_sequence_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_sequence_q <= '0;
      pop_sequence_q  <= '0;
    end else begin
      if (push_fire) begin
        push_sequence_q <= push_sequence_q + sequence_t'(1);
      end
      if (pop_fire) begin
        pop_sequence_q <= pop_sequence_q + sequence_t'(1);
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      assert (held <= sequence_t'(DEPTH));  // a_count_bound
      assert (sequence_t'(count) == held);  // a_count_matches_handshakes
      assert (pop_valid == (held != '0));  // a_pop_valid_matches_count
      assert (!pop_valid || pop_data == pop_sequence_q);  // a_pop_in_push_order
      assert (!push_ready || held < sequence_t'(DEPTH));  // a_ready_low_when_full
    end
  end

  // Ready returns one cycle after the FIFO stops being full.
  logic full_q = 1'b1;

  always_ff @(posedge clk) begin
    full_q <= !rst_n || held == sequence_t'(DEPTH);
  end

  always_comb begin
    if (rst_n) begin
      assert (push_ready || full_q || held == sequence_t'(DEPTH));  // a_ready_after_full
    end
  end

endmodule
