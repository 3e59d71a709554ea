// Rate recovery, gathering a candidate's REGs in mapping order into one channel half.
module atl_rrec
  import atl_pkg::*;
#(
    parameter int unsigned N_MAX = 512
) (
    input logic clk,
    input logic rst_n,

    atl_job_if.rrec job,
    atl_slot_if.reader slot,
    atl_llr_rd_if.rrec llr,
    atl_chan_rd_if.rrec chan
);

  localparam int unsigned RowCountWidth = 5;

  logic tile_start;
  e_t job_e;
  store_addr_t word_base;
  logic tile_read_enable;
  logic tile_req;
  store_addr_t tile_addr;
  logic row_valid;
  ch_llr_t [LlrsPerReg-1:0] row_llr;
  e_t row_pos;
  logic [RowCountWidth-1:0] row_count;
  logic tile_busy;
  logic tile_done;

  // JOB CONTROL, GATHER, SUM AND FILL
  atl_rrec_core #(
      .N_MAX(N_MAX)
  ) u_core (
      .clk(clk),
      .rst_n(rst_n),
      .job(job),
      .slot(slot),
      .llr(llr),
      .chan(chan),
      .tile_start(tile_start),
      .job_e(job_e),
      .word_base(word_base),
      .tile_read_enable(tile_read_enable),
      .tile_req(tile_req),
      .tile_addr(tile_addr),
      .row_valid(row_valid),
      .row_llr(row_llr),
      .row_pos(row_pos[NMaxLog2-1:0]),
      .row_count(row_count),
      .tile_busy(tile_busy),
      .tile_done(tile_done)
  );

  // CHANNEL DEINTERLEAVER
  // The cancel and the store read data and valid come straight from the ports, so that the
  // core has no path from these inputs through to the tile.
  atl_rrec_tile u_tile (
      .clk(clk),
      .rst_n(rst_n),
      .start(tile_start),
      .flush(job.cancel),
      .e(job_e),
      .word_base(word_base),
      .read_req(tile_req),
      .read_addr(tile_addr),
      .read_valid(llr.rvalid),
      .read_enable(tile_read_enable),
      .read_data(llr.rdata),
      .row_valid(row_valid),
      .row_llr(row_llr),
      .row_pos(row_pos),
      .row_count(row_count),
      .busy(tile_busy),
      .done(tile_done)
  );

endmodule
