// Interleaver sequence of a cache entry, packed eight values per macro word.
module atl_cons_pi
  import atl_pkg::*;
  import atl_tables_pkg::*;
#(
    parameter int unsigned PiLanes = 8,
    localparam int unsigned PiGroups = (KMax + PiLanes - 1) / PiLanes,
    localparam int unsigned PiGroupWidth = $clog2(PiGroups)
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic cancel,
    input logic uci,  // identity sequence
    input k_t k,

    output logic pi_we,
    output logic [PiGroupWidth-1:0] pi_waddr,
    output k_t [PiLanes-1:0] pi_wdata,
    output logic pi_done
);

  localparam int unsigned PiLaneWidth = $clog2(PiLanes);

  logic identity;
  k_t pi_base;  // 164 - K, zero for UCI
  logic [KWidth:0] pi_limit;  // values taken from the pattern, K for UCI

  logic pi_issue;
  logic [PiGroupWidth-1:0] pi_group;

  logic g0_valid;
  logic g0_last;
  logic [PiLanes-1:0] g0_lane_valid;
  k_t [PiLanes-1:0] g0_value;

  logic g1_valid;
  logic g1_last;
  logic [PiLanes-1:0] g1_keep;
  k_t [PiLanes-1:0] g1_value;

  logic g2_valid;
  logic g2_last;
  k_t [PiLanes-1:0] g2_lanes;
  logic [PiLaneWidth:0] g2_count;

  k_t [2*PiLanes-1:0] pack_buffer;
  logic [PiLaneWidth-1:0] pack_fill;
  logic pack_flush;

  // Issue
  always_ff @(posedge clk) begin
    if (!rst_n || cancel) begin
      pi_issue <= 1'b0;
      pi_group <= '0;
    end else if (start) begin
      pi_issue <= 1'b1;
      pi_group <= '0;
    end else if (pi_issue) begin
      pi_group <= pi_group + 1'b1;
      if (pi_group == PiGroupWidth'(PiGroups - 1)) pi_issue <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      identity <= 1'b0;
      pi_base  <= '0;
      pi_limit <= '0;
    end else if (start) begin
      identity <= uci;
      pi_base  <= uci ? '0 : k_t'(KMax) - k;
      pi_limit <= uci ? (KWidth + 1)'(k) : (KWidth + 1)'(KMax);
    end
  end

  // Pattern read, or the index itself for UCI
  always_ff @(posedge clk) begin
    if (!rst_n || cancel) begin
      g0_valid <= 1'b0;
    end else begin
      g0_valid <= pi_issue;
    end
  end

  always_ff @(posedge clk) begin
    g0_last <= pi_group == PiGroupWidth'(PiGroups - 1);
    for (int unsigned lane = 0; lane < PiLanes; lane++) begin
      g0_lane_valid[lane] <= (KWidth + 1)'({pi_group, PiLaneWidth'(lane)}) < pi_limit;
      if (identity) begin
        g0_value[lane] <= k_t'({pi_group, PiLaneWidth'(lane)});
      end else begin
        g0_value[lane] <= 32'({pi_group, PiLaneWidth'(lane)}) < KMax ?
            CRC_IL_PATTERN[{pi_group, PiLaneWidth'(lane)}] : '0;
      end
    end
  end

  // Keep entries not below 164 - K
  always_ff @(posedge clk) begin
    if (!rst_n || cancel) begin
      g1_valid <= 1'b0;
    end else begin
      g1_valid <= g0_valid;
    end
  end

  always_ff @(posedge clk) begin
    g1_last <= g0_last;
    for (int unsigned lane = 0; lane < PiLanes; lane++) begin
      g1_keep[lane]  <= g0_lane_valid[lane] && g0_value[lane] >= pi_base;
      g1_value[lane] <= g0_value[lane] - pi_base;
    end
  end

  // Compact the kept lanes to the bottom
  always_ff @(posedge clk) begin
    if (!rst_n || cancel) begin
      g2_valid <= 1'b0;
    end else begin
      g2_valid <= g1_valid;
    end
  end

  k_t [PiLanes-1:0] g1_compact;

  always_comb begin
    g1_compact = '0;
    for (int unsigned out = 0; out < PiLanes; out++) begin
      for (int unsigned lane = 0; lane < PiLanes; lane++) begin
        if (g1_keep[lane] && popcount8(g1_keep & ((8'(1) << lane) - 1'b1)) == 4'(out)) begin
          g1_compact[out] = g1_compact[out] | g1_value[lane];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    g2_last  <= g1_last;
    g2_count <= popcount8(g1_keep);
    g2_lanes <= g1_compact;
  end

  // Pack into whole words, one write per cycle, and flush the partial word after the last group
  k_t   [  2*PiLanes-1:0] pack_merged;
  logic [PiLaneWidth+1:0] pack_level;

  always_comb begin
    pack_level = (PiLaneWidth + 2)'(pack_fill) + (PiLaneWidth + 2)'(g2_count);
    for (int unsigned lane = 0; lane < 2 * PiLanes; lane++) begin
      if (lane < 32'(pack_fill)) begin
        pack_merged[lane] = pack_buffer[lane];
      end else if (lane < 32'(pack_level)) begin
        pack_merged[lane] = g2_lanes[PiLaneWidth'(lane-32'(pack_fill))];
      end else begin
        pack_merged[lane] = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start || cancel) begin
      pack_buffer <= '0;
      pack_fill <= '0;
      pack_flush <= 1'b0;
      pi_we <= 1'b0;
      pi_waddr <= '0;
      pi_wdata <= '0;
      pi_done <= 1'b0;
    end else begin
      pi_we <= 1'b0;
      pack_flush <= 1'b0;
      if (pi_we) pi_waddr <= pi_waddr + 1'b1;

      if (g2_valid) begin
        if (pack_level >= (PiLaneWidth + 2)'(PiLanes)) begin
          pi_we <= 1'b1;
          pi_wdata <= pack_merged[PiLanes-1:0];
          pack_buffer <= {{PiLanes{k_t'(0)}}, pack_merged[2*PiLanes-1:PiLanes]};
          pack_fill <= PiLaneWidth'(pack_level - (PiLaneWidth + 2)'(PiLanes));
        end else begin
          pack_buffer <= pack_merged;
          pack_fill   <= PiLaneWidth'(pack_level);
        end
        pack_flush <= g2_last;
      end

      if (pack_flush) begin
        if (pack_fill != '0) begin
          pi_we <= 1'b1;
          pi_wdata <= pack_buffer[PiLanes-1:0];
        end
        pi_done <= 1'b1;
      end
    end
  end

endmodule
