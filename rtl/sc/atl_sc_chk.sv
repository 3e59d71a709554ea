// Assertions on the SC controller: steps, commits, node state, read ranges and array ownership.
module atl_sc_chk
  import atl_pkg::*;
#(
    parameter  int unsigned L_MAX         = 8,
    parameter  int unsigned N_MAX         = 512,
    parameter  int unsigned SELECT_COPIES = 4,
    localparam int unsigned Stages        = $clog2(N_MAX),
    localparam int unsigned SlotWidth     = $clog2(L_MAX)
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic dec_start,
    input logic dec_ready,
    input logic dec_done,
    input logic leaf_start,
    input logic leaf_valid,
    input logic leaf_frozen,
    input logic surv_valid,
    input logic surv_info,
    input logic [LMax-1:0] surv_live,
    input logic chan_en,
    input logic [NMaxLog2-PeNumLog2-1:0] chan_addr_a,
    input logic [NMaxLog2-PeNumLog2-1:0] chan_addr_b,
    input logic frozen_en,
    input logic [NMaxLog2-PeNumLog2-1:0] frozen_addr,
    input logic crc_ready,
    input logic crc_commit,
    input logic [NodeCountWidth-1:0] crc_commit_count,
    input logic crc_fail_all,
    input logic crc_check_idle,
    input logic crc_final_req,
    input logic ps_commit,
    input logic [NLog2Width-1:0] ps_commit_size,
    input logic [NLog2Width-1:0] ps_commit_stage,
    input logic [L_MAX-1:0] path_en,

    // Controller state
    input logic [NLog2Width-1:0] n_log2,
    input logic et_enable,
    input logic [L_MAX-1:0] live,
    input logic [L_MAX-1:0][SlotWidth-1:0] parent,
    input logic [L_MAX-1:0] path_write,
    input logic cmp_valid,
    input logic [NLog2Width-1:0] cmp_stage,
    input logic [NMaxLog2-PeNumLog2-1:0] cmp_chunk,
    input logic start_direct,
    input logic direct_open,  // the walk runs and stands on a direct operation
    input logic read_capture,  // construction read data arrives
    input node_e child_class,  // from the read data in its own cycle, else the stored word
    input logic child_node,
    input logic direct_node,
    input logic direct_zero,
    input node_word_t node_word,
    input logic [NodeMax-2:0] fast_word,  // one flag per node, in the order of node_word_t
    input logic [NodeMax-2:0] zero_word,
    input logic rd_issue,
    input logic [NLog2Width-1:0] op_stage,
    input logic [Stages-1:0][SlotWidth-1:0] llr_ptr[L_MAX],
    input logic [PeNumLog2:0] read_near,
    input logic [L_MAX-1:0] read_owner[L_MAX],
    input logic [L_MAX-1:0][SELECT_COPIES-1:0] take_near,
    input logic [L_MAX-1:0][SELECT_COPIES-1:0] take_chan,

    // Node hand-off and node state
    input logic node_wait,
    input logic node_commit,
    input logic node_commit_pc,  // the node is a PC leaf, which owes no CRC commit
    input logic node_pc_load,  // a PC leaf takes the parity registers
    input logic zero_commit,
    input logic capture,
    input logic node_in_ready,
    input logic node_active_info,
    input logic [L_MAX-1:0][SlotWidth-1:0] node_origin,
    input logic [LMaxLog2-1:0] node_step_index,
    input logic [LMaxLog2-1:0] node_step_last,
    input node_e node_act_class,
    input logic node_transfer,

    // Formal twins
    input logic [NMaxLog2-1:0] walk_leaf,
    input logic [$clog2(PcRegWidth)-1:0] walk_phase,
    input logic [NLog2Width-1:0] walk_node_stage,
    input logic zero_pending,
    input logic pipe_valid,
    input logic [NLog2Width-1:0] pipe_stage,
    input logic ps_commit_write,
    input logic [NLog2Width-1:0] node_active_stage,
    input logic node_input_valid,
    input node_e node_input_class,
    input logic [NLog2Width-1:0] node_input_stage,
    input logic node_mag_valid,
    input node_e node_mag_class,
    input logic [NLog2Width-1:0] node_mag_stage,
    input logic node_wait_map
);

  typedef logic [7:0] generation_t;

  // HANDSHAKE STATE
  logic busy;
  logic in_flight;
  logic flight_frozen;
  logic crc_owed;  // an information node has committed its partial sums but not its bits
  logic [L_MAX-1:0] node_live;  // live slots when the node took its first step

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      in_flight <= 1'b0;
      flight_frozen <= 1'b0;
      crc_owed <= 1'b0;
      node_live <= '0;
    end else begin
      if (dec_start && dec_ready) busy <= 1'b1;
      else if (dec_done) busy <= 1'b0;

      if (leaf_start) begin
        in_flight <= 1'b0;
      end else if (leaf_valid) begin
        in_flight <= 1'b1;
        flight_frozen <= leaf_frozen;
      end else if (surv_valid) begin
        in_flight <= 1'b0;
      end

      if (leaf_start) crc_owed <= 1'b0;
      else if (node_commit && !node_commit_pc) crc_owed <= 1'b1;
      else if (crc_commit) crc_owed <= 1'b0;

      if (node_transfer) node_live <= live;
    end
  end

  // ARRAY GENERATIONS
  // Every array write starts a new generation, and a pointer remembers the generation it was
  // set to. A read through a pointer whose array has moved on would use another path's data.
  generation_t array_gen[L_MAX][Stages];
  logic array_written[L_MAX][Stages];
  generation_t pointer_gen[L_MAX][Stages];
  logic [NLog2Width-1:0] write_stage;

  assign write_stage = cmp_stage - NLog2Width'(1);

  always_ff @(posedge clk) begin
    if (!rst_n || leaf_start) begin
      for (int unsigned q = 0; q < L_MAX; q++) begin
        for (int unsigned s = 0; s < Stages; s++) begin
          array_gen[q][s] <= '0;
          array_written[q][s] <= 1'b0;
          pointer_gen[q][s] <= '0;
        end
      end
    end else if (surv_valid && surv_info) begin
      for (int unsigned q = 0; q < L_MAX; q++) begin
        if (surv_live[q]) pointer_gen[q] <= pointer_gen[parent[q]];
      end
    end else if (cmp_valid && cmp_chunk == '0) begin
      for (int unsigned q = 0; q < L_MAX; q++) begin
        if (path_write[q]) begin
          array_gen[q][write_stage] <= array_gen[q][write_stage] + generation_t'(1);
          array_written[q][write_stage] <= 1'b1;
          pointer_gen[q][write_stage] <= array_gen[q][write_stage] + generation_t'(1);
        end
      end
    end
  end

  logic reading;
  logic fresh;
  logic pointers_live;

  assign reading = (start_direct || rd_issue) && op_stage < n_log2;

  always_comb begin
    fresh = 1'b1;
    pointers_live = 1'b1;
    for (int unsigned p = 0; p < L_MAX; p++) begin
      if (live[p]) begin
        for (int unsigned s = 0; s < Stages; s++) begin
          if (s < n_log2 && !live[llr_ptr[p][s]]) pointers_live = 1'b0;
        end
        if (op_stage < NLog2Width'(Stages)) begin
          if (!array_written[llr_ptr[p][op_stage]][op_stage] ||
              array_gen[llr_ptr[p][op_stage]][op_stage] != pointer_gen[p][op_stage]) begin
            fresh = 1'b0;
          end
        end
      end
    end
  end

  // READ SELECTS
  // The registered selects equal the decode of the walk stage and the pointer rows
  logic selects_match;

  always_comb begin
    logic [NLog2Width-1:0] stage;
    selects_match = 1'b1;
    stage = op_stage < NLog2Width'(Stages) ? op_stage : '0;
    for (int unsigned s = 1; s <= PeNumLog2 + 1; s++) begin
      if (read_near[s-1] != (op_stage == NLog2Width'(s))) selects_match = 1'b0;
    end
    for (int unsigned p = 0; p < L_MAX; p++) begin
      if (read_owner[p] != L_MAX'(1) << llr_ptr[p][stage]) selects_match = 1'b0;
    end
  end

  // Every copy of the PE input select follows the pipeline valid and the channel read
  logic chan_read_q;
  logic inputs_match;

  always_ff @(posedge clk) begin
    if (!rst_n) chan_read_q <= 1'b0;
    else chan_read_q <= chan_en;
  end

  always_comb begin
    inputs_match = 1'b1;
    for (int unsigned p = 0; p < L_MAX; p++) begin
      for (int unsigned c = 0; c < SELECT_COPIES; c++) begin
        if (take_near[p][c] != !pipe_valid || take_chan[p][c] != chan_read_q) inputs_match = 1'b0;
      end
    end
  end

  logic origins_live;

  always_comb begin
    origins_live = 1'b1;
    for (int unsigned p = 0; p < L_MAX; p++) begin
      if (live[p] && !node_live[node_origin[p]]) origins_live = 1'b0;
    end
  end

  // DECODE PORT
  a_start_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) dec_start |-> dec_ready);
  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) dec_done |-> busy);
  a_busy_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) busy && !dec_done |-> !dec_ready);

  // STEPS AND SURVIVOR MAPS
  a_no_step_while_map_pending :
  assert property (@(posedge clk) disable iff (!rst_n) leaf_valid |-> !in_flight && !surv_valid);
  a_map_answers_step :
  assert property (@(posedge clk) disable iff (!rst_n) surv_valid |-> in_flight);
  a_map_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      surv_valid && in_flight |-> surv_info == !flight_frozen);
  a_no_step_after_fail :
  assert property (@(posedge clk) disable iff (!rst_n) leaf_valid |-> !(et_enable && crc_fail_all));

  // The step issue and the final request read the CRC unit's check state, and no map or
  // commit may reach the unit in their cycle
  logic crc_idle;

  assign crc_idle = crc_check_idle && !surv_valid && !crc_commit;

  a_step_crc_idle :
  assert property (@(posedge clk) disable iff (!rst_n) leaf_valid && et_enable |-> crc_idle);
  a_final_crc_idle :
  assert property (@(posedge clk) disable iff (!rst_n) crc_final_req |-> crc_idle);
  a_no_step_before_crc :
  assert property (@(posedge clk) disable iff (!rst_n) leaf_valid |-> !crc_owed);
  a_walk_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy && !leaf_start |-> 32'(walk_phase) == (32'(walk_leaf) + 1) % PcRegWidth);
  a_pc_load_settled :
  assert property (@(posedge clk) disable iff (!rst_n) node_pc_load |-> !crc_owed && !node_commit);
  a_final_after_steps :
  assert property (@(posedge clk) disable iff (!rst_n) crc_final_req |-> !in_flight && !crc_owed);

  // COMMITS
  a_psum_commit_no_map :
  assert property (@(posedge clk) disable iff (!rst_n) ps_commit |-> !surv_valid);
  a_psum_commit_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(node_commit && zero_commit));
  a_psum_commit_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ps_commit |-> ps_commit_size <= NLog2Width'(NodeMaxLog2) &&
                    ps_commit_stage >= ps_commit_size && ps_commit_stage <= n_log2);
  a_crc_commit_ready :
  assert property (@(posedge clk) disable iff (!rst_n) crc_commit |-> crc_ready && !surv_valid);
  a_crc_commit_once :
  assert property (@(posedge clk) disable iff (!rst_n) crc_commit |-> crc_owed);
  a_crc_commit_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      crc_commit |-> crc_commit_count != '0 && crc_commit_count <= NodeCountWidth'(NodeMax));
  a_crc_before_next_map :
  assert property (@(posedge clk) disable iff (!rst_n) surv_valid |-> !crc_owed);

  // NODE STATE
  // A decode that stops early leaves its node until the next start clears it
  a_walk_waits_for_node :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy && !leaf_start && node_active_info |-> node_wait && !capture);
  a_capture_ready :
  assert property (@(posedge clk) disable iff (!rst_n) capture |-> node_in_ready);
  // The read data gives only the class of a whole group, and a direct operation takes its child
  // from the node flags of the stored word
  logic [NodeMax-2:0] fast_expected;
  logic [NodeMax-2:0] zero_expected;

  always_comb begin
    for (int unsigned i = 0; i < NodeMax - 1; i++) begin
      fast_expected[i] = node_e'(node_word[$bits(node_e)*i+:$bits(node_e)]) != NODE_SPLIT;
      zero_expected[i] = node_e'(node_word[$bits(node_e)*i+:$bits(node_e)]) == NODE_RATE0;
    end
  end

  a_read_group_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_capture |-> walk_leaf[PeNumLog2-1:0] == '0 && op_stage > NLog2Width'(NodeMaxLog2));
  a_direct_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_capture |-> !direct_open);
  a_node_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      fast_word == fast_expected && zero_word == zero_expected);
  a_direct_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      direct_open |-> direct_node == child_node && direct_zero == (child_class == NODE_RATE0));
  a_step_index_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      node_active_info |-> node_step_index <= node_step_last && node_act_class != NODE_SPLIT);
  a_origins_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy && !leaf_start && node_active_info |-> origins_live);

  // READ RANGES
  a_chan_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_en |-> 32'(chan_addr_a) < (32'd1 << (n_log2 - 4)) &&
                  32'(chan_addr_b) < (32'd1 << (n_log2 - 4)));
  a_frozen_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      frozen_en && busy |-> 32'(frozen_addr) < (32'd1 << (n_log2 - 4)));

  // OWNERSHIP
  a_live_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) (live & (live + L_MAX'(1))) == '0);
  a_write_own_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      (path_write & ~live) == '0 && (path_write & ~path_en) == '0);
  a_issue_paths_clocked :
  assert property (@(posedge clk) disable iff (!rst_n) rd_issue |-> (live & ~path_en) == '0);
  a_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_valid |-> path_write == live);
  a_stages_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_issue && cmp_valid |-> op_stage != write_stage);
  a_map_between_ops :
  assert property (@(posedge clk) disable iff (!rst_n) surv_valid && surv_info |-> !cmp_valid);
  a_pointers_live :
  assert property (@(posedge clk) disable iff (!rst_n) busy && !leaf_start |-> pointers_live);
  a_read_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) reading |-> fresh);
  a_read_selects :
  assert property (@(posedge clk) disable iff (!rst_n) selects_match);
  a_input_selects :
  assert property (@(posedge clk) disable iff (!rst_n) inputs_match);

  // FORMAL TWINS
  // The ownership properties that the core proofs close, in the proofs' own form. The record
  // of the array that holds each path's data at each stage is kept from the survivor maps and
  // the write strobes, not from the pointer rows, together with whether that array is intact.
  typedef logic [SlotWidth-1:0] slot_t;

  logic [L_MAX-1:0] list_live;
  logic [L_MAX-1:0] writer;
  logic info_map;
  logic decoding;
  slot_t owner[L_MAX][Stages];
  logic intact[L_MAX][Stages];
  slot_t owner_next[L_MAX][Stages];
  logic intact_next[L_MAX][Stages];

  assign writer   = cmp_valid ? path_write : '0;
  assign info_map = surv_valid && surv_info;
  assign decoding = !dec_ready && !leaf_start;

  always_ff @(posedge clk) begin
    if (!rst_n) list_live <= '0;
    else if (dec_start && dec_ready) list_live <= L_MAX'(1);
    else if (surv_valid) list_live <= surv_live[L_MAX-1:0];
  end

  // A map in the cycle of a write gives the new path its parent's data, so the write does
  // not become the path's own data then.
  always_comb begin
    for (int unsigned q = 0; q < L_MAX; q++) begin
      for (int unsigned s = 0; s < Stages; s++) begin
        if (info_map && surv_live[q]) begin
          owner_next[q][s]  = owner[parent[q]][s];
          intact_next[q][s] = intact[parent[q]][s];
        end else begin
          owner_next[q][s]  = owner[q][s];
          intact_next[q][s] = intact[q][s];
        end
      end
    end
    for (int unsigned q = 0; q < L_MAX; q++) begin
      for (int unsigned s = 0; s < Stages; s++) begin
        if (writer[q] && !info_map && write_stage == NLog2Width'(s)) begin
          owner_next[q][s]  = slot_t'(q);
          intact_next[q][s] = 1'b1;
        end else if (write_stage == NLog2Width'(s) && writer[owner_next[q][s]]) begin
          intact_next[q][s] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || leaf_start) begin
      for (int unsigned q = 0; q < L_MAX; q++) begin
        for (int unsigned s = 0; s < Stages; s++) begin
          owner[q][s]  <= slot_t'(q);
          intact[q][s] <= 1'b0;
        end
      end
    end else begin
      owner  <= owner_next;
      intact <= intact_next;
    end
  end

  // Writes, reads and node inputs against the record
  logic input_info;
  logic mag_info;
  logic node_quiet;
  logic llr_write_exclusive;
  logic llr_read_owned;
  logic rows_match;
  logic walk_owned;
  logic node_owned;
  logic node_held;

  assign input_info = node_input_valid && node_input_class != NODE_RATE0;
  assign mag_info = node_mag_valid && node_mag_class != NODE_RATE0;

  // No LLR write while an information node is held, and a fork map only answers a fork step
  // of the active node
  assign node_quiet = !((input_info || mag_info || node_active_info) && cmp_valid) &&
      !(in_flight && !flight_frozen && !(node_wait_map && node_active_info));

  always_comb begin
    llr_write_exclusive = 1'b1;
    llr_read_owned = 1'b1;
    rows_match = 1'b1;
    walk_owned = 1'b1;
    node_owned = 1'b1;
    node_held = 1'b1;
    for (int unsigned p = 0; p < L_MAX; p++) begin
      if (writer[p] && !list_live[p]) llr_write_exclusive = 1'b0;
      if (list_live[p] && op_stage < NLog2Width'(Stages)) begin
        if (llr_ptr[p][op_stage] != owner[p][op_stage] || !intact[p][op_stage]) begin
          llr_read_owned = 1'b0;
        end
      end
      for (int unsigned s = 0; s < Stages; s++) begin
        if (llr_ptr[p][s] != owner[p][s]) rows_match = 1'b0;
        if (list_live[p] && NLog2Width'(s) >= op_stage && NLog2Width'(s) < n_log2 &&
            !intact[p][s]) begin
          walk_owned = 1'b0;
        end
        if (list_live[p] && node_active_stage == NLog2Width'(s) &&
            (owner[p][s] != node_origin[p] || !intact[p][s])) begin
          node_owned = 1'b0;
        end
        if (list_live[p] && input_info && node_input_stage == NLog2Width'(s) &&
            (owner[p][s] != slot_t'(p) || !intact[p][s])) begin
          node_held = 1'b0;
        end
        if (list_live[p] && mag_info && node_mag_stage == NLog2Width'(s) &&
            (owner[p][s] != slot_t'(p) || !intact[p][s])) begin
          node_held = 1'b0;
        end
        if (list_live[p] && !writer[p] && write_stage == NLog2Width'(s) &&
            writer[owner[p][s]] && intact[p][s]) begin
          llr_write_exclusive = 1'b0;
        end
      end
    end
  end

  // The walk stays inside the code, so a commit that writes completes a stage below n.
  logic walk_range;

  assign walk_range = n_log2 >= NLog2Width'(NMinLog2) && n_log2 <= NLog2Width'(Stages) &&
      (walk_leaf >> n_log2) == '0 && op_stage <= n_log2 && op_stage != '0 &&
      (!(node_wait || zero_pending) || walk_node_stage <= op_stage) &&
      (!pipe_valid || pipe_stage == op_stage);

  a_llr_write_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) llr_write_exclusive);
  a_llr_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!decoding || rows_match && walk_owned) && (!reading || llr_read_owned));
  a_node_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      decoding |-> node_quiet && node_held && (!node_active_info || node_owned));
  a_ps_write_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!decoding || walk_range) &&
      (!(ps_commit && ps_commit_write) || ps_commit_stage < NLog2Width'(Stages)));

endmodule
