// Read data side of the channel deinterleaver, from the landed store word to the tile rows.
module atl_rrec_tile_buffer
  import atl_pkg::*;
#(
    localparam int unsigned Lanes = LlrsPerReg,  // 18, one tile side
    localparam int unsigned ColumnWidth = 5,
    localparam int unsigned OffsetWidth = 5
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic read_valid,
    input reg_word_t read_data,

    // Step fields of the word that landed in the previous cycle
    input logic landed_read_high,
    input logic landed_use_kept,
    input logic landed_from_previous,
    input logic landed_column_end,
    input logic [ColumnWidth-1:0] landed_column,
    input logic [OffsetWidth-1:0] landed_offset,

    input logic write,
    input logic write_slot,

    input logic drain_fire,
    input logic drain_slot,
    input logic [ColumnWidth-1:0] drain_row,
    output ch_llr_t [Lanes-1:0] row_llr
);

  typedef logic [ColumnWidth-1:0] column_t;

  // READ DATA
  // The data is registered as it lands, because it comes from the store macros through a
  // select and its port budget leaves no room for the word shift behind it.
  reg_word_t landed_word;
  logic word_landed;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) word_landed <= 1'b0;
    else word_landed <= read_valid;
  end

  always_ff @(posedge clk) begin
    if (read_valid) landed_word <= read_data;
  end

  // The word that holds the end of a column run is the start of its run in the next tile,
  // so it is kept per column and the next tile reads one word per column. The first of two
  // reads on the first tile waits in the same place. Lane 0 is not kept, because a low word
  // from here always comes with an offset of 1 or more.
  ch_llr_t [Lanes-1:0][Lanes-1:1] kept;
  reg_word_t low_word;
  ch_llr_t [2*Lanes-1:0] joined;
  ch_llr_t [Lanes-1:0] run;

  // Run shifter, one level per offset bit
  always_comb begin
    ch_llr_t [2*Lanes-1:0] shifted;

    if (landed_use_kept || landed_from_previous) low_word = {kept[landed_column], ch_llr_t'(0)};
    else low_word = landed_word;

    joined  = {landed_word, low_word};
    shifted = joined;
    for (int k = 0; k < OffsetWidth; k++) begin
      if (landed_offset[k]) shifted = shifted >> ((1 << k) * ChLlrWidth);
    end
    run = shifted[Lanes-1:0];
  end

  always_ff @(posedge clk) begin
    if (word_landed && (landed_read_high || !landed_column_end)) begin
      kept[landed_column] <= landed_word[RegWordWidth-1:ChLlrWidth];
    end
  end

  // TILE BUFFER
  // The two slots share one buffer. A slot 0 tile is written by columns and drained by rows,
  // and a slot 1 tile is written by rows and drained by columns. Line b of a new tile is
  // written no earlier than the drain reads line b of the tile before it, because the next
  // tile starts only when the slot before is released and the drain then never waits.
  ch_llr_t [Lanes-1:0][Lanes-1:0] cells;  // row, column

  always_ff @(posedge clk) begin
    if (write) begin
      for (int x = 0; x < Lanes; x++) begin
        for (int y = 0; y < Lanes; y++) begin
          if (!write_slot && (landed_column == column_t'(y))) cells[x][y] <= run[x];
          if (write_slot && (landed_column == column_t'(x))) cells[x][y] <= run[y];
        end
      end
    end
  end

  // LINE READ
  ch_llr_t [Lanes-1:0] row_cells;
  ch_llr_t [Lanes-1:0] column_cells;

  always_comb begin
    row_cells = cells[drain_row];
    for (int x = 0; x < Lanes; x++) column_cells[x] = cells[x][drain_row];
  end

  always_ff @(posedge clk) begin
    if (drain_fire) row_llr <= drain_slot ? column_cells : row_cells;
  end

endmodule
