// Eight 1R1W banks holding the values of an even and an odd index two to a word.
module cit_pair_bank #(
    parameter  int unsigned GROUP_W   = 3,   // buffer and index group of a word
    parameter  int unsigned NUM_BANKS = 8,
    parameter  int unsigned VALUE_W   = 32,
    localparam int unsigned VALUES    = 2 * NUM_BANKS,
    localparam int unsigned BANK_W    = $clog2(NUM_BANKS),
    localparam int unsigned SLOT_W    = BANK_W + 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // One index per beat, even then odd
    input  logic                            fill_valid,
    input  logic                            fill_odd,
    input  logic [GROUP_W-1:0]              fill_group,
    input  logic [ BANK_W-1:0]              fill_pair,
    input  logic [ VALUES-1:0][VALUE_W-1:0] fill_values,
    // Value slot of every index of a group, a cycle after the read
    input  logic                            read_valid,
    input  logic [GROUP_W-1:0]              read_group,
    input  logic [ SLOT_W-1:0]              read_slot,
    output logic [ VALUES-1:0][VALUE_W-1:0] read_values
);

  localparam int unsigned WORD_W = 2 * VALUE_W;
  localparam int unsigned DEPTH = 1 << (GROUP_W + SLOT_W);

  typedef logic [1:0][VALUE_W-1:0] pair_word_t;  // [odd index][even index]
  typedef logic [VALUES-1:0][VALUE_W-1:0] value_beat_t;

  // WRITE STEERING
  // Slot s of index pair p sits in bank (s + p) mod 8, so the write of slots 0..7 of a pair,
  // that of slots 8..15 and the read of one slot each touch every bank once. The even values
  // wait in a register for their pair, and slots 8..15 are written in the cycle after the odd
  // beat. The user keeps reads off that late write.
  value_beat_t                              even_values_q;
  logic                                     lower_write;
  logic                                     upper_write_q;
  logic        [NUM_BANKS-1:0][VALUE_W-1:0] upper_odd_q;
  logic        [  GROUP_W-1:0]              upper_group_q;
  logic        [   BANK_W-1:0]              upper_pair_q;
  logic        [  GROUP_W-1:0]              write_group;
  logic        [   BANK_W-1:0]              write_pair;
  pair_word_t  [NUM_BANKS-1:0]              write_words;
  pair_word_t  [NUM_BANKS-1:0]              bank_wdata;
  pair_word_t  [NUM_BANKS-1:0]              bank_rdata;
  logic        [   BANK_W-1:0]              read_rotate_q;

  assign lower_write = fill_valid && fill_odd;

  always_ff @(posedge clk) begin
    if (fill_valid && !fill_odd) begin
      even_values_q <= fill_values;
    end
    if (lower_write) begin
      upper_odd_q   <= fill_values[VALUES-1:NUM_BANKS];
      upper_group_q <= fill_group;
      upper_pair_q  <= fill_pair;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upper_write_q <= 1'b0;
    end else begin
      upper_write_q <= lower_write;
    end
  end

  assign write_group = upper_write_q ? upper_group_q : fill_group;
  assign write_pair  = upper_write_q ? upper_pair_q : fill_pair;

  always_comb begin
    for (int slot = 0; slot < NUM_BANKS; slot++) begin
      if (upper_write_q) begin
        write_words[slot] = {upper_odd_q[slot], even_values_q[NUM_BANKS+slot]};
      end else begin
        write_words[slot] = {fill_values[slot], even_values_q[slot]};
      end
    end
  end

  assign bank_wdata = (write_words << (WORD_W * write_pair)) |
      (write_words >> (WORD_W * (NUM_BANKS - 32'(write_pair))));

  // BANKS
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic [BANK_W-1:0] write_slot;  // slot inside the written half

    assign write_slot = BANK_W'(bank) - write_pair;

    cit_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk  (clk),
        .re   (read_valid),
        .raddr({read_group, read_slot}),
        .rdata(bank_rdata[bank]),
        .we   (lower_write || upper_write_q),
        .waddr({write_group, upper_write_q, write_slot}),
        .wdata(bank_wdata[bank])
    );
  end

  // READ ROTATION
  // Index pair p of the read slot comes from bank (s + p) mod 8.
  always_ff @(posedge clk) begin
    if (read_valid) begin
      read_rotate_q <= read_slot[BANK_W-1:0];
    end
  end

  assign read_values = value_beat_t'({bank_rdata, bank_rdata} >> (WORD_W * read_rotate_q));

endmodule
