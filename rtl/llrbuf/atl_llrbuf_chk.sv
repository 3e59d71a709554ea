// Assertions for the LLR store.
module atl_llrbuf_chk
  import atl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic tvalid,
    input logic tready,
    input logic [AxiDataWidth-1:0] tdata,
    input logic [AxiStrbWidth-1:0] tkeep,
    input logic tlast,
    input logic [AxisUserWidth-1:0] tuser,

    input logic [1:0] half_sealed,
    input logic release_valid,
    input logic release_half,

    input logic rd_req,
    input logic rd_half,
    input logic rd_rvalid,
    input logic [1:0][StoreCces-1:0] written,

    input logic head_valid,
    input logic skid_valid,
    input logic head_fire,
    input logic head_last,
    input logic head_half,
    input logic head_filling,
    input logic writer_fire,
    input logic writer_half,

    input logic [1:0] ram_cs,
    input logic [1:0] ram_we
);

  localparam int unsigned CountWidth = 3;

  logic beat_fire;
  logic past_reset;  // rst_n was low at the edge before

  assign beat_fire = tvalid && tready;

  always_ff @(posedge clk) past_reset <= !rst_n;

  // STREAM HANDSHAKE
  a_ready_low_after_reset :
  assert property (@(posedge clk) past_reset |-> !tready);

  // Holding the beat is the source's duty; a testbench fault shows up here.
  a_source_holds_beat :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      {tdata, tkeep, tlast, tuser}
  ));

  // INPUT REGISTERS
  a_ready_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) tready |-> !skid_valid);

  a_skid_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> head_valid);

  a_full_rate :
  assert property (@(posedge clk) disable iff (!rst_n) beat_fire && head_fire |=> !skid_valid);

  a_no_beat_for_sealed_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_fire |-> head_filling || !half_sealed[head_half]);

  // READ PORT
  a_read_sealed_half_only :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req |-> half_sealed[rd_half]);

  // A request sampled at the edge that starts reset gets no data, so past_reset masks it
  a_rvalid_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_rvalid == (!past_reset && $past(rd_req)));

  a_release_clears_map :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |=> written[$past(
      release_half
  )] == '0);

  // ONE ACCESS PER HALF
  // A sealed half may still take the words of the packet whose last beat was taken before
  // the seal, six words at most.
  for (genvar h = 0; h < 2; h++) begin : g_half
    logic [CountWidth-1:0] words_since_last;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        words_since_last <= CountWidth'(6);
      end else if (head_fire && head_last && (head_half == 1'(h))) begin
        words_since_last <= '0;
      end else if (ram_cs[h] && ram_we[h] && (words_since_last != '1)) begin
        words_since_last <= words_since_last + 1'b1;
      end
    end

    a_no_read_and_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(rd_req && (rd_half == 1'(h)) && ram_cs[h] && ram_we[h]));

    a_select_only_to_access :
    assert property (@(posedge clk) disable iff (!rst_n)
        ram_cs[h] == ((rd_req && (rd_half == 1'(h))) || (writer_fire && (writer_half == 1'(h)))));

    a_no_write_to_sealed_half :
    assert property (@(posedge clk) disable iff (!rst_n)
        ram_cs[h] && ram_we[h] && half_sealed[h] |-> words_since_last < CountWidth'(6));
  end

endmodule
