// PBCH payload descrambling and deinterleaving of a found PBCH record.
module atl_out_pbch
  import atl_pkg::*;
(
    input logic [PbchA-1:0] coded,  // d(i) in bit i
    input cell_id_t cell_id,
    input logic lmax64,
    output logic [PbchA-1:0] payload  // payload bit i in bit i
);

  localparam int unsigned PhaseNum = 4;  // values of v'
  localparam int unsigned ChoiceNum = 2 * PhaseNum;  // v' for each L_max class
  localparam logic [4:0] SfnThirdLsb = 5'd7;  // entries of G
  localparam logic [4:0] SfnSecondLsb = 5'd8;
  localparam logic [4:0] HalfFrame = 5'd10;
  localparam logic [4:0] BlockIndexFirst = 5'd11;
  localparam logic [4:0] BlockIndexLast = 5'd13;
  localparam int unsigned SpanSmall = 29;  // M for L_max 4 or 8
  localparam int unsigned SpanLarge = 26;  // M for L_max 64

  typedef logic [PbchScrambleBits-1:0] scramble_t;

  // CONSTANT MAPS
  function automatic int unsigned pattern(logic [4:0] entry);
    return 32'(atl_tables_pkg::PBCH_G[entry]);
  endfunction

  // One exit each, because Verilator counts no block whose only statement is a return
  function automatic bit excluded(int unsigned position, bit lmax_64);
    bit result;
    result = position == pattern(SfnThirdLsb) || position == pattern(SfnSecondLsb) ||
        position == pattern(HalfFrame);
    if (lmax_64) begin
      for (logic [4:0] entry = BlockIndexFirst; entry <= BlockIndexLast; entry++) begin
        if (position == pattern(entry)) result = 1'b1;
      end
    end
    return result;
  endfunction

  // j + v'M of a scrambled position, j counting the scrambled positions below it
  function automatic int unsigned scramble_index(int unsigned position, bit lmax_64,
                                                 int unsigned phase_value);
    int unsigned rank;
    if (excluded(position, lmax_64)) return 0;
    rank = 0;
    for (int unsigned below = 0; below < position; below++) begin
      if (!excluded(below, lmax_64)) rank++;
    end
    return rank + phase_value * (lmax_64 ? SpanLarge : SpanSmall);
  endfunction

  // Entry of G that carries payload bit i
  function automatic logic [4:0] payload_entry(int unsigned bit_index);
    logic [4:0] entry;
    if (bit_index >= 1 && bit_index <= 6) entry = 5'(bit_index - 1);
    else if (bit_index >= 24) entry = 5'(bit_index - 18);
    else if (bit_index == 0) entry = 5'd14;
    else entry = 5'(bit_index + 8);
    return entry;
  endfunction

  // SCRAMBLING SEQUENCE
  // x1 is fixed and x2 is linear in c_init, so c(0) to c(115) is a constant XOR of columns.
  scramble_t scramble;

  always_comb begin
    scramble = atl_tables_pkg::PBCH_SCRAMBLE_X1;
    for (int unsigned b = 0; b < CellIdWidth; b++) begin
      if (cell_id[b]) scramble = scramble ^ atl_tables_pkg::PBCH_SCRAMBLE_COL[b];
    end
  end

  // DESCRAMBLING
  logic [1:0] phase;  // v'
  logic [$clog2(ChoiceNum)-1:0] choice;
  logic [PbchA-1:0] descrambled;

  assign phase  = {coded[pattern(SfnThirdLsb)], coded[pattern(SfnSecondLsb)]};
  assign choice = {lmax64, phase};

  for (genvar i = 0; i < PbchA; i++) begin : g_position
    logic [ChoiceNum-1:0] mask;

    for (genvar v = 0; v < PhaseNum; v++) begin : g_phase
      localparam int unsigned SmallIndex = scramble_index(i, 1'b0, v);
      localparam int unsigned LargeIndex = scramble_index(i, 1'b1, v);

      assign mask[v] = excluded(i, 1'b0) ? 1'b0 : scramble[SmallIndex];
      assign mask[PhaseNum+v] = excluded(i, 1'b1) ? 1'b0 : scramble[LargeIndex];
    end

    assign descrambled[i] = coded[i] ^ mask[choice];
  end

  // DEINTERLEAVING
  for (genvar i = 0; i < PbchA; i++) begin : g_payload
    assign payload[i] = descrambled[pattern(payload_entry(i))];
  end

endmodule
