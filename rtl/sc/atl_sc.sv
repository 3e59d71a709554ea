// SC list controller: lockstep tree walk, fast nodes, per-path datapaths and the LLR crossbar.
module atl_sc
  import atl_pkg::*;
#(
    parameter int unsigned L_MAX = 8,
    parameter int unsigned N_MAX = 512
) (
    input logic clk,
    input logic rst_n,
    atl_dec_if.core dec,
    atl_chan_rd_if.core chan,
    atl_cons_rd_if.frozen_rd cons_frozen,
    atl_pwr_if.core pwr,
    atl_leaf_if.sc leaf,
    atl_surv_if.user surv,
    atl_crc_ctl_if.sc crc,
    atl_psum_if.sc ps
);

  localparam int unsigned Stages = $clog2(N_MAX);  // LLR arrays 0 to n_max - 1
  localparam int unsigned StageSelWidth = $clog2(Stages);
  localparam int unsigned ChunkWidth = NMaxLog2 - PeNumLog2;
  localparam int unsigned DirectStage = PeNumLog2 + 1;  // largest single-cycle stage
  localparam int unsigned SlotWidth = $clog2(L_MAX);  // slot index within the build
  localparam int unsigned PhaseWidth = $clog2(PcRegWidth);
  localparam int unsigned SelectPes = 4;  // PEs per copy of the input select
  localparam int unsigned SelectCopies = PeNum / SelectPes;

  typedef logic [NLog2Width-1:0] stage_t;
  typedef logic [ChunkWidth-1:0] chunk_t;
  typedef logic [NMaxLog2-1:0] leaf_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef slot_t [Stages-1:0] row_t;
  typedef logic [LMaxLog2:0] count_t;
  typedef logic [PhaseWidth-1:0] phase_t;

  // One flag per node of a group, in the order of node_word_t
  typedef struct packed {
    logic stage4;
    logic [1:0] stage3;
    logic [3:0] stage2;
    logic [7:0] stage1;
  } node_flags_t;

  // Operation types of the walk
  typedef enum logic [1:0] {
    OP_F,
    OP_G
  } op_e;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_ENABLE,
    ST_RUN,
    ST_STOP,
    ST_FINAL,
    ST_RESULT
  } state_e;

  // Trailing ones of a leaf index, the stage whose left node the leaf completes
  function automatic stage_t trailing_ones(leaf_t index);
    stage_t count;
    logic   run;
    count = '0;
    run   = 1'b1;
    for (int unsigned b = 0; b < NMaxLog2; b++) begin
      run = run & index[b];
      if (run) count = stage_t'(b + 1);
    end
    return count;
  endfunction

  // Class of the node of a stage that starts at a leaf; a single leaf is rate-0 when frozen
  function automatic node_e node_class(node_word_t nodes, logic [PeNum-1:0] frozen, stage_t stage,
                                       logic [PeNumLog2-1:0] index);
    unique case (stage)
      stage_t'(0): return frozen[index] ? NODE_RATE0 : NODE_RATE1;
      stage_t'(1): return nodes.stage1[index[3:1]];
      stage_t'(2): return nodes.stage2[index[3:2]];
      stage_t'(3): return nodes.stage3[index[3]];
      stage_t'(4): return nodes.stage4;
      default: return NODE_SPLIT;
    endcase
  endfunction

  // Fast nodes, or rate-0 nodes, of a node word
  function automatic node_flags_t node_flags(node_word_t nodes, logic rate0);
    node_flags_t flags;
    flags.stage4 = rate0 ? nodes.stage4 == NODE_RATE0 : nodes.stage4 != NODE_SPLIT;
    for (int unsigned j = 0; j < 2; j++) begin
      flags.stage3[j] = rate0 ? nodes.stage3[j] == NODE_RATE0 : nodes.stage3[j] != NODE_SPLIT;
    end
    for (int unsigned j = 0; j < 4; j++) begin
      flags.stage2[j] = rate0 ? nodes.stage2[j] == NODE_RATE0 : nodes.stage2[j] != NODE_SPLIT;
    end
    for (int unsigned j = 0; j < 8; j++) begin
      flags.stage1[j] = rate0 ? nodes.stage1[j] == NODE_RATE0 : nodes.stage1[j] != NODE_SPLIT;
    end
    return flags;
  endfunction

  // Flags of the nodes over a leaf, bit s for the node of stage s
  function automatic logic [NodeMaxLog2:0] leaf_flags(node_flags_t flags, logic [PeNum-1:0] leaves,
                                                      logic [PeNumLog2-1:0] index);
    return {flags.stage4, flags.stage3[index[3]], flags.stage2[index[3:2]],
            flags.stage1[index[3:1]], leaves[index]};
  endfunction

  // (n + 1) mod 5 of a leaf n, folded on 16 = 1 mod 5 with no divider
  function automatic phase_t leaf_phase(leaf_t index);
    logic [NMaxLog2:0] next;
    logic [5:0] first_fold;
    logic [4:0] second_fold;
    next = {1'b0, index} + (NMaxLog2 + 1)'(1);
    first_fold = 6'(next[3:0]) + 6'(next[7:4]) + 6'(next[NMaxLog2:8]);
    second_fold = 5'(first_fold[3:0]) + 5'(first_fold[5:4]);
    if (second_fold >= 5'd15) return phase_t'(second_fold - 5'd15);
    if (second_fold >= 5'd10) return phase_t'(second_fold - 5'd10);
    if (second_fold >= 5'd5) return phase_t'(second_fold - 5'd5);
    return phase_t'(second_fold);
  endfunction

  // DECODE PARAMETERS
  state_e state;
  stage_t n_log2;
  lsize_e lsize;
  count_t list_size;
  logic et_enable;
  logic uci;  // PC leaves are taken from the construction read
  logic abort_q;  // registered at the port, taken at the next boundary
  logic abort_seen;
  logic [L_MAX-1:0] live;
  logic start_pulse;

  // WALK STATE
  leaf_t walk_leaf;
  phase_t walk_phase;  // (walk_leaf + 1) mod 5
  phase_t crc_phase;  // the same for the node whose bits the CRC unit is owed
  stage_t op_stage;
  op_e op_type;
  logic walk_done;
  stage_t node_stage;  // node the walk stands on
  logic node_wait;  // an information node runs, its partial sums are not yet committed
  logic zero_pending;  // a rate-0 node or frozen leaf waits for a cycle without a map

  // PIPELINED OPERATION
  logic rd_active;
  chunk_t rd_chunk;
  logic pipe_valid;
  stage_t pipe_stage;
  op_e pipe_type;
  chunk_t pipe_chunk;
  logic pipe_last;
  logic pipe_node;
  node_e pipe_class;
  logic pipe_pc;
  logic [PeNumLog2:0] read_near;  // one-hot single-cycle stage, bit s - 1 for stage s

  // GROUP OF SIXTEEN LEAVES
  logic [PeNum-1:0] frozen_word;
  logic [PeNum-1:0] pc_word;
  node_word_t node_word;
  logic frozen_valid;
  logic frozen_capture;
  logic early_capture;  // the read data can be used in its own cycle
  logic [PeNum-1:0] read_pc;
  logic group_valid;
  node_flags_t fast_word;  // fast nodes of the stored word
  node_flags_t zero_word;  // rate-0 nodes of the stored word

  // STEPS AND COMMITS
  logic in_flight;
  logic crc_pending;

  // POINTER ROWS
  row_t llr_ptr[L_MAX];
  row_t llr_ptr_next[L_MAX];
  slot_t [L_MAX-1:0] parent;

  // RESULT
  logic done;
  dec_result_t result;  // read only with done, so a start leaves it as it is

  // NODE DATAPATH
  llr_t [L_MAX-1:0][PeNum-1:0] pe_out;
  logic node_in_ready;
  logic step_valid;
  logic step_frozen;
  cost_t [L_MAX-1:0] step_cost;
  logic [L_MAX-1:0] step_hard;
  logic node_done;
  logic node_done_pc;
  logic [L_MAX-1:0][NodeMax-1:0] node_beta;
  logic [NodeCountWidth-1:0] info_count;
  logic [L_MAX-1:0][NodeMax-1:0] info_bits;
  logic [L_MAX-1:0][NodeMax-1:0] leaf_bits;
  logic pc_ready;
  logic node_active_info;
  logic node_idle;

  // CONTROL DECODE
  leaf_t last_leaf;
  count_t start_list;  // list size of a new decode, at most L_MAX
  stage_t child_stage;
  node_e stored_class;
  node_e read_class;
  node_e child_class;
  logic child_pc;
  logic child_node;
  logic direct_node;  // child_node and a rate-0 child, from the node flags
  logic direct_zero;
  logic stop_now;
  logic at_boundary;
  logic et_ok;
  logic crc_settled;  // every map and commit absorbed and every check done
  logic step_fire;
  logic op_direct;
  chunk_t op_chunks;
  logic op_free;
  logic pipe_ready;
  logic direct_ready;
  logic start_direct;
  logic start_pipe;
  logic rd_issue;
  chunk_t issue_chunk;
  logic issue_last;
  logic cmp_valid;
  stage_t cmp_stage;
  op_e cmp_type;
  chunk_t cmp_chunk;
  logic op_done;
  stage_t child_of_op;  // stage of the child that the operation under way computes
  logic capture;
  node_e capture_class;
  logic capture_pc;
  logic zero_commit;
  logic node_commit;
  logic commit;
  stage_t commit_size;
  leaf_t node_last;
  logic node_is_last;
  logic advance;
  leaf_t next_leaf;
  stage_t op_stage_next;

  assign last_leaf = leaf_t'((1 << n_log2) - 1);

  always_comb begin
    start_list = count_t'(lsize_value(dec.lsize));
    if (start_list > count_t'(L_MAX)) start_list = count_t'(L_MAX);
  end

  // A PC leaf is walked as an information leaf, so that it waits for the parity registers
  // and commits its partial sum after its step, and the node datapath gives its value. Its
  // frozen bit is cleared as the word is stored. A UCI decode waits for the stored word, so
  // the PC map stays off the path from the read data to the commit strobe.
  assign read_pc = cons_frozen.pc_data & {PeNum{uci}};
  assign group_valid = frozen_valid || early_capture;

  // The child that the next operation computes stops the walk when it is a leaf or a fast node.
  // In the cycle of a read the walk stands on the first leaf of the group with a child of stage
  // four or more, so the read data gives only the class of the whole group, and the class
  // select stays off the path from the read register to the read strobes.
  assign child_stage = op_stage - stage_t'(1);
  assign stored_class = node_class(node_word, frozen_word, child_stage, walk_leaf[PeNumLog2-1:0]);
  assign read_class = read_near[NodeMaxLog2] ? cons_frozen.node_data.stage4 : NODE_SPLIT;
  assign child_class = frozen_capture ? read_class : stored_class;
  assign child_pc = uci && child_stage == '0 && pc_word[walk_leaf[PeNumLog2-1:0]];
  assign child_node = child_stage <= stage_t'(NodeMaxLog2) &&
      (child_stage == '0 || child_class != NODE_SPLIT);

  // A direct operation never starts in the cycle of a read, so it takes its child from the
  // stored word alone, through node flags that are decoded as the word is stored. The flags are
  // selected by the registered stage select of the LLR arrays, whose bit s stands for a child
  // of stage s. This keeps the read data, the class select and the stage decode off the commit
  // strobe.
  assign direct_node = |(leaf_flags(fast_word, '1, walk_leaf[PeNumLog2-1:0]) & read_near);
  assign direct_zero = |(leaf_flags(zero_word, frozen_word, walk_leaf[PeNumLog2-1:0]) & read_near);

  assign stop_now = abort_seen || abort_q || (et_enable && crc.fail_all);
  assign at_boundary = !rd_active && !pipe_valid;
  // A step issues only with no step in flight and no commit pending, when no map or commit
  // can reach the CRC unit, so its check state alone decides.
  assign et_ok = !et_enable || (crc.check_idle && !crc.fail_all);
  // No commit leaves while crc_pending is low, so the CRC unit has then settled when no map
  // arrives and its checks are done. Formed here to keep the commit strobe from looping
  // through the CRC unit and back.
  assign crc_settled = !surv.valid && crc.check_idle && !crc_pending;
  assign step_fire = state == ST_RUN && step_valid && !in_flight && !crc_pending && !stop_now &&
      et_ok;

  // A g operation registers its LLR and partial-sum reads and computes in the next cycle, to
  // keep the partial-sum crossbar and the g adders in separate cycles
  assign op_direct = op_stage <= stage_t'(DirectStage) && op_stage != n_log2 && op_type == OP_F;
  assign op_chunks = op_stage > stage_t'(DirectStage) ?
      chunk_t'((1 << (op_stage - stage_t'(DirectStage))) - 1) : '0;  // chunks minus one
  assign op_free = state == ST_RUN && !walk_done && !node_wait && !zero_pending && at_boundary &&
      !stop_now;
  assign pipe_ready = (child_stage > stage_t'(NodeMaxLog2) || group_valid) &&
      (!child_node || node_in_ready);
  assign direct_ready = (child_stage > stage_t'(NodeMaxLog2) || frozen_valid) &&
      (!direct_node || node_in_ready);
  assign start_direct = op_free && op_direct && direct_ready;
  assign start_pipe = op_free && !op_direct && pipe_ready;

  assign rd_issue = start_pipe || rd_active;
  assign issue_chunk = rd_active ? rd_chunk : '0;
  assign issue_last = issue_chunk == op_chunks;

  assign cmp_valid = start_direct || pipe_valid;
  assign cmp_stage = pipe_valid ? pipe_stage : op_stage;
  assign cmp_type = pipe_valid ? pipe_type : op_type;
  assign cmp_chunk = pipe_valid ? pipe_chunk : '0;
  assign op_done = start_direct || (pipe_valid && pipe_last);

  // Node hand-off. A rate-0 node or frozen leaf commits zero partial sums at once, outside map
  // cycles; an information node commits after its last map.
  assign child_of_op = (pipe_valid ? pipe_stage : op_stage) - stage_t'(1);
  assign capture = op_done && (pipe_valid ? pipe_node : direct_node);
  assign capture_class = pipe_valid ? pipe_class : stored_class;
  assign capture_pc = pipe_valid ? pipe_pc : child_pc;
  assign zero_commit = ((op_done && (pipe_valid ? pipe_node && pipe_class == NODE_RATE0 :
      direct_zero)) || zero_pending) && !surv.valid;
  assign node_commit = node_done;
  assign commit = zero_commit || node_commit;
  // Taken from registers only, because the commit stage sets up the partial-sum write masks
  assign commit_size = node_wait || zero_pending ? node_stage : child_of_op;
  assign node_last = walk_leaf | leaf_t'((1 << commit_size) - 1);
  assign node_is_last = node_last == last_leaf;
  assign advance = commit && !node_is_last;
  assign next_leaf = node_last + leaf_t'(1);

  // Walk, one level down per operation until a node or leaf
  always_comb begin
    op_stage_next = op_stage;
    if (op_done && cmp_stage != stage_t'(1)) op_stage_next = cmp_stage - stage_t'(1);
    if (advance) op_stage_next = trailing_ones(node_last) + stage_t'(1);
    if (state == ST_IDLE && dec.start) op_stage_next = dec.n_log2;
  end

  // CONTROLLER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      n_log2 <= '0;
      lsize <= LSIZE_8_RSVD;
      list_size <= '0;
      et_enable <= 1'b0;
      uci <= 1'b0;
      abort_q <= 1'b0;
      abort_seen <= 1'b0;
      live <= '0;
      start_pulse <= 1'b0;
      walk_leaf <= '0;
      walk_phase <= '0;
      crc_phase <= '0;
      op_stage <= '0;
      op_type <= OP_F;
      walk_done <= 1'b0;
      node_stage <= '0;
      node_wait <= 1'b0;
      zero_pending <= 1'b0;
      rd_active <= 1'b0;
      rd_chunk <= '0;
      pipe_valid <= 1'b0;
      pipe_stage <= '0;
      pipe_type <= OP_F;
      pipe_chunk <= '0;
      pipe_last <= 1'b0;
      pipe_node <= 1'b0;
      pipe_class <= NODE_SPLIT;
      pipe_pc <= 1'b0;
      frozen_word <= '0;
      pc_word <= '0;
      node_word <= '0;
      frozen_valid <= 1'b0;
      frozen_capture <= 1'b0;
      early_capture <= 1'b0;
      fast_word <= '0;
      zero_word <= '0;
      in_flight <= 1'b0;
      crc_pending <= 1'b0;
      done <= 1'b0;
      result <= '0;
    end else begin
      start_pulse <= 1'b0;
      done <= 1'b0;
      abort_q <= dec.abort;

      // Frozen map and node classes, one cycle after the read
      frozen_capture <= cons_frozen.frozen_en;
      early_capture <= cons_frozen.frozen_en && !uci;
      if (frozen_capture) begin
        frozen_word  <= cons_frozen.frozen_data & ~read_pc;
        pc_word      <= read_pc;
        node_word    <= cons_frozen.node_data;
        fast_word    <= node_flags(cons_frozen.node_data, 1'b0);
        zero_word    <= node_flags(cons_frozen.node_data, 1'b1);
        frozen_valid <= 1'b1;
      end
      if (cons_frozen.frozen_en) frozen_valid <= 1'b0;

      if (state != ST_IDLE && abort_q) abort_seen <= 1'b1;

      // Pipelined reads and computes
      pipe_valid <= rd_issue;
      if (rd_issue) begin
        pipe_stage <= op_stage;
        pipe_type  <= op_type;
        pipe_chunk <= issue_chunk;
        pipe_last  <= issue_last;
        pipe_node  <= child_node;
        pipe_class <= child_class;
        pipe_pc    <= child_pc;
        rd_active  <= !issue_last;
        rd_chunk   <= issue_chunk + chunk_t'(1);
      end

      op_stage <= op_stage_next;
      if (op_done && cmp_stage != stage_t'(1)) op_type <= OP_F;

      if (capture) begin
        node_stage <= child_of_op;
        if (capture_class != NODE_RATE0) node_wait <= 1'b1;
        else if (surv.valid) zero_pending <= 1'b1;
      end

      if (commit) begin
        node_wait <= 1'b0;
        zero_pending <= 1'b0;
        if (node_is_last) walk_done <= 1'b1;
      end

      if (advance) begin
        walk_leaf  <= next_leaf;
        walk_phase <= leaf_phase(next_leaf);
        op_type    <= OP_G;
      end

      // Steps and information bits
      if (step_fire) in_flight <= 1'b1;
      else if (surv.valid) in_flight <= 1'b0;
      if (surv.valid) live <= surv.live[L_MAX-1:0];

      if (node_done && !node_done_pc) crc_pending <= 1'b1;
      else if (crc.commit) crc_pending <= 1'b0;
      if (node_done) crc_phase <= walk_phase;

      // Decode sequence
      case (state)
        ST_IDLE: begin
          if (dec.start) begin
            state <= ST_ENABLE;
            n_log2 <= dec.n_log2;
            lsize <= dec.lsize;
            list_size <= start_list;
            et_enable <= dec.et_enable;
            uci <= dec.uci;
            abort_seen <= 1'b0;
            live <= L_MAX'(1);
            start_pulse <= 1'b1;
            walk_leaf <= '0;
            walk_phase <= leaf_phase('0);
            op_type <= OP_F;
            walk_done <= 1'b0;
            node_wait <= 1'b0;
            zero_pending <= 1'b0;
            in_flight <= 1'b0;
            crc_pending <= 1'b0;
          end
        end

        // Hold the walk until slot 0, the first list member, has its clock
        ST_ENABLE: begin
          if (!start_pulse && pwr.path_en[0]) state <= ST_RUN;
        end

        ST_RUN: begin
          if (stop_now && at_boundary) state <= ST_STOP;
          else if (walk_done && node_idle && !in_flight && !crc_pending) state <= ST_FINAL;
        end

        ST_STOP: begin
          if (!in_flight && !surv.valid) state <= abort_seen ? ST_RESULT : ST_FINAL;
        end

        ST_FINAL: begin
          if (crc_settled) state <= ST_RESULT;
        end

        ST_RESULT: begin
          if (abort_seen || abort_q) begin
            state <= ST_IDLE;
            done <= 1'b1;
            result <= '0;
            result.aborted <= 1'b1;
          end else if (crc.final_valid) begin
            state <= ST_IDLE;
            done <= 1'b1;
            result.found <= crc.found;
            result.rnti_idx <= crc.rnti_idx;
            result.payload <= crc.payload;
            result.metric <= crc.metric;
            result.esc_valid <= crc.esc_valid;
            result.esc_metric <= crc.esc_metric;
            result.aborted <= 1'b0;
          end
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

  // FROZEN MAP READS
  // A new group of sixteen leaves is read when the walk enters it. Its first node is computed
  // one cycle later at the earliest, from the read data itself.
  assign cons_frozen.entry = dec.cons_entry;
  assign cons_frozen.frozen_en = start_pulse || (advance && next_leaf[PeNumLog2-1:0] == '0);
  assign cons_frozen.frozen_addr = start_pulse ? '0 : next_leaf[NMaxLog2-1:PeNumLog2];

  // CHANNEL READS
  assign chan.en = rd_issue && op_stage == n_log2;
  assign chan.half = dec.chan_half;
  assign chan.addr_a = ChunkWidth'(issue_chunk);
  assign chan.addr_b = ChunkWidth'((1 << (n_log2 - stage_t'(DirectStage))) + issue_chunk);

  // DATAPATHS
  logic [StageSelWidth-1:0] read_sel_next;
  logic [StageSelWidth-1:0] write_sel;
  logic [L_MAX-1:0] read_owner[L_MAX];  // one-hot owner of each path's array at op_stage
  llr_t [PeNum-1:0] near_a[L_MAX];
  llr_t [PeNum-1:0] near_b[L_MAX];
  llr_t [PeNum-1:0] far_a[L_MAX];
  llr_t [PeNum-1:0] far_b[L_MAX];
  llr_t [PeNum-1:0] alpha_near_a[L_MAX];
  llr_t [PeNum-1:0] alpha_near_b[L_MAX];
  llr_t [PeNum-1:0] alpha_far_a[L_MAX];
  llr_t [PeNum-1:0] alpha_far_b[L_MAX];
  llr_t [PeNum-1:0] pe_a[L_MAX];
  llr_t [PeNum-1:0] pe_b[L_MAX];
  logic [L_MAX-1:0][SelectCopies-1:0] take_near;  // copies of !pipe_valid
  logic [L_MAX-1:0][SelectCopies-1:0] take_chan;  // copies of the channel read flag
  logic [L_MAX-1:0] gclk;
  logic [L_MAX-1:0] path_write;

  assign read_sel_next = op_stage_next < stage_t'(Stages) ? StageSelWidth'(op_stage_next) : '0;
  assign write_sel = StageSelWidth'(cmp_stage - stage_t'(1));

  // Read selects
  // Decoded from the next walk stage and pointer rows, so the single-cycle f loop starts at
  // flops that drive the stage and crossbar multiplexers without a decoder in between.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_near <= '0;
      for (int unsigned p = 0; p < L_MAX; p++) read_owner[p] <= L_MAX'(1) << p;
    end else begin
      for (int unsigned s = 1; s <= DirectStage; s++) begin
        read_near[s-1] <= op_stage_next == stage_t'(s);
      end
      for (int unsigned p = 0; p < L_MAX; p++) begin
        read_owner[p] <= L_MAX'(1) << llr_ptr_next[p][read_sel_next];
      end
    end
  end

  // Crossbar
  // The single-cycle stages and the wide stages have a crossbar each, so the chunk select
  // stays out of the f loop. The unselected read of a path is zero.
  always_comb begin
    for (int unsigned p = 0; p < L_MAX; p++) begin
      alpha_near_a[p] = '0;
      alpha_near_b[p] = '0;
      alpha_far_a[p]  = '0;
      alpha_far_b[p]  = '0;
      for (int unsigned q = 0; q < L_MAX; q++) begin
        alpha_near_a[p] = alpha_near_a[p] | (near_a[q] & {PeNum * LlrWidth{read_owner[p][q]}});
        alpha_near_b[p] = alpha_near_b[p] | (near_b[q] & {PeNum * LlrWidth{read_owner[p][q]}});
        alpha_far_a[p]  = alpha_far_a[p] | (far_a[q] & {PeNum * LlrWidth{read_owner[p][q]}});
        alpha_far_b[p]  = alpha_far_b[p] | (far_b[q] & {PeNum * LlrWidth{read_owner[p][q]}});
      end
    end
  end

  for (genvar p = 0; p < L_MAX; p++) begin : g_path
    atl_clkgate u_gate (
        .clk    (clk),
        .en     (pwr.path_en[p]),
        .test_en(1'b0),
        .gclk   (gclk[p])
    );

    assign path_write[p] = cmp_valid && live[p];

    atl_sc_mem #(
        .N_MAX(N_MAX)
    ) u_mem (
        .gclk      (gclk[p]),
        .wr_en     (path_write[p]),
        .wr_stage  (cmp_stage - stage_t'(1)),
        .wr_chunk  (cmp_chunk),
        .wr_data   (pe_out[p]),
        .near_stage(read_near),
        .near_a    (near_a[p]),
        .near_b    (near_b[p]),
        .far_stage (op_stage),
        .far_chunk (issue_chunk),
        .far_a     (far_a[p]),
        .far_b     (far_b[p])
    );

    llr_t [PeNum-1:0] pipe_a;
    llr_t [PeNum-1:0] pipe_b;
    logic [PeNum-1:0] pipe_beta;

    always_ff @(posedge gclk[p]) begin
      if (rd_issue) begin
        pipe_a <= alpha_near_a[p] | alpha_far_a[p];
        pipe_b <= alpha_near_b[p] | alpha_far_b[p];
        pipe_beta <= ps.rd_bits[p];
      end
    end

    // PE input select
    // Registered once for every four PEs and kept apart in synthesis, because a single select
    // flop for every input bit needs a buffer chain that takes much of the cycle ahead of the
    // g adders.
    for (genvar c = 0; c < SelectCopies; c++) begin : g_select
      (* keep *)
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          take_near[p][c] <= 1'b1;
          take_chan[p][c] <= 1'b0;
        end else begin
          take_near[p][c] <= !rd_issue;
          take_chan[p][c] <= rd_issue && op_stage == n_log2;
        end
      end
    end

    always_comb begin
      for (int unsigned i = 0; i < PeNum; i++) begin
        if (take_near[p][i/SelectPes]) begin
          pe_a[p][i] = alpha_near_a[p][i];
          pe_b[p][i] = alpha_near_b[p][i];
        end else if (take_chan[p][i/SelectPes]) begin
          pe_a[p][i] = chan.data_a[i];
          pe_b[p][i] = chan.data_b[i];
        end else begin
          pe_a[p][i] = pipe_a[i];
          pe_b[p][i] = pipe_b[i];
        end
      end
    end

    atl_sc_pe u_pe (
        .is_g   (cmp_type == OP_G),
        .alpha_a(pe_a[p]),
        .alpha_b(pe_b[p]),
        .beta   (pipe_beta),
        .result (pe_out[p])
    );
  end

  // POINTER ROWS
  // A survivor map copies the parent's row and a write points the stage back at the own array.
  // The two never meet, because the walk waits for every information node.
  always_comb begin
    for (int unsigned p = 0; p < L_MAX; p++) parent[p] = surv.parent[p][SlotWidth-1:0];
  end

  always_comb begin
    llr_ptr_next = llr_ptr;
    if (start_pulse) begin
      for (int unsigned p = 0; p < L_MAX; p++) begin
        for (int unsigned s = 0; s < Stages; s++) llr_ptr_next[p][s] = slot_t'(p);
      end
    end else if (surv.valid && surv.info) begin
      for (int unsigned p = 0; p < L_MAX; p++) begin
        if (surv.live[p]) llr_ptr_next[p] = llr_ptr[parent[p]];
      end
    end else if (cmp_valid) begin
      for (int unsigned p = 0; p < L_MAX; p++) begin
        if (live[p]) llr_ptr_next[p][write_sel] = slot_t'(p);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned p = 0; p < L_MAX; p++) begin
        for (int unsigned s = 0; s < Stages; s++) llr_ptr[p][s] <= slot_t'(p);
      end
    end else begin
      for (int unsigned p = 0; p < L_MAX; p++) llr_ptr[p] <= llr_ptr_next[p];
    end
  end

  // FAST NODES AND LEAVES
  // A PC leaf loads its step once the bits of every earlier node have reached the parity
  // registers. The walk holds at each information node, so only its CRC commit can be owed.
  assign pc_ready = !crc_pending && !node_done;

  atl_sc_node #(
      .L_MAX(L_MAX)
  ) u_node (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start_pulse),
      .list_size  (list_size),
      .live       (live),
      .in_valid   (capture),
      .in_ready   (node_in_ready),
      .in_class   (capture_class),
      .in_stage   (child_of_op),
      .in_pc      (capture_pc),
      .in_phase   (walk_phase),
      .in_alpha   (pe_out),
      .pc_ready   (pc_ready),
      .pc_reg     (crc.pc_reg[L_MAX-1:0]),
      .step_valid (step_valid),
      .step_fire  (step_fire),
      .step_frozen(step_frozen),
      .step_cost  (step_cost),
      .step_hard  (step_hard),
      .surv_valid (surv.valid),
      .surv_info  (surv.info),
      .surv_live  (surv.live[L_MAX-1:0]),
      .surv_parent(parent),
      .surv_bits  (surv.bits[L_MAX-1:0]),
      .done       (node_done),
      .done_pc    (node_done_pc),
      .beta       (node_beta),
      .info_count (info_count),
      .info_bits  (info_bits),
      .leaf_bits  (leaf_bits),
      .active_info(node_active_info),
      .idle       (node_idle)
  );

  // PARTIAL SUMS
  assign ps.start = start_pulse;
  assign ps.live = LMax'(live);
  assign ps.path_en = pwr.path_en;
  assign ps.commit = commit;
  assign ps.commit_write = !node_is_last;
  assign ps.commit_size = commit_size;
  assign ps.commit_stage = trailing_ones(node_last);
  assign ps.rd_en = rd_issue && op_type == OP_G;
  assign ps.rd_stage = op_stage - stage_t'(1);
  assign ps.rd_chunk = issue_chunk;

  always_comb begin
    ps.commit_beta = '0;
    for (int unsigned p = 0; p < L_MAX; p++) begin
      if (node_commit) ps.commit_beta[p] = node_beta[p];
    end
  end

  // STEPS
  assign leaf.start  = start_pulse;
  assign leaf.lsize  = lsize;
  assign leaf.valid  = step_fire;
  assign leaf.frozen = step_frozen;
  always_comb begin
    leaf.cost = '0;
    leaf.hard = '0;
    for (int unsigned p = 0; p < L_MAX; p++) begin
      if (live[p]) begin
        leaf.cost[p] = step_cost[p];
        leaf.hard[p] = step_hard[p];
      end
    end
  end

  // CRC UNIT
  assign crc.start = start_pulse;
  assign crc.a = dec.a;
  assign crc.k = dec.k;
  assign crc.rnti = dec.rnti;
  assign crc.rnti_mask = dec.rnti_mask;
  assign crc.commit = crc_pending && crc.ready && !surv.valid && !abort_seen;
  assign crc.commit_count = info_count;
  assign crc.commit_phase = crc_phase;
  always_comb begin
    crc.commit_bits = '0;
    crc.commit_leaf_bits = '0;
    for (int unsigned p = 0; p < L_MAX; p++) begin
      crc.commit_bits[p] = info_bits[p];
      crc.commit_leaf_bits[p] = leaf_bits[p];
    end
  end
  assign crc.final_req = state == ST_FINAL && crc_settled;

  // DECODE PORT
  assign dec.ready = state == ST_IDLE;
  assign dec.done = done;
  assign dec.result = result;

  // ACTIVITY
  assign pwr.core_busy = state != ST_IDLE;
  assign pwr.core_live = state == ST_FINAL || state == ST_RESULT ? '0 : surv.live | LMax'(1);

endmodule
