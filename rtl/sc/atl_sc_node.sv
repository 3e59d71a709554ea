// Fast-node and leaf datapath of every slot: node inputs, reliability order, steps and node state.
module atl_sc_node
  import atl_pkg::*;
#(
    parameter int unsigned L_MAX = 8,
    localparam int unsigned SlotWidth = $clog2(L_MAX),
    localparam int unsigned PhaseWidth = $clog2(PcRegWidth)
) (
    input logic clk,
    input logic rst_n,
    input logic start,  // new decode, drops every node
    input logic [LMaxLog2:0] list_size,  // L, at most L_MAX
    input logic [L_MAX-1:0] live,

    // Node input, the f or g outputs of the operation that computed it
    input logic in_valid,
    output logic in_ready,
    input node_e in_class,  // rate-0 or rate-1 for a leaf
    input logic [NLog2Width-1:0] in_stage,  // 0 for a leaf
    input logic in_pc,  // PC leaf, given as a rate-1 leaf
    input logic [PhaseWidth-1:0] in_phase,  // (n + 1) mod 5 of the leaf n
    input llr_t [L_MAX-1:0][PeNum-1:0] in_alpha,

    // Parity registers, settled once pc_ready is high
    input logic pc_ready,
    input pc_reg_t [L_MAX-1:0] pc_reg,

    // Steps to the path manager
    output logic step_valid,
    input logic step_fire,
    output logic step_frozen,
    output cost_t [L_MAX-1:0] step_cost,
    output logic [L_MAX-1:0] step_hard,

    // Survivor maps
    input logic surv_valid,
    input logic surv_info,
    input logic [L_MAX-1:0] surv_live,
    input logic [L_MAX-1:0][SlotWidth-1:0] surv_parent,
    input logic [L_MAX-1:0] surv_bits,

    // End of an information node: partial sums with done, information bits one cycle later.
    // A PC leaf ends with done and done_pc and has no information bit.
    output logic done,
    output logic done_pc,
    output logic [L_MAX-1:0][NodeMax-1:0] beta,
    output logic [NodeCountWidth-1:0] info_count,
    output logic [L_MAX-1:0][NodeMax-1:0] info_bits,
    output logic [L_MAX-1:0][NodeMax-1:0] leaf_bits,  // info_bits in leaf order

    output logic active_info,  // an information node is between its first step and its end
    output logic idle
);

  localparam int unsigned GroupSumWidth = LlrWidth + 2;  // four magnitudes
  localparam int unsigned RankWidth = NodeMaxLog2;
  localparam int unsigned StepWidth = LMaxLog2;

  typedef logic [LlrWidth-1:0] mag_t;  // up to 128
  typedef logic [GroupSumWidth-1:0] group_sum_t;
  typedef logic [RankWidth-1:0] rank_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [StepWidth-1:0] step_t;
  typedef logic [NLog2Width-1:0] stage_t;
  typedef logic [NodeMax-1:0] word_t;  // one bit per node position
  typedef logic [PhaseWidth-1:0] phase_t;

  function automatic word_t size_mask(stage_t stage);
    return word_t'((32'd1 << (32'd1 << stage)) - 32'd1);
  endfunction

  function automatic mag_t magnitude(llr_t value);
    return value[LlrWidth-1] ? mag_t'(-value) : mag_t'(value);
  endfunction

  // u = beta x G of the node, the butterflies of the stages below its own
  function automatic word_t node_transform(word_t value, stage_t stage);
    word_t result;
    result = value;
    for (int unsigned k = 0; k < NodeMaxLog2; k++) begin
      if (stage_t'(k) < stage) begin
        for (int unsigned i = 0; i < NodeMax; i++) begin
          if (((i >> k) & 1) == 0) result[i] = result[i] ^ result[i+(1<<k)];
        end
      end
    end
    return result;
  endfunction

  // INPUT STAGE
  logic input_valid;
  node_e input_class;
  stage_t input_stage;
  logic input_pc;
  phase_t input_phase;
  llr_t [L_MAX-1:0][PeNum-1:0] input_alpha;

  // MAGNITUDE STAGE
  // While an information node runs, this stage keeps its magnitudes for the order lookups.
  // The walk waits for every information node, so nothing new arrives meanwhile.
  logic mag_valid;
  node_e mag_class;
  stage_t mag_stage;
  logic mag_pc;
  phase_t mag_phase;
  mag_t [L_MAX-1:0][NodeMax-1:0] mag_value;
  word_t [L_MAX-1:0] mag_hard;
  group_sum_t [L_MAX-1:0][3:0] mag_neg_sum;
  group_sum_t [L_MAX-1:0][3:0] mag_pos_sum;

  // ACTIVE NODE
  logic active;
  node_e active_class;
  stage_t active_stage;
  logic active_pc;
  phase_t active_phase;
  logic pc_wait;  // a PC leaf waits for settled parity registers before its step
  step_t step_index;
  step_t step_last;
  logic wait_map;
  logic done_q;

  logic transfer;
  logic mag_take;
  logic mag_free;

  assign mag_free = !active || active_class == NODE_RATE0;
  assign transfer = mag_valid && !active;
  assign mag_take = input_valid && (transfer || (!mag_valid && mag_free));
  assign in_ready = !input_valid || mag_take;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      input_valid <= 1'b0;
      mag_valid   <= 1'b0;
    end else begin
      if (in_valid && in_ready) input_valid <= 1'b1;
      else if (mag_take) input_valid <= 1'b0;

      if (mag_take) mag_valid <= 1'b1;
      else if (transfer) mag_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      input_class <= in_class;
      input_stage <= in_stage;
      input_pc <= in_pc;
      input_phase <= in_phase;
      input_alpha <= in_alpha;
    end
  end

  // MAGNITUDES, SIGNS AND PARTIAL SUMS
  word_t input_mask;

  assign input_mask = size_mask(input_stage);

  always_ff @(posedge clk) begin
    if (mag_take) begin
      mag_class <= input_class;
      mag_stage <= input_stage;
      mag_pc <= input_pc;
      mag_phase <= input_phase;
      for (int unsigned p = 0; p < L_MAX; p++) begin
        for (int unsigned g = 0; g < 4; g++) begin
          group_sum_t neg_sum;
          group_sum_t pos_sum;
          neg_sum = '0;
          pos_sum = '0;
          for (int unsigned i = 4 * g; i < 4 * g + 4; i++) begin
            if (input_mask[i] && input_alpha[p][i][LlrWidth-1]) begin
              neg_sum = neg_sum + group_sum_t'(magnitude(input_alpha[p][i]));
            end
            if (input_mask[i] && !input_alpha[p][i][LlrWidth-1]) begin
              pos_sum = pos_sum + group_sum_t'(magnitude(input_alpha[p][i]));
            end
          end
          mag_neg_sum[p][g] <= neg_sum;
          mag_pos_sum[p][g] <= pos_sum;
        end
        for (int unsigned i = 0; i < NodeMax; i++) begin
          mag_value[p][i] <= magnitude(input_alpha[p][i]);
          mag_hard[p][i]  <= input_mask[i] && input_alpha[p][i][LlrWidth-1];
        end
      end
    end
  end

  // RELIABILITY ORDER
  // Rank matrix: position j goes before position i when its magnitude is smaller, or equal at
  // a lower position. The rank of i counts the positions before it.
  word_t mag_mask;
  word_t [L_MAX-1:0][NodeMax-1:0] ahead;  // ahead[p][i][j]: j goes before i
  rank_t [L_MAX-1:0][NodeMax-1:0] rank;
  word_t [L_MAX-1:0] first_hot;  // m(0)
  mag_t [L_MAX-1:0] first_mag;
  logic [L_MAX-1:0] first_hard;
  cost_t [L_MAX-1:0] neg_total;  // z
  cost_t [L_MAX-1:0] pos_total;  // o
  logic [L_MAX-1:0] parity;  // q

  assign mag_mask = size_mask(mag_stage);

  always_comb begin
    for (int unsigned p = 0; p < L_MAX; p++) begin
      for (int unsigned i = 0; i < NodeMax; i++) ahead[p][i] = '0;
      for (int unsigned i = 0; i < NodeMax; i++) begin
        for (int unsigned j = i + 1; j < NodeMax; j++) begin
          logic lower_first;
          lower_first = mag_value[p][i] <= mag_value[p][j];
          ahead[p][j][i] = mag_mask[i] && lower_first;
          ahead[p][i][j] = mag_mask[j] && !lower_first;
        end
      end

      first_hot[p] = '0;
      for (int unsigned i = 0; i < NodeMax; i++) begin
        rank[p][i] = '0;
        for (int unsigned j = 0; j < NodeMax; j++) begin
          rank[p][i] = rank[p][i] + rank_t'(ahead[p][i][j]);
        end
        first_hot[p][i] = mag_mask[i] && !(|ahead[p][i]);
      end

      first_mag[p] = '0;
      for (int unsigned i = 0; i < NodeMax; i++) begin
        if (first_hot[p][i]) first_mag[p] = first_mag[p] | mag_value[p][i];
      end
      first_hard[p] = |(first_hot[p] & mag_hard[p]);

      neg_total[p]  = '0;
      pos_total[p]  = '0;
      for (int unsigned g = 0; g < 4; g++) begin
        neg_total[p] = neg_total[p] + cost_t'(mag_neg_sum[p][g]);
        pos_total[p] = pos_total[p] + cost_t'(mag_pos_sum[p][g]);
      end
      parity[p] = ^mag_hard[p];
    end
  end

  // STEP COUNT
  // Rate-1 takes min(L - 1, Nv) forks, SPC one parity step and min(L, Nv) - 1 forks.
  logic [NodeCountWidth-1:0] mag_size;
  logic [NodeCountWidth-1:0] mag_list;
  logic [NodeCountWidth-1:0] mag_forks;  // L - 1
  logic [NodeCountWidth-1:0] mag_steps;

  always_comb begin
    mag_size  = NodeCountWidth'(1) << mag_stage;
    mag_list  = NodeCountWidth'(list_size);
    mag_forks = mag_list - NodeCountWidth'(1);
    unique case (mag_class)
      NODE_RATE1: mag_steps = mag_forks < mag_size ? mag_forks : mag_size;
      NODE_REP: mag_steps = NodeCountWidth'(2);
      NODE_SPC: mag_steps = mag_list < mag_size ? mag_list : mag_size;
      default: mag_steps = NodeCountWidth'(1);
    endcase
  end

  // PER-ORIGIN ORDER AND NODE STATE
  // A clone shares its parent's node input, so every slot keeps the slot whose input it
  // descends from (its origin) and looks up order and magnitudes there.
  rank_t [L_MAX-1:0][NodeMax-1:0] origin_rank;
  logic [L_MAX-1:0] origin_parity;
  cost_t [L_MAX-1:0] rep_cost;
  logic [L_MAX-1:0] rep_hard;

  word_t [L_MAX-1:0] beta_q;
  slot_t [L_MAX-1:0] origin;
  logic [L_MAX-1:0] flip;  // SPC: beta(m(0)) differs from h(m(0))

  logic step_valid_q;
  logic step_frozen_q;
  cost_t [L_MAX-1:0] step_cost_q;
  logic [L_MAX-1:0] step_hard_q;

  // ORDER LOOKUPS FOR THE STEP UNDER WAY AND THE NEXT
  // Registered from the rank each cycle. A map comes at least one cycle after its step, and
  // the step index moves only on a map, so the lookups have settled when the map arrives.
  word_t [L_MAX-1:0] active_hot;  // m(t) of the step under way
  word_t [L_MAX-1:0] zero_hot;  // m(0)
  logic [L_MAX-1:0] active_hard;
  mag_t [L_MAX-1:0] zero_mag;
  mag_t [L_MAX-1:0] next_mag;  // |alpha(m(t + 1))|
  logic [L_MAX-1:0] next_hard;
  word_t active_mask;

  assign active_mask = size_mask(active_stage);

  always_ff @(posedge clk) begin
    for (int unsigned o = 0; o < L_MAX; o++) begin
      word_t current;
      word_t following;
      word_t first;
      mag_t  following_mag;
      mag_t  first_value;
      following_mag = '0;
      first_value   = '0;
      for (int unsigned i = 0; i < NodeMax; i++) begin
        current[i]   = active_mask[i] && origin_rank[o][i] == rank_t'(step_index);
        following[i] = active_mask[i] && origin_rank[o][i] == rank_t'(step_index) + rank_t'(1);
        first[i]     = active_mask[i] && origin_rank[o][i] == '0;
        if (following[i]) following_mag = following_mag | mag_value[o][i];
        if (first[i]) first_value = first_value | mag_value[o][i];
      end
      active_hot[o] <= current;
      zero_hot[o] <= first;
      active_hard[o] <= |(current & mag_hard[o]);
      zero_mag[o] <= first_value;
      next_mag[o] <= following_mag;
      next_hard[o] <= |(following & mag_hard[o]);
    end
  end

  // MAP APPLICATION AND NEXT STEP
  logic map_take;
  logic more_steps;
  word_t [L_MAX-1:0] map_beta;
  slot_t [L_MAX-1:0] map_origin;
  logic [L_MAX-1:0] map_flip;
  cost_t [L_MAX-1:0] map_cost;
  logic [L_MAX-1:0] map_hard;

  assign map_take   = wait_map && surv_valid;
  assign more_steps = step_index != step_last;

  always_comb begin
    for (int unsigned s = 0; s < L_MAX; s++) begin
      slot_t p;
      slot_t o;
      logic  child;
      cost_t plus;
      cost_t minus;

      p = surv_info ? surv_parent[s] : slot_t'(s);
      o = origin[p];
      child = surv_bits[s] ^ active_hard[o];
      map_origin[s] = o;
      map_beta[s] = beta_q[p];
      map_flip[s] = flip[p];

      if (surv_info) begin
        unique case (active_class)
          NODE_REP: map_beta[s] = {NodeMax{surv_bits[s]}} & active_mask;
          NODE_SPC: begin
            map_beta[s] = (beta_q[p] & ~active_hot[o]) | (active_hot[o] & {NodeMax{surv_bits[s]}});
            if (child) map_beta[s] = map_beta[s] ^ zero_hot[o];
            map_flip[s] = flip[p] ^ child;
          end
          default: begin
            map_beta[s] = (beta_q[p] & ~active_hot[o]) | (active_hot[o] & {NodeMax{surv_bits[s]}});
          end
        endcase
      end else if (active_class == NODE_SPC && origin_parity[o]) begin
        map_beta[s] = beta_q[p] ^ zero_hot[o];
        map_flip[s] = 1'b1;
      end

      // Every step after the first is a fork
      plus  = cost_t'(next_mag[o]) + cost_t'(zero_mag[o]);
      minus = cost_t'(next_mag[o]) - cost_t'(zero_mag[o]);
      unique case (active_class)
        NODE_REP: begin
          map_cost[s] = rep_cost[o];
          map_hard[s] = rep_hard[o];
        end
        NODE_SPC: begin
          map_cost[s] = map_flip[s] ? minus : plus;
          map_hard[s] = next_hard[o];
        end
        default: begin
          map_cost[s] = cost_t'(next_mag[o]);
          map_hard[s] = next_hard[o];
        end
      endcase
      if (!surv_live[s]) begin
        map_cost[s] = '0;
        map_hard[s] = 1'b0;
      end
    end
  end

  // PC LEAF
  // The step and the partial sum take the parity bit of each slot, both from the value at
  // the load. No map or commit can change the registers between the load and the step.
  logic pc_load;
  logic [L_MAX-1:0] pc_value;

  assign pc_load = pc_wait && pc_ready;

  always_comb begin
    for (int unsigned p = 0; p < L_MAX; p++) pc_value[p] = pc_reg[p][active_phase];
  end

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      active <= 1'b0;
      wait_map <= 1'b0;
      done_q <= 1'b0;
      step_valid_q <= 1'b0;
      active_class <= NODE_SPLIT;
      active_stage <= '0;
      active_pc <= 1'b0;
      active_phase <= '0;
      pc_wait <= 1'b0;
      step_index <= '0;
      step_last <= '0;
    end else begin
      done_q <= 1'b0;

      if (transfer) begin
        active <= 1'b1;
        step_valid_q <= !mag_pc;
        active_class <= mag_class;
        active_stage <= mag_stage;
        active_pc <= mag_pc;
        active_phase <= mag_phase;
        pc_wait <= mag_pc;
        step_index <= '0;
        step_last <= step_t'(mag_steps - NodeCountWidth'(1));
      end

      if (pc_load) begin
        pc_wait <= 1'b0;
        step_valid_q <= 1'b1;
      end

      if (step_fire) begin
        step_valid_q <= 1'b0;
        if (active_class == NODE_RATE0) active <= 1'b0;
        else wait_map <= 1'b1;
      end

      if (map_take) begin
        wait_map <= 1'b0;
        if (more_steps) begin
          step_valid_q <= 1'b1;
          step_index   <= step_index + step_t'(1);
        end else begin
          active <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  // Node state, order and step costs
  always_ff @(posedge clk) begin
    if (transfer) begin
      for (int unsigned p = 0; p < L_MAX; p++) begin
        origin_rank[p] <= rank[p];
        origin_parity[p] <= parity[p];
        rep_cost[p] <= neg_total[p] > pos_total[p] ?
            neg_total[p] - pos_total[p] : pos_total[p] - neg_total[p];
        rep_hard[p] <= pos_total[p] < neg_total[p];
        origin[p] <= slot_t'(p);
        flip[p] <= 1'b0;
        beta_q[p] <= mag_class == NODE_RATE1 || mag_class == NODE_SPC ? mag_hard[p] : '0;

        step_hard_q[p] <= 1'b0;
        unique case (mag_class)
          NODE_RATE1: begin
            step_cost_q[p] <= cost_t'(first_mag[p]);
            step_hard_q[p] <= first_hard[p];
          end
          NODE_REP: begin
            step_cost_q[p] <= neg_total[p] < pos_total[p] ? neg_total[p] : pos_total[p];
          end
          NODE_SPC: step_cost_q[p] <= parity[p] ? cost_t'(first_mag[p]) : '0;
          default:  step_cost_q[p] <= neg_total[p];
        endcase
        if (!live[p]) begin
          step_cost_q[p] <= '0;
          step_hard_q[p] <= 1'b0;
        end
      end
      step_frozen_q <= mag_class != NODE_RATE1 || mag_pc;
    end else if (pc_load) begin
      for (int unsigned p = 0; p < L_MAX; p++) begin
        beta_q[p] <= word_t'(pc_value[p]);
        step_cost_q[p] <= live[p] && pc_value[p] != mag_hard[p][0] ? cost_t'(mag_value[p][0]) : '0;
        step_hard_q[p] <= 1'b0;
      end
    end else if (map_take) begin
      beta_q <= map_beta;
      origin <= map_origin;
      flip <= map_flip;
      step_cost_q <= map_cost;
      step_hard_q <= map_hard;
      step_frozen_q <= 1'b0;
    end
  end

  assign step_valid  = step_valid_q;
  assign step_frozen = step_frozen_q;
  assign step_cost   = step_cost_q;
  assign step_hard   = step_hard_q;

  // INFORMATION BITS
  // Compacted to the information leaves: all of rate-1, all but the first of SPC and the last
  // of a repetition node.
  logic [NodeCountWidth-1:0] info_count_q;
  word_t [L_MAX-1:0] info_bits_q;
  word_t [L_MAX-1:0] leaf_bits_q;
  logic [NodeCountWidth-1:0] active_size;
  word_t info_mask;

  assign active_size = NodeCountWidth'(1) << active_stage;

  always_comb begin
    unique case (active_class)
      NODE_SPC: info_mask = active_mask & ~word_t'(1);
      NODE_REP: info_mask = word_t'(1) << (active_size - NodeCountWidth'(1));
      default:  info_mask = active_pc ? '0 : active_mask;
    endcase
  end

  always_ff @(posedge clk) begin
    if (done_q) begin
      for (int unsigned s = 0; s < L_MAX; s++) begin
        word_t u;
        u = node_transform(beta_q[s], active_stage);
        unique case (active_class)
          NODE_SPC: info_bits_q[s] <= u >> 1;
          NODE_REP: info_bits_q[s] <= u >> (active_size - NodeCountWidth'(1));
          default:  info_bits_q[s] <= u;
        endcase
        leaf_bits_q[s] <= u & info_mask;
      end
      unique case (active_class)
        NODE_SPC: info_count_q <= active_size - NodeCountWidth'(1);
        NODE_REP: info_count_q <= NodeCountWidth'(1);
        default:  info_count_q <= active_size;
      endcase
    end
  end

  assign done = done_q;
  assign done_pc = done_q && active_pc;
  assign beta = beta_q;
  assign info_count = info_count_q;
  assign info_bits = info_bits_q;
  assign leaf_bits = leaf_bits_q;

  assign active_info = active && active_class != NODE_RATE0;
  assign idle = !input_valid && !mag_valid && !active && !done_q;

endmodule
