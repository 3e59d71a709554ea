// Assertions for the result writer.
module atl_out_chk
  import atl_pkg::*;
#(
    parameter int unsigned Outstanding   = 4,
    parameter int unsigned OutLevelWidth = 3
) (
    input logic clk,
    input logic rst_n,

    input logic res_valid,
    input logic res_ready,
    input logic res_idle,
    input payload_t res_payload,
    input cell_id_t res_cell_id,
    input logic res_lmax64,
    input logic pbch_found,
    input payload_t payload,  // as written

    input logic awvalid,
    input logic awready,
    input logic [AxiIdWidth-1:0] awid,
    input logic [AxiAddrWidth-1:0] awaddr,
    input logic [7:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic [3:0] awcache,
    input logic [2:0] awprot,
    input logic wvalid,
    input logic wready,
    input logic [AxiDataWidth-1:0] wdata,
    input logic [AxiStrbWidth-1:0] wstrb,
    input logic wlast,
    input logic bvalid,
    input logic bready,

    input logic pop,
    input logic empty,
    input logic [OutLevelWidth-1:0] outstanding,

    input logic evt_dci_found,
    input logic evt_pbch_found
);

  // RESET
  a_quiet_after_reset :
  assert property (@(posedge clk) !$past(rst_n) |-> !awvalid && !wvalid && !bready && !res_ready);

  // WRITE ADDRESS
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      awvalid && !awready
  ) |-> awvalid && awaddr == $past(
      awaddr
  ));

  a_aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> awid == '0 && awlen == 8'd1 && awsize == 3'd4 && awburst == 2'b01
          && awcache == 4'b0011 && awprot == 3'b000 && awaddr[4:0] == '0);

  // WRITE DATA
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      wvalid && !wready
  ) |-> wvalid && wdata == $past(
      wdata
  ) && wlast == $past(
      wlast
  ));

  a_w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wstrb == '1);

  // Beats taken so far, counted from reset: every even beat is the first of a record and
  // every odd beat its last. AXI defines wlast only while wvalid is high.
  logic second_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) second_beat <= 1'b0;
    else if (wvalid && wready) second_beat <= !second_beat;
  end

  a_w_two_beats :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wlast == second_beat);

  // WRITE RESPONSE AND OCCUPANCY
  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) bready |-> outstanding != '0);

  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= OutLevelWidth'(Outstanding));

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) res_idle |-> !awvalid && !wvalid && !bready);

  // STATUS FIFO
  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty);

  // INTAKE
  a_res_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      res_valid && !res_ready
  ) |-> res_valid);

  // PBCH PAYLOAD
  // The written payload is encoded again by 3GPP TS 38.212 sections 7.1.1 and 7.1.2, with the
  // Gold sequence stepped here rather than taken from the column tables of the design.
  localparam int unsigned GoldShift = 1600;
  localparam int unsigned GoldWidth = 31;

  function automatic logic [PbchScrambleBits-1:0] gold_sequence(cell_id_t cell_id);
    logic [GoldWidth-1:0] x1;
    logic [GoldWidth-1:0] x2;
    logic [PbchScrambleBits-1:0] scramble;
    x1 = GoldWidth'(1);
    x2 = GoldWidth'(cell_id);
    for (int unsigned n = 0; n < GoldShift + PbchScrambleBits; n++) begin
      if (n >= GoldShift) scramble[n-GoldShift] = x1[0] ^ x2[0];
      x1 = {x1[3] ^ x1[0], x1[GoldWidth-1:1]};
      x2 = {x2[3] ^ x2[2] ^ x2[1] ^ x2[0], x2[GoldWidth-1:1]};
    end
    return scramble;
  endfunction

  function automatic int unsigned interleaver_entry(int unsigned i);
    if (i == 0) return 14;
    if (i <= 6) return i - 1;
    if (i <= 23) return i + 8;
    return i - 18;
  endfunction

  function automatic logic [PbchA-1:0] pbch_encode(logic [PbchA-1:0] bits, cell_id_t cell_id,
                                                   logic lmax64);
    logic [PbchA-1:0] word;
    logic [PbchScrambleBits-1:0] scramble;
    int unsigned span;
    int unsigned phase;
    int unsigned j;
    for (int unsigned i = 0; i < PbchA; i++) begin
      word[atl_tables_pkg::PBCH_G[interleaver_entry(i)]] = bits[i];
    end
    scramble = gold_sequence(cell_id);
    span = lmax64 ? 26 : 29;
    phase = 2 * 32'(bits[25]) + 32'(bits[26]);
    j = 0;
    for (int unsigned i = 0; i < PbchA; i++) begin
      logic [4:0] position;
      logic skip;
      position = 5'(i);
      skip = position == atl_tables_pkg::PBCH_G[7] || position == atl_tables_pkg::PBCH_G[8]
          || position == atl_tables_pkg::PBCH_G[10];
      if (lmax64) begin
        skip = skip || position == atl_tables_pkg::PBCH_G[11]
            || position == atl_tables_pkg::PBCH_G[12] || position == atl_tables_pkg::PBCH_G[13];
      end
      if (!skip) begin
        word[i] ^= scramble[j+phase*span];
        j++;
      end
    end
    return word;
  endfunction

  logic pbch_check;
  logic [PbchA-1:0] pbch_coded;
  logic [PbchA-1:0] pbch_encoded;

  always_ff @(posedge clk) begin
    if (!rst_n) pbch_check <= 1'b0;
    else pbch_check <= res_valid && res_ready && pbch_found;
    if (res_valid && res_ready && pbch_found) begin
      pbch_coded   <= res_payload[PbchA-1:0];
      pbch_encoded <= pbch_encode(payload[PbchA-1:0], res_cell_id, res_lmax64);
    end
  end

  a_pbch_payload :
  assert property (@(posedge clk) disable iff (!rst_n) pbch_check |-> pbch_encoded == pbch_coded);

  a_pbch_payload_high_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && pbch_found |-> payload[AMax-1:PbchA] == '0);

  a_payload_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && !pbch_found |-> payload == res_payload);

  a_found_events_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(evt_dci_found && evt_pbch_found));

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) outstanding == OutLevelWidth'(Outstanding));

  c_b_meets_accept :
  cover property (@(posedge clk) disable iff (!rst_n) bvalid && bready && res_valid && res_ready);

endmodule
