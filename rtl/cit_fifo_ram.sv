// FIFO on a 1R1W RAM, with the ports and cycle behaviour of cit_fifo and its head in a register.
module cit_fifo_ram #(
    parameter  int unsigned WIDTH         = 32,
    parameter  int unsigned DEPTH         = 4,
    parameter  int unsigned FLOP_MAX_BITS = 4096,              // passed to the RAM wrapper
    localparam int unsigned COUNT_W       = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push_valid,
    output logic               push_ready,
    input  logic [  WIDTH-1:0] push_data,
    output logic               pop_valid,
    input  logic               pop_ready,
    output logic [  WIDTH-1:0] pop_data,
    output logic [COUNT_W-1:0] count
);

  // Both head registers are full whenever the RAM holds a word, so the RAM needs only
  // DEPTH - 2 words. The wrapper takes no fewer than two.
  localparam int unsigned RAM_DEPTH = (DEPTH > 4) ? DEPTH - 2 : 2;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned STORED_W = $clog2(RAM_DEPTH + 1);
  localparam logic [RAM_ADDR_W-1:0] RAM_LAST = RAM_ADDR_W'(RAM_DEPTH - 1);

  if (DEPTH < 2) begin : g_depth_check
    $error("cit_fifo_ram needs a DEPTH of at least 2");
  end

  logic                  push_fire;
  logic                  pop_fire;
  logic [   COUNT_W-1:0] count_next;

  // HEAD REGISTERS
  logic [           1:0] head_count_q;  // words in the head registers
  logic [     WIDTH-1:0] head_0_q;  // oldest word
  logic [     WIDTH-1:0] head_1_q;
  logic [           1:0] head_kept;  // head words left after this cycle's pop
  logic [           1:0] head_filled;  // head words after the RAM word lands
  logic                  head_room;
  logic                  head_shift;
  logic                  head_0_write;
  logic                  head_1_write;
  logic [     WIDTH-1:0] head_0_next;
  logic [     WIDTH-1:0] head_1_next;

  // RAM
  logic [  STORED_W-1:0] stored_q;  // words in the RAM not yet read
  logic                  read_pending_q;  // RAM word landing in this cycle
  logic [RAM_ADDR_W-1:0] ram_write_ptr_q;
  logic [RAM_ADDR_W-1:0] ram_read_ptr_q;
  logic                  ram_read;
  logic                  ram_write;
  logic [     WIDTH-1:0] ram_rdata;
  logic                  bypass;

  assign push_fire   = push_valid && push_ready;
  assign pop_fire    = pop_valid && pop_ready;
  assign pop_valid   = count != '0;
  assign pop_data    = head_0_q;
  assign count_next  = count + COUNT_W'(push_fire) - COUNT_W'(pop_fire);

  // ROUTING
  // A push goes straight to the head registers while nothing older is in the RAM and a register
  // is free behind the landing word. A RAM read is only issued for a word written in an earlier
  // cycle, so the read never meets the write of its own address.
  assign head_kept   = head_count_q - 2'(pop_fire);
  assign head_filled = head_kept + 2'(read_pending_q);
  assign head_room   = head_filled < 2'd2;
  assign bypass      = push_fire && (stored_q == '0) && head_room;
  assign ram_write   = push_fire && !bypass;
  assign ram_read    = (stored_q != '0) && head_room;

  // CONTROL
  // push_ready is a flop, so no path runs from pop_ready to push_ready and it is low in reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count           <= '0;
      push_ready      <= 1'b0;
      head_count_q    <= '0;
      stored_q        <= '0;
      read_pending_q  <= 1'b0;
      ram_write_ptr_q <= '0;
      ram_read_ptr_q  <= '0;
    end else begin
      count          <= count_next;
      push_ready     <= count_next != COUNT_W'(DEPTH);
      head_count_q   <= head_filled + 2'(bypass);
      stored_q       <= stored_q + STORED_W'(ram_write) - STORED_W'(ram_read);
      read_pending_q <= ram_read;
      if (ram_write) begin
        ram_write_ptr_q <= (ram_write_ptr_q == RAM_LAST) ? '0 : ram_write_ptr_q + RAM_ADDR_W'(1);
      end
      if (ram_read) begin
        ram_read_ptr_q <= (ram_read_ptr_q == RAM_LAST) ? '0 : ram_read_ptr_q + RAM_ADDR_W'(1);
      end
    end
  end

  // STORAGE
  cit_ram_1r1w #(
      .DEPTH        (RAM_DEPTH),
      .WIDTH        (WIDTH),
      .FLOP_MAX_BITS(FLOP_MAX_BITS)
  ) u_ram (
      .clk  (clk),
      .re   (ram_read),
      .raddr(ram_read_ptr_q),
      .rdata(ram_rdata),
      .we   (ram_write),
      .waddr(ram_write_ptr_q),
      .wdata(push_data)
  );

  // HEAD UPDATE
  // The landing RAM word goes to the first free register and a bypassed push behind it.
  assign head_shift = pop_fire && (head_count_q == 2'd2);
  assign head_0_write = head_shift || ((head_kept == 2'd0) && (read_pending_q || bypass));
  assign head_1_write = ((head_kept == 2'd1) && read_pending_q) || ((head_filled == 2'd1) && bypass);

  always_comb begin
    if (head_shift) begin
      head_0_next = head_1_q;
    end else if (read_pending_q) begin
      head_0_next = ram_rdata;
    end else begin
      head_0_next = push_data;
    end
    if ((head_kept == 2'd1) && read_pending_q) begin
      head_1_next = ram_rdata;
    end else begin
      head_1_next = push_data;
    end
  end

  always_ff @(posedge clk) begin
    if (head_0_write) begin
      head_0_q <= head_0_next;
    end
    if (head_1_write) begin
      head_1_q <= head_1_next;
    end
  end

endmodule
