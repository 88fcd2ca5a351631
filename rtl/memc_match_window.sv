// Search window of the match engine, written by tile beats and read as 9x9 samples per cycle.
module memc_match_window
  import memc_pkg::*;
#(
    localparam int unsigned Span = MeBlockSide + 1,
    localparam int unsigned ColWidth = 9,  // window columns modulo 512
    localparam int unsigned RowWidth = 7,  // window rows modulo 128
    localparam int unsigned SlotWordWidth = 4  // tile column modulo 16
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    // Tile beat, two rows of one tile
    input  logic                                   beat_valid,
    input  logic [    DataWidth-1:0]               beat_data,
    input  logic [     RowWidth-1:0]               beat_row,     // even row of the pair
    input  logic [SlotWordWidth-1:0]               beat_column,  // tile column
    // Read of clamped positions, window three cycles later
    input  logic                                   read_valid,
    input  logic [         Span-1:0][ColWidth-1:0] read_col,
    input  logic [         Span-1:0][RowWidth-1:0] read_row,
    output dec_t [         Span-1:0][    Span-1:0] window        // [row][column]
);

  // Row y and word w (eight samples) live in bank ((y + 8 w[1]) mod 16, w[0])
  // at address {y[6:4], w[5:1]}. Nine rows at any height then fall in nine
  // different banks for each word parity, and the eight words of a tile beat
  // land in eight different banks, so reads and writes each take one cycle.
  localparam int unsigned RowBanks = 16;
  localparam int unsigned Banks = 2 * RowBanks;
  localparam int unsigned WordSamples = 8;
  localparam int unsigned BankWidth = WordSamples * DecWidth;
  localparam int unsigned BankDepth = 256;
  localparam int unsigned BankAddrWidth = $clog2(BankDepth);
  localparam int unsigned WordWidth = ColWidth - 3;  // word modulo 64
  localparam int unsigned RowHalfBits = DataWidth / 2;
  localparam int unsigned PairWidth = 2 * BankWidth;

  // WRITE STAGE
  // One enable, address and word per bank, so no register drives every macro.
  logic [Banks-1:0]                    write_enable_q;
  logic [Banks-1:0][BankAddrWidth-1:0] write_addr_q;
  logic [Banks-1:0][    BankWidth-1:0] write_data_q;

  for (genvar rb = 0; rb < RowBanks; rb++) begin : g_write_row
    for (genvar par = 0; par < 2; par++) begin : g_write_par
      localparam int unsigned Bank = 2 * rb + par;
      localparam int unsigned Half = rb % 2;  // row of the pair
      localparam logic [3:0] BankRow = 4'(rb);
      logic hit;
      logic high;  // word 2 or 3 of the tile row

      assign hit  = beat_valid && (BankRow[2:1] == beat_row[2:1]);
      assign high = BankRow[3] ^ beat_row[3];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) write_enable_q[Bank] <= 1'b0;
        else write_enable_q[Bank] <= hit;
      end

      always_ff @(posedge clk) begin
        if (hit) begin
          write_addr_q[Bank] <= {beat_row[RowWidth-1:4], beat_column, high};
          write_data_q[Bank] <= high ?
              beat_data[Half*RowHalfBits+(2+par)*BankWidth+:BankWidth] :
              beat_data[Half*RowHalfBits+par*BankWidth+:BankWidth];
        end
      end
    end
  end

  // READ ADDRESSES
  logic [WordWidth-1:0] first_word;
  logic [1:0][WordWidth-1:0] par_word;  // word read from each parity
  logic [Banks-1:0][BankAddrWidth-1:0] read_addr;
  logic [Span-1:0][1:0][3:0] row_bank;
  logic [Span-1:0][3:0] pair_index;

  assign first_word  = read_col[0][ColWidth-1:3];
  assign par_word[0] = first_word + WordWidth'(first_word[0]);
  assign par_word[1] = first_word | WordWidth'(1);

  for (genvar rb = 0; rb < RowBanks; rb++) begin : g_read_row
    for (genvar par = 0; par < 2; par++) begin : g_read_par
      localparam logic [3:0] BankRow = 4'(rb);
      logic [3:0] low;
      logic [2:0] high;

      // The bank holds the one row of the nine that is congruent to low.
      assign low = BankRow ^ {par_word[par][1], 3'b000};
      assign high = read_row[0][RowWidth-1:4] + 3'(low < read_row[0][3:0]);
      assign read_addr[2*rb+par] = {high, par_word[par][WordWidth-1:1]};
    end
  end

  for (genvar k = 0; k < Span; k++) begin : g_select
    assign row_bank[k][0] = read_row[k][3:0] ^ {par_word[0][1], 3'b000};
    assign row_bank[k][1] = read_row[k][3:0] ^ {par_word[1][1], 3'b000};
    assign pair_index[k]  = {read_col[k][3] ^ first_word[0], read_col[k][2:0]};
  end

  logic                                     read_q;
  logic [Banks-1:0][BankAddrWidth-1:0]      read_addr_q;
  logic [ Span-1:0][              1:0][3:0] row_bank_q  [2];
  logic [ Span-1:0][              3:0]      pair_index_q[2];
  logic                                     low_par_q   [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_q <= 1'b0;
    else read_q <= read_valid;
  end

  always_ff @(posedge clk) begin
    read_addr_q     <= read_addr;
    row_bank_q[0]   <= row_bank;
    row_bank_q[1]   <= row_bank_q[0];
    pair_index_q[0] <= pair_index;
    pair_index_q[1] <= pair_index_q[0];
    low_par_q[0]    <= first_word[0];
    low_par_q[1]    <= low_par_q[0];
  end

  // BANKS
  logic [Banks-1:0][BankWidth-1:0] bank_data;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    memc_ram_1r1w #(
        .Depth(BankDepth),
        .Width(BankWidth)
    ) u_bank (
        .clk  (clk),
        .we   (write_enable_q[b]),
        .waddr(write_addr_q[b]),
        .wdata(write_data_q[b]),
        .re   (read_q),
        .raddr(read_addr_q[b]),
        .rdata(bank_data[b])
    );
  end

  // ROW AND COLUMN SELECT
  logic [Span-1:0][PairWidth-1:0] pair;

  always_comb begin
    for (int k = 0; k < Span; k++) begin
      if (low_par_q[1]) begin
        pair[k] = {bank_data[{row_bank_q[1][k][0], 1'b0}], bank_data[{row_bank_q[1][k][1], 1'b1}]};
      end else begin
        pair[k] = {bank_data[{row_bank_q[1][k][1], 1'b1}], bank_data[{row_bank_q[1][k][0], 1'b0}]};
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < Span; j++) begin
      for (int i = 0; i < Span; i++) begin
        window[j][i] <= pair[j][pair_index_q[1][i]*DecWidth+:DecWidth];
      end
    end
  end

  // CHECKS
  read_span_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid |-> (7'(read_row[Span-1] - read_row[0]) <= 7'(Span - 1))
      && (9'(read_col[Span-1] - read_col[0]) <= 9'(Span - 1)));
  write_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |=> $countones(
      write_enable_q
  ) == 8);
  beat_row_even_a :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> !beat_row[0]);

endmodule
