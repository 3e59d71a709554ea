// Polar code construction with a four-entry cache keyed by (link, K, E).
module atl_cons
  import atl_pkg::*;
  import atl_tables_pkg::*;
(
    input logic clk,
    input logic rst_n,
    atl_job_if.cons job,
    atl_cons_rd_if.cons rd,
    input logic invalidate
);

  localparam int unsigned ChunkLanes = 32;
  localparam int unsigned ChunkLaneWidth = 5;
  localparam int unsigned ChunkNum = NMax / ChunkLanes;
  localparam int unsigned ChunkWidth = $clog2(ChunkNum);
  localparam int unsigned PosWidth = NMaxLog2;
  localparam int unsigned LimitWidth = NMaxLog2 + 1;
  localparam int unsigned CountWidth = NMaxLog2 + 1;
  localparam int unsigned SubblockNum = 32;
  localparam int unsigned SubblockWidth = 5;
  localparam int unsigned GroupLanes = 8;
  localparam int unsigned GroupNum = ChunkLanes / GroupLanes;
  localparam int unsigned PiLanes = 8;
  localparam int unsigned PiGroups = (KMax + PiLanes - 1) / PiLanes;
  localparam int unsigned PiGroupWidth = $clog2(PiGroups);

  typedef logic [PosWidth-1:0] pos_t;
  typedef logic [PosWidth-1:0] rank_t;  // 511 for the most reliable position
  typedef logic [LimitWidth-1:0] limit_t;
  typedef logic [CacheIdxWidth-1:0] entry_idx_t;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_LOOKUP,
    ST_BUILD
  } state_e;

  // Inverse sub-block permutation, from a position to its output index
  function automatic logic [SubblockWidth-1:0] subblock_inverse(logic [SubblockWidth-1:0] block);
    logic [SubblockWidth-1:0] result;
    result = '0;
    for (int unsigned i = 0; i < SubblockNum; i++) begin
      if (SUBBLOCK_PERM[i] == block) result = SubblockWidth'(i);
    end
    return result;
  endfunction

  function automatic logic [5:0] popcount32(logic [ChunkLanes-1:0] bits);
    logic [2:0] nibble[8];
    logic [3:0] octet [4];
    logic [4:0] half  [2];
    for (int unsigned i = 0; i < 8; i++) begin
      nibble[i] = 3'(bits[4*i]) + 3'(bits[4*i+1]) + 3'(bits[4*i+2]) + 3'(bits[4*i+3]);
    end
    for (int unsigned i = 0; i < 4; i++) octet[i] = 4'(nibble[2*i]) + 4'(nibble[2*i+1]);
    for (int unsigned i = 0; i < 2; i++) half[i] = 5'(octet[2*i]) + 5'(octet[2*i+1]);
    return 6'(half[0]) + 6'(half[1]);
  endfunction

  // A node over a PC leaf is never a fast node
  function automatic node_word_t split_pc(node_word_t node, logic [NodeMax-1:0] pc);
    node_word_t result;
    result = node;
    for (int unsigned j = 0; j < 8; j++) if (|pc[2*j+:2]) result.stage1[j] = NODE_SPLIT;
    for (int unsigned j = 0; j < 4; j++) if (|pc[4*j+:4]) result.stage2[j] = NODE_SPLIT;
    for (int unsigned j = 0; j < 2; j++) if (|pc[8*j+:8]) result.stage3[j] = NODE_SPLIT;
    if (|pc) result.stage4 = NODE_SPLIT;
    return result;
  endfunction

  logic [SubblockWidth-1:0] subblock_inv[SubblockNum];

  for (genvar b = 0; b < SubblockNum; b++) begin : g_subblock_inv
    assign subblock_inv[b] = subblock_inverse(SubblockWidth'(b));
  end

  // CONTROL AND CACHE TAGS

  state_e state;
  state_e state_next;
  logic ready_q;  // idle, but low in the first cycle after reset
  logic busy_q;  // out of idle
  logic key_uci;
  k_t key_k;
  e_t key_e;
  rm_param_t key_rm;

  logic [CacheEntries-1:0] tag_valid;
  logic [CacheEntries-1:0] tag_uci;
  k_t tag_k[CacheEntries];
  e_t tag_e[CacheEntries];
  logic [CacheIdxWidth-1:0] age[CacheEntries];  // 0 for the most recently used

  entry_idx_t build_entry;
  logic done_q;
  entry_idx_t done_entry;

  logic accept;
  logic cancel_active;
  logic [CacheEntries-1:0] tag_live;
  logic [CacheEntries-1:0] match;
  logic hit;
  entry_idx_t hit_entry;
  logic victim_found;
  entry_idx_t victim;
  logic build_start;
  logic build_finish;
  logic touch;
  entry_idx_t touch_entry;

  // Ready and busy are driven straight from flops for the port budgets, so the cancel is
  // applied to the accept instead. Busy must then repeat the state out of idle, and the
  // power unit's hold at the fast corner needs more delay than two gates after the state.
  assign job.cons_ready = ready_q;
  assign job.cons_busy = busy_q;
  assign job.cons_done = done_q;
  assign job.cons_entry = done_entry;

  assign accept = job.cons_valid && ready_q && !job.cancel;
  assign cancel_active = job.cancel && state != ST_IDLE;

  // Entries dropped in this cycle count as free
  assign tag_live = tag_valid & ~(invalidate ? ~job.cons_lock : '0);

  // Lookup
  always_comb begin
    match = '0;
    hit_entry = '0;
    for (int unsigned i = 0; i < CacheEntries; i++) begin
      match[i] = tag_live[i] && tag_uci[i] == key_uci && tag_k[i] == key_k && tag_e[i] == key_e;
      if (match[i]) hit_entry = entry_idx_t'(i);
    end
    hit = |match;
  end

  // Victim: a free unlocked entry, else the least recently used unlocked one
  always_comb begin
    logic free_found;
    logic [CacheIdxWidth-1:0] oldest_age;
    free_found = 1'b0;
    victim_found = 1'b0;
    victim = '0;
    oldest_age = '0;
    for (int unsigned i = 0; i < CacheEntries; i++) begin
      if (!job.cons_lock[i] && !tag_live[i] && !free_found) begin
        free_found = 1'b1;
        victim = entry_idx_t'(i);
      end
    end
    if (free_found) begin
      victim_found = 1'b1;
    end else begin
      for (int unsigned i = 0; i < CacheEntries; i++) begin
        if (!job.cons_lock[i] && (!victim_found || age[i] > oldest_age)) begin
          victim_found = 1'b1;
          victim = entry_idx_t'(i);
          oldest_age = age[i];
        end
      end
    end
  end

  assign build_start = state == ST_LOOKUP && !job.cancel && !hit && victim_found;
  assign touch = (state == ST_LOOKUP && !job.cancel && hit) || build_finish;
  assign touch_entry = build_finish ? build_entry : hit_entry;

  // Next state
  always_comb begin
    state_next = state;
    if (cancel_active) begin
      state_next = ST_IDLE;
    end else begin
      case (state)
        ST_IDLE: if (accept) state_next = ST_LOOKUP;
        ST_LOOKUP: begin
          if (hit) state_next = ST_IDLE;
          else if (victim_found) state_next = ST_BUILD;
        end
        ST_BUILD: if (build_finish) state_next = ST_IDLE;
        default: state_next = ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      ready_q <= 1'b0;
      busy_q <= 1'b0;
      key_uci <= 1'b0;
      key_k <= '0;
      key_e <= '0;
      key_rm <= '0;
      build_entry <= '0;
      done_q <= 1'b0;
      done_entry <= '0;
    end else begin
      state <= state_next;
      ready_q <= state_next == ST_IDLE;
      busy_q <= state_next != ST_IDLE;
      done_q <= 1'b0;
      if (accept) begin
        key_uci <= job.job.uci;
        key_k   <= job.job.k;
        key_e   <= job.job.e;
        key_rm  <= job.job.rm;
      end

      if (state == ST_LOOKUP && !job.cancel && hit) begin
        done_q <= 1'b1;
        done_entry <= hit_entry;
      end
      if (build_start) build_entry <= victim;
      if (build_finish) begin
        done_q <= 1'b1;
        done_entry <= build_entry;
      end
    end
  end

  // Tags: a build clears its entry first, and the invalidate is applied before a finishing build
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid <= '0;
      tag_uci   <= '0;
      for (int unsigned i = 0; i < CacheEntries; i++) begin
        tag_k[i] <= '0;
        tag_e[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < CacheEntries; i++) begin
        if (invalidate && !job.cons_lock[i]) tag_valid[i] <= 1'b0;
        if (build_start && victim == entry_idx_t'(i)) tag_valid[i] <= 1'b0;
        if (build_finish && build_entry == entry_idx_t'(i)) begin
          tag_valid[i] <= 1'b1;
          tag_uci[i] <= key_uci;
          tag_k[i] <= key_k;
          tag_e[i] <= key_e;
        end
      end
    end
  end

  // LRU ages stay a permutation of 0 to 3
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < CacheEntries; i++) age[i] <= CacheIdxWidth'(i);
    end else if (touch) begin
      for (int unsigned i = 0; i < CacheEntries; i++) begin
        if (touch_entry == entry_idx_t'(i)) age[i] <= '0;
        else if (age[i] < age[touch_entry]) age[i] <= age[i] + 1'b1;
      end
    end
  end

  // BUILD PARAMETERS

  limit_t size_n;  // N
  limit_t punct_limit;  // outputs below N - E are punctured
  limit_t short_limit;  // outputs from E on are shortened
  limit_t low_limit;  // positions below T are frozen under puncturing
  logic punct;
  logic short_mode;
  logic [2:0] sub_shift;  // log2(N / 32)
  logic parity;  // UCI with PC bits
  logic weight_bit;  // one of them on the lightest row

  // Registered during the lookup cycle, so they are stable for the whole build
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      size_n <= '0;
      punct_limit <= '0;
      short_limit <= '0;
      low_limit <= '0;
      punct <= 1'b0;
      short_mode <= 1'b0;
      sub_shift <= '0;
      parity <= 1'b0;
      weight_bit <= 1'b0;
    end else if (state == ST_LOOKUP) begin
      size_n <= limit_t'(1) << key_rm.n_log2;
      punct_limit <= (limit_t'(1) << key_rm.n_log2) - limit_t'(key_e);
      short_limit <= limit_t'(key_e);
      if ({key_e, 2'b00} >= 16'(3) << key_rm.n_log2) begin
        low_limit <= limit_t'((13'(3) << key_rm.n_log2) >> 2) - limit_t'(key_e >> 1);
      end else begin
        low_limit <= limit_t'((13'(9) << key_rm.n_log2) >> 4) - limit_t'(key_e >> 2);
      end
      punct <= key_rm.mode == RM_PUNCTURE;
      short_mode <= key_rm.mode == RM_SHORTEN;
      sub_shift <= 3'(key_rm.n_log2 - NLog2Width'(NMinLog2));
      parity <= key_uci && uci_pc_count(key_k) != '0;
      weight_bit <= key_uci && uci_pc_weight(key_k, key_e);
    end
  end

  // FROZEN MAP, RANK SCAN AND MAP WRITE

  // Pass 0 scans REL_SEQ from the most reliable end, pass 1 walks positions in order
  logic issue_active;
  logic issue_pass;
  logic [ChunkWidth-1:0] issue_chunk;
  logic select_start;
  logic [2:0] select_valid;

  // Stage 0: positions
  logic s0_valid;
  logic s0_pass;
  logic [ChunkWidth-1:0] s0_chunk;
  pos_t s0_pos[ChunkLanes];

  // Stage 1: output index under the sub-block permutation
  logic s1_valid;
  logic s1_pass;
  logic [ChunkWidth-1:0] s1_chunk;
  logic [ChunkLanes-1:0] s1_in_range;
  logic [ChunkLanes-1:0] s1_below_low;
  pos_t s1_inverse[ChunkLanes];

  // Stage 2: usable lanes (pass 0) or information lanes (pass 1)
  logic s2_valid;
  logic s2_pass;
  logic [ChunkWidth-1:0] s2_chunk;
  logic [ChunkLanes-1:0] s2_bits;

  // Stage 3: popcount, pass 0 only
  logic s3_valid;
  logic [ChunkWidth-1:0] s3_chunk;
  logic [ChunkLanes-1:0] s3_mask;
  logic [5:0] s3_count;

  // Running count and the chunk in which it reaches K
  logic [CountWidth-1:0] kept_total;
  logic crossed;
  logic [ChunkWidth-1:0] cross_chunk;
  logic [ChunkLanes-1:0] cross_mask;
  logic [5:0] cross_need;
  logic scan_last;

  // Threshold selection inside the crossing chunk
  logic [3:0] lane_local[ChunkLanes];
  logic [3:0] group_total[GroupNum];
  logic [ChunkLanes-1:0] cross_onehot;
  pos_t threshold;
  logic frozen_done;

  // PC ranks from the scan, and those marked in the map pass
  logic [UciPcNum-1:0] pc_slot_found;
  rank_t pc_slot_rank[UciPcNum];
  logic pc_weight_found;
  rank_t pc_weight_rank;
  logic [UciPcNum-1:0] pc_valid;
  rank_t pc_rank[UciPcNum];

  assign scan_last = s3_valid && s3_chunk == ChunkWidth'(ChunkNum - 1);
  assign select_start = scan_last;

  // Issue
  always_ff @(posedge clk) begin
    if (!rst_n || cancel_active) begin
      issue_active <= 1'b0;
      issue_pass   <= 1'b0;
      issue_chunk  <= '0;
    end else if (build_start) begin
      issue_active <= 1'b1;
      issue_pass   <= 1'b0;
      issue_chunk  <= '0;
    end else if (select_valid[2]) begin
      issue_active <= 1'b1;
      issue_pass   <= 1'b1;
      issue_chunk  <= '0;
    end else if (issue_active) begin
      issue_chunk <= issue_chunk + 1'b1;
      if (issue_chunk == ChunkWidth'(ChunkNum - 1)) issue_active <= 1'b0;
    end
  end

  // Stage 0
  always_ff @(posedge clk) begin
    if (!rst_n || cancel_active) begin
      s0_valid <= 1'b0;
    end else begin
      s0_valid <= issue_active;
    end
  end

  always_ff @(posedge clk) begin
    s0_pass  <= issue_pass;
    s0_chunk <= issue_chunk;
    for (int unsigned lane = 0; lane < ChunkLanes; lane++) begin
      if (issue_pass) s0_pos[lane] <= {issue_chunk, ChunkLaneWidth'(lane)};
      else s0_pos[lane] <= REL_SEQ[~{issue_chunk, ChunkLaneWidth'(lane)}];
    end
  end

  // Stage 1
  always_ff @(posedge clk) begin
    if (!rst_n || cancel_active) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= s0_valid;
    end
  end

  pos_t offset_mask;
  logic [SubblockWidth-1:0] s0_block[ChunkLanes];
  pos_t s0_inverse[ChunkLanes];

  assign offset_mask = (pos_t'(1) << sub_shift) - 1'b1;

  always_comb begin
    for (int unsigned lane = 0; lane < ChunkLanes; lane++) begin
      s0_block[lane] = SubblockWidth'(s0_pos[lane] >> sub_shift);
      s0_inverse[lane] = (pos_t'(subblock_inv[s0_block[lane]]) << sub_shift) |
          (s0_pos[lane] & offset_mask);
    end
  end

  always_ff @(posedge clk) begin
    s1_pass  <= s0_pass;
    s1_chunk <= s0_chunk;
    for (int unsigned lane = 0; lane < ChunkLanes; lane++) begin
      s1_in_range[lane]  <= limit_t'(s0_pos[lane]) < size_n;
      s1_below_low[lane] <= limit_t'(s0_pos[lane]) < low_limit;
      s1_inverse[lane]   <= s0_inverse[lane];
    end
  end

  // Stage 2
  always_ff @(posedge clk) begin
    if (!rst_n || cancel_active) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  logic [ChunkLanes-1:0] s1_pre_frozen;
  rank_t s1_rank[ChunkLanes];
  logic [ChunkLanes-1:0] s1_reliable;
  logic [ChunkLanes-1:0] s1_pc_hit[UciPcNum];
  logic [ChunkLanes-1:0] s1_pc;
  logic [ChunkLaneWidth-1:0] s1_pc_lane[UciPcNum];

  always_comb begin
    s1_pc = '0;
    for (int unsigned lane = 0; lane < ChunkLanes; lane++) begin
      s1_pre_frozen[lane] =
          (punct && (limit_t'(s1_inverse[lane]) < punct_limit || s1_below_low[lane])) ||
          (short_mode && limit_t'(s1_inverse[lane]) >= short_limit);
      s1_rank[lane] = REL_RANK[{s1_chunk, ChunkLaneWidth'(lane)}];
      s1_reliable[lane] = s1_rank[lane] >= threshold;
    end

    for (int unsigned i = 0; i < UciPcNum; i++) begin
      s1_pc_lane[i] = '0;
      for (int unsigned lane = 0; lane < ChunkLanes; lane++) begin
        s1_pc_hit[i][lane] = pc_valid[i] && s1_rank[lane] == pc_rank[i];
        if (s1_pc_hit[i][lane]) s1_pc_lane[i] = s1_pc_lane[i] | ChunkLaneWidth'(lane);
      end
      s1_pc = s1_pc | s1_pc_hit[i];
    end
  end

  logic [ChunkLanes-1:0] s2_pc;
  logic [UciPcNum-1:0] s2_pc_found;
  logic [ChunkLaneWidth-1:0] s2_pc_lane[UciPcNum];

  always_ff @(posedge clk) begin
    s2_pass  <= s1_pass;
    s2_chunk <= s1_chunk;
    s2_bits  <= s1_in_range & ~s1_pre_frozen & (s1_pass ? s1_reliable & ~s1_pc : '1);
    s2_pc    <= s1_pass ? s1_pc : '0;
    for (int unsigned i = 0; i < UciPcNum; i++) begin
      s2_pc_found[i] <= s1_pass && |s1_pc_hit[i];
      s2_pc_lane[i]  <= s1_pc_lane[i];
    end
  end

  // Stage 3
  always_ff @(posedge clk) begin
    if (!rst_n || cancel_active) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid && !s2_pass;
    end
  end

  always_ff @(posedge clk) begin
    s3_chunk <= s2_chunk;
    s3_mask  <= s2_bits;
    s3_count <= popcount32(s2_bits);
  end

  // Running count
  always_ff @(posedge clk) begin
    if (!rst_n || build_start) begin
      kept_total <= '0;
      crossed <= 1'b0;
      cross_chunk <= '0;
      cross_mask <= '0;
      cross_need <= '0;
    end else if (s3_valid) begin
      kept_total <= kept_total + CountWidth'(s3_count);
      if (!crossed && kept_total + CountWidth'(s3_count) >= CountWidth'(key_k)) begin
        crossed <= 1'b1;
        cross_chunk <= s3_chunk;
        cross_mask <= s3_mask;
        cross_need <= 6'(CountWidth'(key_k) - kept_total);
      end
    end
  end

  // Threshold selection, three cycles after the last chunk is counted
  always_ff @(posedge clk) begin
    if (!rst_n || cancel_active) begin
      select_valid <= '0;
    end else begin
      select_valid <= {select_valid[1:0], select_start};
    end
  end

  // Select 1: counts inside each group of eight lanes
  always_ff @(posedge clk) begin
    for (int unsigned g = 0; g < GroupNum; g++) begin
      group_total[g] <= popcount8(cross_mask[g*GroupLanes+:GroupLanes]);
      for (int unsigned j = 0; j < GroupLanes; j++) begin
        lane_local[g*GroupLanes+j] <=
            popcount8(cross_mask[g*GroupLanes+:GroupLanes] & ((8'(2) << j) - 1'b1));
      end
    end
  end

  // Select 2: the lane whose inclusive count equals the remaining need
  logic [5:0] group_base[GroupNum];

  always_comb begin
    group_base[0] = '0;
    for (int unsigned g = 1; g < GroupNum; g++) begin
      group_base[g] = group_base[g-1] + 6'(group_total[g-1]);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < ChunkLanes; lane++) begin
      cross_onehot[lane] <= cross_mask[lane] &&
          group_base[lane/GroupLanes] + 6'(lane_local[lane]) == cross_need;
    end
  end

  // Select 3: threshold rank, 511 - (32 x chunk + lane). When the scan never reaches K,
  // every usable position is kept.
  logic [ChunkLaneWidth-1:0] cross_lane;

  always_comb begin
    cross_lane = '0;
    for (int unsigned lane = 0; lane < ChunkLanes; lane++) begin
      if (cross_onehot[lane]) cross_lane = cross_lane | ChunkLaneWidth'(lane);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || build_start) begin
      threshold <= '0;
    end else if (select_valid[2]) begin
      if (parity) threshold <= pc_slot_found[UciPcNum-1] ? pc_slot_rank[UciPcNum-1] : '0;
      else threshold <= crossed ? ~{cross_chunk, cross_lane} : '0;
    end
  end

  // PARITY-CHECK POSITIONS
  // The usable positions K + 1 to K + 3 of the scan are kept, so the threshold of a build with
  // PC bits is the rank of position K + 3. The last two are PC, and so is either position K + 1
  // or, with the weight bit, the lightest row among the K most reliable.
  atl_cons_pc #(
      .ChunkLanes(ChunkLanes)
  ) u_pc (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (build_start),
      .cancel      (cancel_active),
      .k           (key_k),
      .scan_valid  (s2_valid && !s2_pass),
      .scan_chunk  (s2_chunk),
      .scan_usable (s2_bits),
      .slot_found  (pc_slot_found),
      .slot_rank   (pc_slot_rank),
      .weight_found(pc_weight_found),
      .weight_rank (pc_weight_rank)
  );

  // The weight search finishes in the cycle these are taken, with no spare cycle. A shorter
  // threshold selection would take a stale rank.
  always_ff @(posedge clk) begin
    if (!rst_n || build_start) begin
      pc_valid <= '0;
      for (int unsigned i = 0; i < UciPcNum; i++) pc_rank[i] <= '0;
    end else if (select_valid[2] && parity) begin
      pc_valid[0] <= pc_slot_found[1];
      pc_valid[1] <= pc_slot_found[2];
      pc_valid[2] <= weight_bit ? pc_weight_found : pc_slot_found[0];
      pc_rank[0]  <= pc_slot_rank[1];
      pc_rank[1]  <= pc_slot_rank[2];
      pc_rank[2]  <= weight_bit ? pc_weight_rank : pc_slot_rank[0];
    end
  end

  // Map writes
  logic frozen_we;
  logic [ChunkWidth-1:0] frozen_waddr;
  logic [ChunkLanes-1:0] frozen_wdata;

  assign frozen_we = s2_valid && s2_pass;
  assign frozen_waddr = s2_chunk;
  assign frozen_wdata = ~s2_bits;

  // Node classes of both groups of the chunk, written with the map
  localparam int unsigned GroupsPerChunk = ChunkLanes / NodeMax;

  node_word_t [GroupsPerChunk-1:0] node_class;
  node_word_t [GroupsPerChunk-1:0] node_wdata;

  for (genvar g = 0; g < GroupsPerChunk; g++) begin : g_node
    atl_cons_node u_node (
        .frozen(frozen_wdata[g*NodeMax+:NodeMax]),
        .node  (node_class[g])
    );

    assign node_wdata[g] = split_pc(node_class[g], s2_pc[g*NodeMax+:NodeMax]);
  end

  // PC positions of the entry, listed for the read port
  pos_t pc_position[UciPcNum];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < UciPcNum; i++) pc_position[i] <= '0;
    end else if (frozen_we) begin
      for (int unsigned i = 0; i < UciPcNum; i++) begin
        if (s2_pc_found[i]) pc_position[i] <= {s2_chunk, s2_pc_lane[i]};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || build_start || cancel_active) begin
      frozen_done <= 1'b0;
    end else if (frozen_we && frozen_waddr == ChunkWidth'(ChunkNum - 1)) begin
      frozen_done <= 1'b1;
    end
  end

  // INTERLEAVER SEQUENCE
  logic pi_we;
  logic [PiGroupWidth-1:0] pi_waddr;
  k_t [PiLanes-1:0] pi_wdata;
  logic pi_done;

  atl_cons_pi #(
      .PiLanes(PiLanes)
  ) u_pi (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (build_start),
      .cancel  (cancel_active),
      .uci     (key_uci),
      .k       (key_k),
      .pi_we   (pi_we),
      .pi_waddr(pi_waddr),
      .pi_wdata(pi_wdata),
      .pi_done (pi_done)
  );

  assign build_finish = state == ST_BUILD && !job.cancel && frozen_done && pi_done;

  // ENTRY STORE AND READ PORT
  atl_cons_store #(
      .ChunkLanes(ChunkLanes),
      .PiLanes   (PiLanes)
  ) u_store (
      .clk         (clk),
      .rst_n       (rst_n),
      .build_entry (build_entry),
      .frozen_we   (frozen_we),
      .frozen_waddr(frozen_waddr),
      .frozen_wdata(frozen_wdata),
      .node_wdata  (node_wdata),
      .pi_we       (pi_we),
      .pi_waddr    (pi_waddr),
      .pi_wdata    (pi_wdata),
      .pc_we       (build_finish),
      .pc_valid    (parity),
      .pc_position (pc_position),
      .rd          (rd)
  );

endmodule
