// Parity-check positions of a UCI construction, found beside the reliability scan.
module atl_cons_pc
  import atl_pkg::*;
  import atl_tables_pkg::*;
#(
    parameter  int unsigned ChunkLanes = 32,
    localparam int unsigned ChunkNum   = NMax / ChunkLanes,
    localparam int unsigned ChunkWidth = $clog2(ChunkNum)
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic cancel,
    input k_t   k,

    // RELIABILITY SCAN, MOST RELIABLE CHUNK FIRST
    input logic scan_valid,
    input logic [ChunkWidth-1:0] scan_chunk,
    input logic [ChunkLanes-1:0] scan_usable,  // lane 0 is the most reliable

    // RANKS OF THE USABLE POSITIONS K + 1 TO K + 3 AND OF THE WEIGHT CANDIDATE
    output logic [UciPcNum-1:0] slot_found,
    output logic [NMaxLog2-1:0] slot_rank[UciPcNum],
    output logic weight_found,
    output logic [NMaxLog2-1:0] weight_rank
);

  localparam int unsigned LaneWidth = $clog2(ChunkLanes);
  localparam int unsigned GroupLanes = 8;
  localparam int unsigned GroupNum = ChunkLanes / GroupLanes;
  localparam int unsigned CountWidth = NMaxLog2 + 1;
  localparam int unsigned WeightWidth = 4;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [WeightWidth-1:0] weight_t;

  typedef struct packed {
    logic found;
    weight_t weight;
    logic [LaneWidth-1:0] lane;
  } pick_t;

  // Ones in the index of the position at a scan lane
  function automatic weight_t index_weight(logic [ChunkWidth-1:0] chunk,
                                           logic [LaneWidth-1:0] lane);
    logic [NMaxLog2-1:0] position;
    weight_t count;
    position = REL_SEQ[~{chunk, lane}];
    count = '0;
    for (int unsigned b = 0; b < NMaxLog2; b++) count += weight_t'(position[b]);
    return count;
  endfunction

  // STAGE A: PREFIX COUNTS INSIDE EACH GROUP OF EIGHT
  logic a_valid;
  logic [ChunkWidth-1:0] a_chunk;
  logic [ChunkLanes-1:0] a_usable;
  logic [3:0] a_local[ChunkLanes];  // usable lanes up to and including this one
  logic [3:0] a_group_total[GroupNum];
  count_t count_before;  // usable positions in earlier chunks

  always_ff @(posedge clk) begin
    if (!rst_n || cancel) begin
      a_valid <= 1'b0;
    end else begin
      a_valid <= scan_valid;
    end
  end

  always_ff @(posedge clk) begin
    a_chunk  <= scan_chunk;
    a_usable <= scan_usable;
    for (int unsigned g = 0; g < GroupNum; g++) begin
      a_group_total[g] <= popcount8(scan_usable[g*GroupLanes+:GroupLanes]);
      for (int unsigned j = 0; j < GroupLanes; j++) begin
        a_local[g*GroupLanes+j] <=
            popcount8(scan_usable[g*GroupLanes+:GroupLanes] & ((8'(2) << j) - 1'b1));
      end
    end
  end

  // Order of each usable lane among the usable positions of the scan, compared with the targets
  logic [5:0] group_base[GroupNum];
  logic [5:0] in_chunk[ChunkLanes];
  count_t slot_need[UciPcNum];
  count_t room;  // weight candidates left, the K most reliable
  logic [ChunkLanes-1:0] a_slot_hit[UciPcNum];
  logic [ChunkLanes-1:0] a_candidate;

  always_comb begin
    group_base[0] = '0;
    for (int unsigned g = 1; g < GroupNum; g++) begin
      group_base[g] = group_base[g-1] + 6'(a_group_total[g-1]);
    end
    for (int unsigned lane = 0; lane < ChunkLanes; lane++) begin
      in_chunk[lane] = group_base[lane/GroupLanes] + 6'(a_local[lane]);
    end

    room = count_t'(k) > count_before ? count_t'(k) - count_before : '0;
    for (int unsigned i = 0; i < UciPcNum; i++) begin
      slot_need[i] = count_t'(k) + count_t'(i + 1) - count_before;
      for (int unsigned lane = 0; lane < ChunkLanes; lane++) begin
        a_slot_hit[i][lane] = a_usable[lane] && count_t'(in_chunk[lane]) == slot_need[i];
      end
    end
    for (int unsigned lane = 0; lane < ChunkLanes; lane++) begin
      a_candidate[lane] = a_usable[lane] && count_t'(in_chunk[lane]) <= room;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      count_before <= '0;
    end else if (a_valid) begin
      count_before <= count_before + count_t'(group_base[GroupNum-1]) +
          count_t'(a_group_total[GroupNum-1]);
    end
  end

  // STAGE B: SLOT RANKS AND THE LIGHTEST CANDIDATE OF EACH GROUP
  logic b_valid;
  logic [ChunkWidth-1:0] b_chunk;
  logic [ChunkLanes-1:0] b_slot_hit[UciPcNum];
  logic [ChunkLanes-1:0] b_candidate;
  weight_t b_weight[ChunkLanes];

  always_ff @(posedge clk) begin
    if (!rst_n || cancel) begin
      b_valid <= 1'b0;
    end else begin
      b_valid <= a_valid;
    end
  end

  always_ff @(posedge clk) begin
    b_chunk <= a_chunk;
    b_slot_hit <= a_slot_hit;
    b_candidate <= a_candidate;
  end

  always_comb begin
    for (int unsigned lane = 0; lane < ChunkLanes; lane++) begin
      b_weight[lane] = index_weight(b_chunk, LaneWidth'(lane));
    end
  end

  // Each target is met in exactly one lane of one chunk
  logic [LaneWidth-1:0] b_slot_lane[UciPcNum];

  always_comb begin
    for (int unsigned i = 0; i < UciPcNum; i++) begin
      b_slot_lane[i] = '0;
      for (int unsigned lane = 0; lane < ChunkLanes; lane++) begin
        if (b_slot_hit[i][lane]) b_slot_lane[i] = b_slot_lane[i] | LaneWidth'(lane);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      slot_found <= '0;
      for (int unsigned i = 0; i < UciPcNum; i++) slot_rank[i] <= '0;
    end else if (b_valid) begin
      for (int unsigned i = 0; i < UciPcNum; i++) begin
        if (|b_slot_hit[i]) begin
          slot_found[i] <= 1'b1;
          slot_rank[i]  <= ~{b_chunk, b_slot_lane[i]};
        end
      end
    end
  end

  // Pairwise minimum trees. The left side holds the lower lanes, which are the more reliable,
  // so it wins a tie.
  function automatic pick_t lighter(pick_t left, pick_t right);
    if (left.found && (!right.found || left.weight <= right.weight)) return left;
    return right;
  endfunction

  pick_t lane_pick[ChunkLanes];
  pick_t pair_pick[ChunkLanes/2];
  pick_t quad_pick[ChunkLanes/4];
  pick_t group_pick[GroupNum];

  always_comb begin
    for (int unsigned lane = 0; lane < ChunkLanes; lane++) begin
      lane_pick[lane].found  = b_candidate[lane];
      lane_pick[lane].weight = b_weight[lane];
      lane_pick[lane].lane   = LaneWidth'(lane);
    end
    for (int unsigned i = 0; i < ChunkLanes / 2; i++) begin
      pair_pick[i] = lighter(lane_pick[2*i], lane_pick[2*i+1]);
    end
    for (int unsigned i = 0; i < ChunkLanes / 4; i++) begin
      quad_pick[i] = lighter(pair_pick[2*i], pair_pick[2*i+1]);
    end
    for (int unsigned g = 0; g < GroupNum; g++) begin
      group_pick[g] = lighter(quad_pick[2*g], quad_pick[2*g+1]);
    end
  end

  // STAGE C: LIGHTEST CANDIDATE OF THE CHUNK AGAINST THE EARLIER CHUNKS
  logic c_valid;
  logic [ChunkWidth-1:0] c_chunk;
  pick_t c_group_pick[GroupNum];

  always_ff @(posedge clk) begin
    if (!rst_n || cancel) begin
      c_valid <= 1'b0;
    end else begin
      c_valid <= b_valid;
    end
  end

  always_ff @(posedge clk) begin
    c_chunk <= b_chunk;
    c_group_pick <= group_pick;
  end

  pick_t   chunk_pick;
  weight_t best_weight;

  assign chunk_pick = lighter(
      lighter(c_group_pick[0], c_group_pick[1]), lighter(c_group_pick[2], c_group_pick[3])
  );

  // An earlier chunk is more reliable, so a later one must be strictly lighter
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      weight_found <= 1'b0;
      best_weight  <= '0;
      weight_rank  <= '0;
    end else if (c_valid && chunk_pick.found &&
                 (!weight_found || chunk_pick.weight < best_weight)) begin
      weight_found <= 1'b1;
      best_weight  <= chunk_pick.weight;
      weight_rank  <= ~{c_chunk, chunk_pick.lane};
    end
  end

endmodule
