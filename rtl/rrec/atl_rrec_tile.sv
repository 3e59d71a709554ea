// Channel deinterleaver of a UCI job, turning column runs of the store into rows of the triangle.
module atl_rrec_tile
  import atl_pkg::*;
#(
    localparam int unsigned Lanes = LlrsPerReg,  // 18, one tile side
    localparam int unsigned CountWidth = 5
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic flush,
    input e_t e,
    input store_addr_t word_base,  // held through the job

    // Store reads from its own flops, registered again by the caller, data two cycles later
    output logic read_req,
    output store_addr_t read_addr,
    input logic read_valid,
    input logic read_enable,  // caller in its tile state
    input reg_word_t read_data,

    // Tile rows, each up to 18 consecutive positions of e
    output logic row_valid,
    output ch_llr_t [Lanes-1:0] row_llr,
    output e_t row_pos,
    output logic [CountWidth-1:0] row_count,

    output logic busy,
    output logic done
);

  localparam int unsigned Slots = 2;
  localparam int unsigned SideWidth = 8;  // T and column lengths, up to 128
  localparam int unsigned SideSteps = 7;  // bits of T - 1
  localparam int unsigned TailSteps = 4;  // bits of m, the full rows missing at the end
  localparam int unsigned IndexWidth = 3;  // band J and tile I, 0 to 7
  localparam int unsigned ColumnWidth = 5;
  localparam int unsigned OffsetWidth = 5;
  localparam int unsigned StepWidth = 4;

  typedef logic [SideWidth-1:0] side_t;
  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [ColumnWidth-1:0] column_t;

  function automatic logic [TriangleMax-1:0][EWidth-1:0] triangle_table();
    logic [TriangleMax-1:0][EWidth-1:0] table_value;
    for (int t = 0; t < TriangleMax; t++) table_value[t] = EWidth'(t * (t + 1) / 2);
    return table_value;
  endfunction

  localparam logic [TriangleMax-1:0][EWidth-1:0] Triangle = triangle_table();

  function automatic side_t times_lanes(index_t value);
    return (side_t'(value) << 4) + (side_t'(value) << 1);
  endfunction

  // SETUP
  // T is found by a binary search over the triangle numbers, then the empty cells D, the
  // number m of empty rows at the end, the last row R and its cell count c. Row R holds c
  // cells and every row above it is full.
  typedef enum logic [2:0] {
    PH_IDLE,
    PH_SIDE,
    PH_EMPTY,
    PH_TAIL,
    PH_LAST,
    PH_LENGTH,
    PH_RUN
  } phase_e;

  phase_e phase;
  logic [StepWidth-1:0] step;
  e_t e_q;
  logic [SideSteps-1:0] side_minus_one;
  logic [TailSteps-1:0] tail;
  e_t empty;
  side_t side;  // T
  side_t last_row;  // R
  side_t last_cells;  // c
  logic drain_done;

  logic [SideSteps-1:0] side_probe;
  logic [TailSteps-1:0] tail_probe;
  logic [SideSteps-1:0] triangle_index;
  e_t triangle_value;

  assign side_probe = side_minus_one | (SideSteps'(1) << (SideSteps - 1 - int'(step)));
  assign tail_probe = tail | (TailSteps'(1) << (TailSteps - 1 - int'(step)));

  // One table read a cycle serves every setup phase
  always_comb begin
    case (phase)
      PH_SIDE:  triangle_index = side_probe;
      PH_EMPTY: triangle_index = side_minus_one;
      PH_TAIL:  triangle_index = SideSteps'(tail_probe);
      default:  triangle_index = SideSteps'(tail);
    endcase
  end

  assign triangle_value = Triangle[triangle_index];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      phase <= PH_IDLE;
      step  <= '0;
    end else begin
      step <= step + 1'b1;
      case (phase)
        PH_IDLE: begin
          step <= '0;
          if (start) phase <= PH_SIDE;
        end
        PH_SIDE: begin
          if (step == StepWidth'(SideSteps - 1)) phase <= PH_EMPTY;
        end
        PH_EMPTY: begin
          step  <= '0;
          phase <= PH_TAIL;
        end
        PH_TAIL: begin
          if (step == StepWidth'(TailSteps - 1)) phase <= PH_LAST;
        end
        PH_LAST:   phase <= PH_LENGTH;
        PH_LENGTH: phase <= PH_RUN;
        PH_RUN: begin
          if (drain_done) phase <= PH_IDLE;
        end
        default:   phase <= PH_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start && (phase == PH_IDLE)) begin
      e_q <= e;
      side_minus_one <= '0;
      tail <= '0;
    end

    case (phase)
      PH_SIDE: begin
        if (triangle_value < e_q) side_minus_one <= side_probe;
      end
      PH_EMPTY: begin
        side  <= side_t'(side_minus_one) + 1'b1;
        empty <= triangle_value + e_t'(side_minus_one) + 1'b1 - e_q;
      end
      PH_TAIL: begin
        if (triangle_value <= empty) tail <= tail_probe;
      end
      PH_LAST: begin
        last_row   <= side - side_t'(tail) - 1'b1;
        last_cells <= side_t'(tail) + 1'b1 - side_t'(empty - triangle_value);
      end
      default: ;
    endcase
  end

  // COLUMN WALK
  // Column j holds min(R + 1, T - j) cells below c and min(R, T - j) from c on. The start
  // of each column in the stream is kept as a store word and an offset in it, so adding a
  // length needs that length in the same form, which is stepped down with the column.
  side_t walk_length;
  logic [IndexWidth-1:0] walk_words;  // walk_length / 18
  offset_t walk_rest;  // walk_length mod 18
  store_addr_t walk_word;
  offset_t walk_offset;

  // Tile walk state
  index_t band;  // J
  index_t tile;  // I
  column_t column;  // b, column inside the band
  logic second;  // second read of a column
  logic [Slots-1:0] pending;  // filled, full or draining
  logic fill_slot;
  logic issue_done;
  side_t band_rows;

  // Per column of the band, captured on the first tile
  store_addr_t [Lanes-1:0] column_word;
  offset_t [Lanes-1:0] column_offset;

  side_t band_base;
  side_t tile_base;
  side_t column_index;
  side_t next_index;
  store_addr_t word_now;
  offset_t offset_now;
  side_t length_now;
  side_t column_length;  // of the column at later tiles
  side_t remain;
  offset_t count_now;
  side_t walk_next;
  logic need_low;
  logic need_high;
  logic two_reads;
  logic read_high;
  logic column_end;
  logic next_active;
  logic tile_end;
  logic tile_start;
  side_t rows_of_band;
  logic last_tile;
  logic last_band;
  logic fire;

  assign band_base = times_lanes(band);
  assign tile_base = times_lanes(tile);
  assign column_index = band_base + side_t'(column);
  assign next_index = column_index + 1'b1;

  // Length of column j + 1
  side_t walk_cap;

  assign walk_cap  = (next_index < last_cells) ? last_row + 1'b1 : last_row;
  assign walk_next = (walk_cap < side - next_index) ? walk_cap : side - next_index;

  always_comb begin
    if (tile == '0) begin
      word_now   = walk_word;
      offset_now = walk_offset;
      length_now = walk_length;
    end else begin
      word_now   = column_word[column] + store_addr_t'(tile);
      offset_now = column_offset[column];
      length_now = column_length;
    end
  end

  assign remain = length_now - tile_base;
  assign count_now = (remain >= side_t'(Lanes)) ? offset_t'(Lanes) : offset_t'(remain);
  assign need_low = (tile == '0) || (offset_now == '0);
  assign need_high = (CountWidth + 1)'(offset_now) + (CountWidth + 1)'(count_now)
      > (CountWidth + 1)'(Lanes);
  assign two_reads = need_low && need_high;
  assign read_high = second || (!need_low && need_high);
  assign column_end = second || !two_reads;

  assign next_active = (column != column_t'(Lanes - 1)) && (next_index < side)
      && ((tile == '0) || (walk_next > tile_base));
  assign tile_end = column_end && !next_active;
  assign tile_start = (column == '0) && !second;

  assign rows_of_band = ((tile == '0) && tile_start) ? walk_length : band_rows;
  assign last_tile = tile_base + side_t'(Lanes) >= rows_of_band;
  assign last_band = band_base + side_t'(Lanes) >= side;

  assign fire = (phase == PH_RUN) && !issue_done && (!tile_start || !pending[fill_slot]);

  // The request leaves from flops, because the column walk behind it takes most of the period
  // and the core's address register needs the rest for the hold buffers of its port.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) read_req <= 1'b0;
    else read_req <= fire && (second || need_low || need_high);
  end

  always_ff @(posedge clk) begin
    read_addr <= read_high ? word_now + 1'b1 : word_now;
  end

  always_ff @(posedge clk) begin
    if (phase == PH_LENGTH) begin
      walk_length <= last_row + 1'b1;
      walk_words  <= '0;
      walk_rest   <= offset_t'(last_row + 1'b1);
      for (int q = 1; q <= int'(TriangleMax / Lanes); q++) begin
        if (last_row + 1'b1 >= side_t'(q * Lanes)) begin
          walk_words <= IndexWidth'(q);
          walk_rest  <= offset_t'(last_row + 1'b1 - side_t'(q * Lanes));
        end
      end
      walk_word   <= word_base;
      walk_offset <= '0;
    end else if (fire && column_end && (tile == '0)) begin
      logic [OffsetWidth:0] offset_sum;
      logic [OffsetWidth:0] offset_wrap;
      logic carry;
      offset_sum = {1'b0, walk_offset} + {1'b0, walk_rest};
      offset_wrap = offset_sum - (OffsetWidth + 1)'(Lanes);
      carry = offset_sum >= (OffsetWidth + 1)'(Lanes);
      walk_offset <= offset_t'(carry ? offset_wrap : offset_sum);
      walk_word   <= walk_word + store_addr_t'(walk_words) + store_addr_t'(carry);

      if (walk_next != walk_length) begin
        walk_length <= walk_next;
        if (walk_rest == '0) begin
          walk_words <= walk_words - 1'b1;
          walk_rest  <= offset_t'(Lanes - 1);
        end else begin
          walk_rest <= walk_rest - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fire && column_end && (tile == '0)) begin
      column_word[column]   <= walk_word;
      column_offset[column] <= walk_offset;
    end
    if (fire && (tile == '0) && tile_start) band_rows <= walk_length;
  end

  // The walk loads the next column's length, or at a new tile that of the band's first and
  // longest column, because the rule from the column index would lie on the path to read_addr.
  always_ff @(posedge clk) begin
    if (fire && column_end) column_length <= tile_end ? rows_of_band : walk_next;
  end

  // TILE WALK
  // Bands of 18 columns from the left, and in each band the tiles from the top.
  logic [Slots-1:0] drain_release;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || (phase != PH_RUN)) begin
      band <= '0;
      tile <= '0;
      column <= '0;
      second <= 1'b0;
      fill_slot <= 1'b0;
      issue_done <= 1'b0;
    end else if (fire) begin
      second <= two_reads && !second;
      if (column_end) begin
        if (!tile_end) begin
          column <= column + 1'b1;
        end else begin
          column <= '0;
          fill_slot <= !fill_slot;
          if (!last_tile) begin
            tile <= tile + 1'b1;
          end else begin
            tile <= '0;
            if (last_band) issue_done <= 1'b1;
            else band <= band + 1'b1;
          end
        end
      end
    end
  end

  // Slot tags for the drain, written when a tile starts
  side_t  [Slots-1:0] tag_rows;
  index_t [Slots-1:0] tag_band;
  logic   [Slots-1:0] tag_first;
  logic   [Slots-1:0] tag_last;

  always_ff @(posedge clk) begin
    if (fire && tile_start) begin
      tag_rows[fill_slot] <= (rows_of_band - tile_base >= side_t'(Lanes)) ? side_t'(Lanes)
          : rows_of_band - tile_base;
      tag_band[fill_slot] <= band;
      tag_first[fill_slot] <= tile == '0;
      tag_last[fill_slot] <= last_tile && last_band;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush || (phase != PH_RUN)) begin
      pending <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (fire && tile_start && (fill_slot == 1'(s))) pending[s] <= 1'b1;
        else if (drain_release[s]) pending[s] <= 1'b0;
      end
    end
  end

  // READ STEPS
  // Step fields travel with the request and meet the data three cycles after the walk fires.
  typedef struct packed {
    logic read_high;
    logic use_kept;
    logic from_previous;
    logic column_end;
    logic tile_end;
    logic slot;
    column_t column;
    offset_t offset;
  } step_t;

  step_t step_now;
  step_t [3:0] step_pipe;
  logic [3:0] step_valid;
  step_t landed;

  assign step_now = '{
          read_high: read_high,
          use_kept: (tile != '0) && (offset_now != '0),
          from_previous: second,
          column_end: column_end,
          tile_end: tile_end,
          slot: fill_slot,
          column: column,
          offset: offset_now
      };

  always_ff @(posedge clk) begin
    if (!rst_n || flush) step_valid <= '0;
    else step_valid <= {step_valid[2:0], fire};
  end

  always_ff @(posedge clk) begin
    step_pipe <= {step_pipe[2:0], step_now};
  end

  assign landed = step_pipe[3];

  // TILE BUFFER
  // Two tiles in one buffer, one filling while the other drains
  logic [Slots-1:0] full;
  logic drain_slot;
  column_t drain_row;
  logic drain_fire;

  atl_rrec_tile_buffer u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .read_valid(read_valid && read_enable),
      .read_data(read_data),
      .landed_read_high(landed.read_high),
      .landed_use_kept(landed.use_kept),
      .landed_from_previous(landed.from_previous),
      .landed_column_end(landed.column_end),
      .landed_column(landed.column),
      .landed_offset(landed.offset),
      .write(step_valid[3] && landed.column_end),
      .write_slot(landed.slot),
      .drain_fire(drain_fire),
      .drain_slot(drain_slot),
      .drain_row(drain_row),
      .row_llr(row_llr)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || flush || (phase != PH_RUN)) begin
      full <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (step_valid[3] && landed.tile_end && (landed.slot == 1'(s))) full[s] <= 1'b1;
        else if (drain_release[s]) full[s] <= 1'b0;
      end
    end
  end

  // DRAIN
  // Row i of the triangle starts at position iT - i(i - 1)/2, kept as a running sum.
  side_t row_index;
  e_t row_start;
  side_t row_index_now;
  e_t row_start_now;
  side_t row_length;
  side_t row_remain;
  side_t drain_base;
  logic drain_last;

  assign drain_fire = (phase == PH_RUN) && full[drain_slot];
  assign drain_base = times_lanes(tag_band[drain_slot]);
  assign drain_last = drain_row == column_t'(tag_rows[drain_slot] - 1'b1);
  assign row_index_now = ((drain_row == '0) && tag_first[drain_slot]) ? '0 : row_index;
  assign row_start_now = ((drain_row == '0) && tag_first[drain_slot]) ? '0 : row_start;

  always_comb begin
    if (row_index_now < last_row) row_length = side - row_index_now;
    else if (row_index_now == last_row) row_length = last_cells;
    else row_length = '0;
    row_remain = row_length - drain_base;
  end

  always_comb begin
    drain_release = '0;
    drain_release[drain_slot] = drain_fire && drain_last;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush || (phase != PH_RUN)) begin
      drain_slot <= 1'b0;
      drain_row  <= '0;
      drain_done <= 1'b0;
    end else begin
      drain_done <= 1'b0;
      if (drain_fire) begin
        if (drain_last) begin
          drain_row  <= '0;
          drain_slot <= !drain_slot;
          drain_done <= tag_last[drain_slot];
        end else begin
          drain_row <= drain_row + 1'b1;
        end
      end
    end
  end

  // Reset although every tile loads them at its first row: synthesis builds the first-row
  // select so that an unknown start value stays unknown in a simulation from X.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_index <= '0;
      row_start <= '0;
    end else if (drain_fire) begin
      row_index <= row_index_now + 1'b1;
      row_start <= row_start_now + e_t'(side) - e_t'(row_index_now);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) row_valid <= 1'b0;
    else row_valid <= drain_fire;
  end

  always_ff @(posedge clk) begin
    if (drain_fire) begin
      row_pos   <= row_start_now + e_t'(drain_base);
      row_count <= (row_remain >= side_t'(Lanes)) ? CountWidth'(Lanes) : CountWidth'(row_remain);
    end
  end

  assign done = drain_done;
  assign busy = (phase != PH_IDLE) || row_valid || (step_valid != '0);

endmodule
