// Assertions for the channel deinterleaver of rate recovery.
module atl_rrec_tile_chk
  import atl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic running,
    input e_t e,
    input logic [7:0] side,
    input logic [7:0] last_row,
    input logic [7:0] last_cells,

    input logic walk_fire,
    input logic [2:0] band,
    input logic [2:0] tile,
    input logic [4:0] column,
    input logic [7:0] column_length,

    input logic read_req,
    input logic read_valid,
    input logic step_landed,
    input logic step_read_high,
    input logic step_write,
    input logic step_slot,
    input logic [4:0] step_offset,
    input logic step_low_kept,
    input logic [4:0] step_line,
    input logic [1:0] full,
    input logic [1:0] pending,
    input logic issue_done,
    input logic drain_slot,
    input logic [4:0] drain_row,

    input logic row_valid,
    input logic [4:0] row_count,
    input logic done
);

  localparam int unsigned Lanes = LlrsPerReg;

  function automatic int unsigned triangle(int unsigned t);
    return t * (t + 1) / 2;
  endfunction

  // SHAPE OF THE TRIANGLE
  a_side_smallest :
  assert property (@(posedge clk) disable iff (!rst_n || flush) running |-> (triangle(
      int'(side)
  ) >= int'(e)) && (triangle(
      int'(side) - 1
  ) < int'(e)));

  a_last_row_ends_e :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      running |-> (int'(last_row) * int'(side) - triangle(
      int'(last_row)
  ) + int'(last_row) + int'(last_cells) == int'(e)) && (last_cells >= 8'd1) &&
      (int'(last_cells) <= int'(side) - int'(last_row)));

  // Column j holds min(R + 1, T - j) cells below c and min(R, T - j) from c on
  function automatic int unsigned rule_length(int unsigned j);
    int unsigned cap;
    cap = (j < int'(last_cells)) ? int'(last_row) + 1 : int'(last_row);
    return (cap < int'(side) - j) ? cap : int'(side) - j;
  endfunction

  a_later_tile_length :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      walk_fire && (tile != '0) |-> int'(column_length) == rule_length(
      int'(band) * Lanes + int'(column)
  ));

  // READS AND TILES
  a_data_for_step :
  assert property (@(posedge clk) disable iff (!rst_n || flush) read_valid |-> step_landed);

  a_high_word_read :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      step_landed && step_read_high |-> read_valid);

  a_fill_free_tile :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      step_write |-> pending[step_slot] && !full[step_slot]);

  // The slots share one buffer, so a line is written only once the tile before has drained it.
  a_line_drained :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      step_write && full[!step_slot] |-> (drain_slot != step_slot) && (step_line <= drain_row));

  // The run shifter has no level for offsets of 18 and above
  a_run_offset_range :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      step_write |-> step_offset < 5'(Lanes));

  // Lane 0 of a kept word is not stored
  a_kept_offset :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      step_write && step_low_kept |-> step_offset != '0);

  a_no_read_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n || flush) read_req |-> running);

  // ROWS
  a_row_count_range :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      row_valid |-> (row_count >= 5'd1) && (row_count <= 5'(Lanes)));

  a_done_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      done |-> issue_done && (full == '0) && (pending == '0));

endmodule
