// Random push and pop of cit_fifo_ram against a queue model and against cit_fifo in lockstep.
module cit_fifo_ram_case #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    parameter longint      SALT  = 1
) (
    input  logic   clk,
    input  logic   rst_n,
    input  logic   power_on_n,    // clears the statistics, which a mid-run reset keeps
    input  longint seed,
    output longint errors,
    output longint pops,
    output longint full_cycles,
    output longint stream_cycles
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // STIMULUS
  // xorshift64, one draw per cycle. The phase sets how often each side moves, so the queue
  // fills, drains and streams in turn.
  longint unsigned random_q;
  int unsigned phase_q;
  int unsigned phase_left_q;
  int unsigned push_percent;
  int unsigned pop_percent;

  always_comb begin
    case (phase_q)
      0: begin
        push_percent = 90;
        pop_percent  = 20;
      end
      1: begin
        push_percent = 20;
        pop_percent  = 90;
      end
      2: begin
        push_percent = 100;
        pop_percent  = 100;
      end
      3: begin
        push_percent = 50;
        pop_percent  = 50;
      end
      default: begin
        push_percent = 100;
        pop_percent  = 0;
      end
    endcase
  end

  // DUTS
  logic               push_valid;
  logic [  WIDTH-1:0] push_data;
  logic               pop_ready;
  logic               ram_push_ready;
  logic               ram_pop_valid;
  logic [  WIDTH-1:0] ram_pop_data;
  logic [COUNT_W-1:0] ram_count;
  logic               flop_push_ready;
  logic               flop_pop_valid;
  logic [  WIDTH-1:0] flop_pop_data;
  logic [COUNT_W-1:0] flop_count;

  cit_fifo_ram #(
      .WIDTH        (WIDTH),
      .DEPTH        (DEPTH),
      .FLOP_MAX_BITS(0)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(ram_push_ready),
      .push_data (push_data),
      .pop_valid (ram_pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (ram_pop_data),
      .count     (ram_count)
  );

  cit_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_reference (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(flop_push_ready),
      .push_data (push_data),
      .pop_valid (flop_pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (flop_pop_data),
      .count     (flop_count)
  );

  // DRIVER
  logic [WIDTH-1:0] model_q   [$];
  logic             push_fire;
  logic             pop_fire;

  assign push_fire = push_valid && ram_push_ready;
  assign pop_fire  = ram_pop_valid && pop_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      random_q     <= seed ^ (SALT * 64'h9E37_79B9_7F4A_7C15);
      phase_q      <= 0;
      phase_left_q <= 40;
      push_valid   <= 1'b0;
      push_data    <= '0;
      pop_ready    <= 1'b0;
    end else begin
      longint unsigned next;
      next = random_q ^ (random_q << 13);
      next = next ^ (next >> 7);
      next = next ^ (next << 17);
      random_q <= next;

      if (phase_left_q == 0) begin
        phase_q      <= int'(next[47:40] % 5);
        phase_left_q <= 8 + int'(next[39:32] % (4 * DEPTH));
      end else begin
        phase_left_q <= phase_left_q - 1;
      end

      // A stalled push keeps its word.
      if (!push_valid || push_fire) begin
        push_valid <= (next[6:0] % 100) < push_percent;
        push_data  <= WIDTH'(next[63:20]);
      end
      pop_ready <= (next[14:8] % 100) < pop_percent;
    end
  end

  // CHECKS
  // The model is updated after the checks of the cycle, in the same block.
  always_ff @(posedge clk or negedge power_on_n) begin
    if (!power_on_n) begin
      errors        <= 0;
      pops          <= 0;
      full_cycles   <= 0;
      stream_cycles <= 0;
      model_q.delete();
    end else if (!rst_n) begin
      model_q.delete();
    end else begin
      if (pop_fire) begin
        if (model_q.size() == 0) begin
          $error("depth %0d: pop with the model empty", DEPTH);
          errors <= errors + 1;
        end else if (ram_pop_data != model_q[0]) begin
          $error("depth %0d: popped %h, expected %h", DEPTH, ram_pop_data, model_q[0]);
          errors <= errors + 1;
        end
        pops <= pops + 1;
      end

      // Lockstep with the flop FIFO
      if (ram_push_ready != flop_push_ready || ram_pop_valid != flop_pop_valid ||
          ram_count != flop_count || (ram_pop_valid && ram_pop_data != flop_pop_data)) begin
        $error("depth %0d: differs from cit_fifo (ready %b/%b valid %b/%b count %0d/%0d)", DEPTH,
               ram_push_ready, flop_push_ready, ram_pop_valid, flop_pop_valid, ram_count,
               flop_count);
        errors <= errors + 1;
      end
      if (32'(ram_count) != model_q.size()) begin
        $error("depth %0d: count %0d, model holds %0d", DEPTH, ram_count, model_q.size());
        errors <= errors + 1;
      end

      if (ram_count == COUNT_W'(DEPTH)) begin
        full_cycles <= full_cycles + 1;
      end
      if (push_fire && pop_fire) begin
        stream_cycles <= stream_cycles + 1;
      end

      if (pop_fire && model_q.size() != 0) begin
        void'(model_q.pop_front());
      end
      if (push_fire) begin
        model_q.push_back(push_data);
      end
    end
  end

endmodule

module cit_fifo_ram_tb;

  localparam int NUM_CASES = 8;
  localparam longint CYCLES = 200_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic power_on_n = 1'b0;
  longint seed;
  longint errors[NUM_CASES];
  longint pops[NUM_CASES];
  longint full_cycles[NUM_CASES];
  longint stream_cycles[NUM_CASES];

  always #5 clk = !clk;

  cit_fifo_ram_case #(
      .WIDTH(4),
      .DEPTH(2),
      .SALT (1)
  ) u_depth_2 (
      .clk          (clk),
      .rst_n        (rst_n),
      .power_on_n   (power_on_n),
      .seed         (seed),
      .errors       (errors[0]),
      .pops         (pops[0]),
      .full_cycles  (full_cycles[0]),
      .stream_cycles(stream_cycles[0])
  );

  cit_fifo_ram_case #(
      .WIDTH(5),
      .DEPTH(3),
      .SALT (2)
  ) u_depth_3 (
      .clk          (clk),
      .rst_n        (rst_n),
      .power_on_n   (power_on_n),
      .seed         (seed),
      .errors       (errors[1]),
      .pops         (pops[1]),
      .full_cycles  (full_cycles[1]),
      .stream_cycles(stream_cycles[1])
  );

  cit_fifo_ram_case #(
      .WIDTH(8),
      .DEPTH(4),
      .SALT (3)
  ) u_depth_4 (
      .clk          (clk),
      .rst_n        (rst_n),
      .power_on_n   (power_on_n),
      .seed         (seed),
      .errors       (errors[2]),
      .pops         (pops[2]),
      .full_cycles  (full_cycles[2]),
      .stream_cycles(stream_cycles[2])
  );

  cit_fifo_ram_case #(
      .WIDTH(8),
      .DEPTH(5),
      .SALT (4)
  ) u_depth_5 (
      .clk          (clk),
      .rst_n        (rst_n),
      .power_on_n   (power_on_n),
      .seed         (seed),
      .errors       (errors[3]),
      .pops         (pops[3]),
      .full_cycles  (full_cycles[3]),
      .stream_cycles(stream_cycles[3])
  );

  cit_fifo_ram_case #(
      .WIDTH(12),
      .DEPTH(6),
      .SALT (5)
  ) u_depth_6 (
      .clk          (clk),
      .rst_n        (rst_n),
      .power_on_n   (power_on_n),
      .seed         (seed),
      .errors       (errors[4]),
      .pops         (pops[4]),
      .full_cycles  (full_cycles[4]),
      .stream_cycles(stream_cycles[4])
  );

  cit_fifo_ram_case #(
      .WIDTH(16),
      .DEPTH(7),
      .SALT (6)
  ) u_depth_7 (
      .clk          (clk),
      .rst_n        (rst_n),
      .power_on_n   (power_on_n),
      .seed         (seed),
      .errors       (errors[5]),
      .pops         (pops[5]),
      .full_cycles  (full_cycles[5]),
      .stream_cycles(stream_cycles[5])
  );

  cit_fifo_ram_case #(
      .WIDTH(274),
      .DEPTH(16),
      .SALT (7)
  ) u_depth_16 (
      .clk          (clk),
      .rst_n        (rst_n),
      .power_on_n   (power_on_n),
      .seed         (seed),
      .errors       (errors[6]),
      .pops         (pops[6]),
      .full_cycles  (full_cycles[6]),
      .stream_cycles(stream_cycles[6])
  );

  cit_fifo_ram_case #(
      .WIDTH(286),
      .DEPTH(32),
      .SALT (8)
  ) u_depth_32 (
      .clk          (clk),
      .rst_n        (rst_n),
      .power_on_n   (power_on_n),
      .seed         (seed),
      .errors       (errors[7]),
      .pops         (pops[7]),
      .full_cycles  (full_cycles[7]),
      .stream_cycles(stream_cycles[7])
  );

  // RUN
  // Reset is applied again halfway, with words still queued.
  initial begin
    longint total_errors;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    power_on_n = 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    rst_n = 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    total_errors = 0;
    for (int i = 0; i < NUM_CASES; i++) begin
      $display("case %0d: %0d pops, %0d cycles full, %0d cycles with push and pop, %0d errors", i,
               pops[i], full_cycles[i], stream_cycles[i], errors[i]);
      total_errors += errors[i];
      if (full_cycles[i] == 0 || stream_cycles[i] == 0) begin
        $display("case %0d never filled or never streamed", i);
        total_errors += 1;
      end
    end
    if (total_errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", total_errors);
    end
    $finish;
  end

endmodule
