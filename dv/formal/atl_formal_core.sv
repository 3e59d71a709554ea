// Formal harness of the SC controller and partial sums with a free survivor-map source.
module atl_formal_core
  import atl_pkg::*;
#(
    parameter int unsigned L_MAX = 4,
    parameter int unsigned N_MAX = 32
) (
    input logic clk,

    // Decode starts
    input logic                    start_free,
    input logic   [NLog2Width-1:0] n_log2_free,
    input lsize_e                  lsize_free,
    input logic                    et_enable_free,
    input logic                    uci_free,
    input logic                    abort_free,

    // Channel, frozen map and CRC unit
    input llr_t    [PeNum-1:0] chan_a_free,
    input llr_t    [PeNum-1:0] chan_b_free,
    input logic    [PeNum-1:0] frozen_free,
    input logic    [PeNum-1:0] pc_free,
    input pc_reg_t [ LMax-1:0] pc_reg_free,
    input logic                crc_ready_free,
    input logic                fail_all_free,
    input logic                crc_check_idle_free,
    input logic                final_valid_free,

    // Survivor maps
    input logic                          map_free,
    input logic [LMax-1:0]               map_live_free,
    input logic [LMax-1:0][LMaxLog2-1:0] map_parent_free,
    input logic [LMax-1:0]               map_bits_free
);

  localparam int unsigned Stages = $clog2(N_MAX);
  localparam int unsigned SlotWidth = $clog2(L_MAX);
  localparam int unsigned MapGap = 3;

  typedef logic [SlotWidth-1:0] slot_t;

  // RESET
  logic past_valid = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) past_valid <= 1'b1;
  assign rst_n = past_valid;

  // DESIGN UNDER PROOF
  atl_dec_if dec ();
  atl_chan_rd_if chan ();
  atl_cons_rd_if cons_rd ();
  atl_pwr_if pwr ();
  atl_leaf_if leaf ();
  atl_surv_if surv ();
  atl_crc_ctl_if crc ();
  atl_psum_if ps ();

  atl_sc #(
      .L_MAX(L_MAX),
      .N_MAX(N_MAX)
  ) u_sc (
      .clk(clk),
      .rst_n(rst_n),
      .dec(dec),
      .chan(chan),
      .cons_frozen(cons_rd),
      .pwr(pwr),
      .leaf(leaf),
      .surv(surv),
      .crc(crc),
      .ps(ps)
  );

  atl_psum #(
      .L_MAX(L_MAX),
      .N_MAX(N_MAX)
  ) u_psum (
      .clk(clk),
      .rst_n(rst_n),
      .ps(ps),
      .surv(surv)
  );

  // Node classes come from the construction cache's own classifier, so they always match the
  // frozen map that is read with them. A PC leaf is also frozen, and every node over one is
  // split, as the construction cache gives them.
  node_word_t classes;

  atl_cons_node u_cons_node (
      .frozen(frozen_free),
      .node  (classes)
  );

  always_comb begin
    cons_rd.node_data = classes;
    for (int unsigned j = 0; j < 8; j++) begin
      if (|pc_free[2*j+:2]) cons_rd.node_data.stage1[j] = NODE_SPLIT;
    end
    for (int unsigned j = 0; j < 4; j++) begin
      if (|pc_free[4*j+:4]) cons_rd.node_data.stage2[j] = NODE_SPLIT;
    end
    for (int unsigned j = 0; j < 2; j++) begin
      if (|pc_free[8*j+:8]) cons_rd.node_data.stage3[j] = NODE_SPLIT;
    end
    if (|pc_free) cons_rd.node_data.stage4 = NODE_SPLIT;
    assume ((pc_free & ~frozen_free) == '0);
  end

  // DECODE PORT
  // Parameters are held from the start to the result, as the scheduler does.
  logic [NLog2Width-1:0] n_log2_q;
  lsize_e lsize_q;
  logic et_enable_q;
  logic uci_q;

  always_ff @(posedge clk) begin
    if (dec.start) begin
      n_log2_q <= n_log2_free;
      lsize_q <= lsize_free;
      et_enable_q <= et_enable_free;
      uci_q <= uci_free;
    end
  end

  always_comb begin
    if (start_free) begin
      assume (n_log2_free >= NLog2Width'(NMinLog2));
      assume (n_log2_free <= NLog2Width'(Stages));
    end
  end

  assign dec.start = start_free && dec.ready && rst_n;
  assign dec.n_log2 = dec.start ? n_log2_free : n_log2_q;
  assign dec.lsize = dec.start ? lsize_free : lsize_q;
  assign dec.et_enable = dec.start ? et_enable_free : et_enable_q;
  assign dec.uci = dec.start ? uci_free : uci_q;
  assign dec.abort = abort_free;
  assign dec.a = '0;
  assign dec.k = '0;
  assign dec.chan_half = 1'b0;
  assign dec.cons_entry = '0;
  assign dec.rnti = '0;
  assign dec.rnti_mask = '0;
  assign dec.pbch = 1'b0;

  // Every path clock runs, so the gated flops see each edge.
  assign pwr.path_en = '1;

  assign chan.data_a = chan_a_free;
  assign chan.data_b = chan_b_free;
  assign cons_rd.frozen_data = frozen_free;
  assign cons_rd.pc_data = pc_free;

  assign crc.ready = crc_ready_free;
  assign crc.fail_all = fail_all_free;
  assign crc.check_idle = crc_check_idle_free;
  assign crc.final_valid = final_valid_free;
  assign crc.found = 1'b0;
  assign crc.rnti_idx = '0;
  assign crc.payload = '0;
  assign crc.metric = '0;
  assign crc.esc_valid = 1'b0;
  assign crc.esc_metric = '0;
  assign crc.pc_reg = pc_reg_free;

  // SURVIVOR-MAP SOURCE
  // A map answers each step. A metric step keeps the list, and a fork step gives any list of
  // at most L slots whose parents were live.
  logic [L_MAX-1:0] live_q;
  logic in_flight_q;
  logic flight_frozen_q;
  logic [2:0] since_map_q;
  logic [3:0] list_size;
  logic [3:0] map_count;
  logic [L_MAX-1:0] map_live;

  always_comb begin
    list_size = 4'(lsize_value(lsize_q));
    if (list_size > 4'(L_MAX)) list_size = 4'(L_MAX);
    map_count = '0;
    for (int unsigned q = 0; q < L_MAX; q++) map_count += 4'(map_live_free[q]);
  end

  assign map_live = map_live_free[L_MAX-1:0];
  assign surv.valid = map_free && in_flight_q && since_map_q >= 3'(MapGap - 1) && !leaf.start;
  assign surv.info = !flight_frozen_q;
  assign surv.live = map_live_free;
  assign surv.parent = map_parent_free;
  assign surv.bits = map_bits_free;

  always_comb begin
    if (surv.valid) begin
      assume (map_live_free[LMax-1:L_MAX] == '0);
      for (int unsigned q = 0; q < L_MAX; q++) begin
        if (!map_live[q]) assume (map_parent_free[q] == LMaxLog2'(q) && !map_bits_free[q]);
      end
      if (surv.info) begin
        assume (map_count != '0 && map_count <= list_size);
        for (int unsigned q = 0; q < L_MAX; q++) begin
          if (map_live[q]) begin
            assume (map_parent_free[q] < LMaxLog2'(L_MAX));
            assume (live_q[map_parent_free[q][SlotWidth-1:0]]);
          end
        end
      end else begin
        assume (map_live == live_q && map_bits_free == '0);
        for (int unsigned q = 0; q < L_MAX; q++) assume (map_parent_free[q] == LMaxLog2'(q));
      end
    end
  end

  // The list restarts with the decode start, as the controller's own copy does.
  always_ff @(posedge clk) begin
    if (!rst_n) live_q <= '0;
    else if (dec.start) live_q <= L_MAX'(1);
    else if (surv.valid) live_q <= map_live;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || leaf.start) begin
      in_flight_q <= 1'b0;
      flight_frozen_q <= 1'b0;
      since_map_q <= '0;
    end else begin
      if (since_map_q != '1) since_map_q <= since_map_q + 1'b1;
      if (leaf.valid) begin
        in_flight_q <= 1'b1;
        flight_frozen_q <= leaf.frozen;
      end else if (surv.valid) begin
        in_flight_q <= 1'b0;
        since_map_q <= '0;
      end
    end
  end

  // LLR ARRAY OWNERSHIP
  // The harness keeps, for every live path and stage, the array that holds the path's data
  // and whether that array is still intact. A write of an array that another live path still
  // owns breaks exclusive ownership, and a read must go through the pointer to an intact owner.
  logic [Stages-1:0][SlotWidth-1:0] llr_ptr[L_MAX];
  logic [L_MAX-1:0] path_write;
  logic [L_MAX-1:0] llr_writer;
  logic [NLog2Width-1:0] write_stage;
  logic [NLog2Width-1:0] read_stage;
  logic llr_read;
  logic info_map;
  slot_t [L_MAX-1:0] parent;
  slot_t llr_owner_q[L_MAX][Stages];
  logic llr_intact_q[L_MAX][Stages];
  slot_t llr_owner_next[L_MAX][Stages];
  logic llr_intact_next[L_MAX][Stages];

  assign llr_ptr = u_sc.llr_ptr;
  assign path_write = u_sc.path_write;
  assign llr_writer = u_sc.cmp_valid ? path_write : '0;
  assign write_stage = u_sc.cmp_stage - NLog2Width'(1);
  assign read_stage = u_sc.op_stage;
  assign llr_read = (u_sc.start_direct || u_sc.rd_issue) && read_stage < u_sc.n_log2;
  assign info_map = surv.valid && surv.info;

  always_comb begin
    for (int unsigned q = 0; q < L_MAX; q++) parent[q] = map_parent_free[q][SlotWidth-1:0];
  end

  // A map in the cycle of a write gives the new path its parent's data, so the write does
  // not become the path's own data then.
  always_comb begin
    for (int unsigned q = 0; q < L_MAX; q++) begin
      for (int unsigned s = 0; s < Stages; s++) begin
        if (info_map && map_live[q]) begin
          llr_owner_next[q][s]  = llr_owner_q[parent[q]][s];
          llr_intact_next[q][s] = llr_intact_q[parent[q]][s];
        end else begin
          llr_owner_next[q][s]  = llr_owner_q[q][s];
          llr_intact_next[q][s] = llr_intact_q[q][s];
        end
      end
    end
    for (int unsigned q = 0; q < L_MAX; q++) begin
      for (int unsigned s = 0; s < Stages; s++) begin
        if (llr_writer[q] && !info_map && write_stage == NLog2Width'(s)) begin
          llr_owner_next[q][s]  = slot_t'(q);
          llr_intact_next[q][s] = 1'b1;
        end else if (write_stage == NLog2Width'(s) && llr_writer[llr_owner_next[q][s]]) begin
          llr_intact_next[q][s] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || leaf.start) begin
      for (int unsigned q = 0; q < L_MAX; q++) begin
        for (int unsigned s = 0; s < Stages; s++) begin
          llr_owner_q[q][s]  <= slot_t'(q);
          llr_intact_q[q][s] <= 1'b0;
        end
      end
    end else begin
      llr_owner_q  <= llr_owner_next;
      llr_intact_q <= llr_intact_next;
    end
  end

  // NODE INPUT OWNERSHIP
  // Every slot of an information node steps on the node input of its origin. That input is
  // the data of the array the slot owns at the node stage, and it must still be intact. The
  // check covers every cycle from the node's capture to its last map, not only its steps,
  // because PDR closes that stronger form quickly. A decode that stops early leaves its node
  // until the next start pulse clears it, so the check is off while the decoder is ready and
  // in the start pulse.
  logic [NLog2Width-1:0] node_stage;
  slot_t [L_MAX-1:0] node_origin;
  logic node_step;
  logic node_held;
  logic input_info;
  logic mag_info;

  assign node_stage = u_sc.u_node.active_stage;
  assign node_origin = u_sc.u_node.origin;
  assign node_step = leaf.valid && u_sc.u_node.active_info;
  assign input_info = u_sc.u_node.input_valid && u_sc.u_node.input_class != NODE_RATE0;
  assign mag_info = u_sc.u_node.mag_valid && u_sc.u_node.mag_class != NODE_RATE0;

  // No LLR write while an information node is held, and a fork map only answers a fork step
  // of the active node
  logic node_quiet;

  assign node_quiet = !((input_info || mag_info || u_sc.u_node.active_info) && u_sc.cmp_valid) &&
      !(in_flight_q && !flight_frozen_q &&
        !(u_sc.u_node.wait_map && u_sc.u_node.active_info));

  logic llr_write_exclusive;
  logic llr_read_owned;
  logic llr_rows_match;
  logic walk_owned;
  logic node_owned;

  always_comb begin
    llr_write_exclusive = 1'b1;
    llr_read_owned = 1'b1;
    llr_rows_match = 1'b1;
    walk_owned = 1'b1;
    node_owned = 1'b1;
    node_held = 1'b1;
    for (int unsigned p = 0; p < L_MAX; p++) begin
      if (llr_writer[p] && !live_q[p]) llr_write_exclusive = 1'b0;
      for (int unsigned s = 0; s < Stages; s++) begin
        if (llr_ptr[p][s] != llr_owner_q[p][s]) llr_rows_match = 1'b0;
        if (live_q[p] && NLog2Width'(s) >= read_stage && NLog2Width'(s) < u_sc.n_log2 &&
            !llr_intact_q[p][s]) begin
          walk_owned = 1'b0;
        end
      end
      if (live_q[p] && read_stage < NLog2Width'(Stages)) begin
        if (llr_ptr[p][read_stage] != llr_owner_q[p][read_stage] ||
            !llr_intact_q[p][read_stage]) begin
          llr_read_owned = 1'b0;
        end
      end
      for (int unsigned s = 0; s < Stages; s++) begin
        if (live_q[p] && node_stage == NLog2Width'(s) &&
            (llr_owner_q[p][s] != node_origin[p] || !llr_intact_q[p][s])) begin
          node_owned = 1'b0;
        end
        if (live_q[p] && input_info && u_sc.u_node.input_stage == NLog2Width'(s) &&
            (llr_owner_q[p][s] != slot_t'(p) || !llr_intact_q[p][s])) begin
          node_held = 1'b0;
        end
        if (live_q[p] && mag_info && u_sc.u_node.mag_stage == NLog2Width'(s) &&
            (llr_owner_q[p][s] != slot_t'(p) || !llr_intact_q[p][s])) begin
          node_held = 1'b0;
        end
        if (live_q[p] && !llr_writer[p] && write_stage == NLog2Width'(s) &&
            llr_writer[llr_owner_q[p][s]] && llr_intact_q[p][s]) begin
          llr_write_exclusive = 1'b0;
        end
      end
    end
  end

  // PARTIAL-SUM OWNERSHIP
  // Every information map gives each new path its parent's arrays. A commit then writes the
  // own array of every live path at the commit stage, from the node's partial sums and the
  // left sums of the stages from the node's size up to the commit stage.
  logic [Stages-1:0][SlotWidth-1:0] ps_ptr[L_MAX];
  logic [L_MAX-1:0] commit_live;
  logic [L_MAX-1:0] ps_writer;
  logic ps_write;
  logic [NLog2Width-1:0] commit_size;
  logic [NLog2Width-1:0] commit_stage;
  logic [NLog2Width-1:0] ps_read_stage;
  slot_t ps_owner_q[L_MAX][Stages];
  logic ps_intact_q[L_MAX][Stages];
  slot_t ps_owner_next[L_MAX][Stages];
  logic ps_intact_next[L_MAX][Stages];

  // The partial sums restart with their own start pulse, one cycle after the decode start.
  logic [L_MAX-1:0] ps_live_q;

  always_ff @(posedge clk) begin
    if (!rst_n || ps.start) ps_live_q <= L_MAX'(1);
    else if (surv.valid) ps_live_q <= map_live;
  end

  assign ps_ptr = u_psum.ptr_row;
  assign commit_live = u_psum.commit_live;
  assign ps_write = ps.commit && ps.commit_write;
  assign ps_writer = ps_write ? commit_live : '0;
  assign commit_size = ps.commit_size;
  assign commit_stage = ps.commit_stage;
  assign ps_read_stage = ps.rd_stage;

  always_comb begin
    for (int unsigned q = 0; q < L_MAX; q++) begin
      for (int unsigned k = 0; k < Stages; k++) begin
        if (info_map && map_live[q]) begin
          ps_owner_next[q][k]  = ps_owner_q[parent[q]][k];
          ps_intact_next[q][k] = ps_intact_q[parent[q]][k];
        end else begin
          ps_owner_next[q][k]  = ps_owner_q[q][k];
          ps_intact_next[q][k] = ps_intact_q[q][k];
        end
      end
    end
    for (int unsigned q = 0; q < L_MAX; q++) begin
      for (int unsigned k = 0; k < Stages; k++) begin
        if (ps_write && ps_live_q[q] && commit_stage == NLog2Width'(k)) begin
          ps_owner_next[q][k]  = slot_t'(q);
          ps_intact_next[q][k] = ps_writer[q];
        end else if (commit_stage == NLog2Width'(k) && ps_writer[ps_owner_next[q][k]]) begin
          ps_intact_next[q][k] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ps.start) begin
      for (int unsigned q = 0; q < L_MAX; q++) begin
        for (int unsigned k = 0; k < Stages; k++) begin
          ps_owner_q[q][k]  <= slot_t'(q);
          ps_intact_q[q][k] <= 1'b0;
        end
      end
    end else begin
      ps_owner_q  <= ps_owner_next;
      ps_intact_q <= ps_intact_next;
    end
  end

  logic ps_write_exclusive;
  logic ps_commit_owned;
  logic ps_read_owned;
  logic ps_rows_match;
  logic left_owned;
  logic [Stages-1:0] left_q;  // stages whose left sums a later commit combines

  // A writing commit consumes the left sums it combines and leaves its own for the right half
  always_ff @(posedge clk) begin
    if (!rst_n || ps.start) begin
      left_q <= '0;
    end else if (ps_write) begin
      for (int unsigned k = 0; k < Stages; k++) begin
        if (NLog2Width'(k) >= commit_size && NLog2Width'(k) < commit_stage) left_q[k] <= 1'b0;
        if (NLog2Width'(k) == commit_stage) left_q[k] <= 1'b1;
      end
    end
  end

  always_comb begin
    ps_write_exclusive = !ps_write || commit_live == ps_live_q;
    ps_commit_owned = 1'b1;
    ps_read_owned = 1'b1;
    ps_rows_match = 1'b1;
    left_owned = 1'b1;
    for (int unsigned q = 0; q < L_MAX; q++) begin
      for (int unsigned k = 0; k < Stages; k++) begin
        if (ps_ptr[q][k] != ps_owner_q[q][k]) ps_rows_match = 1'b0;
        if (ps_live_q[q] && left_q[k] && !ps_intact_q[q][k]) left_owned = 1'b0;
        if (ps_live_q[q] && NLog2Width'(k) >= commit_size && NLog2Width'(k) < commit_stage) begin
          if (ps_ptr[q][k] != ps_owner_q[q][k] || !ps_intact_q[q][k]) ps_commit_owned = 1'b0;
        end
      end
      if (ps_live_q[q] && ps_read_stage < NLog2Width'(Stages)) begin
        if (ps_ptr[q][ps_read_stage] != ps_owner_q[q][ps_read_stage] ||
            !ps_intact_q[q][ps_read_stage]) begin
          ps_read_owned = 1'b0;
        end
      end
    end
  end

  // WALK RANGE
  // The walk stays inside the code, so a commit that writes completes a stage below n.
  logic [NMaxLog2-1:0] walk_leaf;
  logic walk_range;

  assign walk_leaf = u_sc.walk_leaf;
  assign walk_range = u_sc.n_log2 >= NLog2Width'(NMinLog2) &&
      u_sc.n_log2 <= NLog2Width'(Stages) && (walk_leaf >> u_sc.n_log2) == '0 &&
      read_stage <= u_sc.n_log2 && read_stage != '0 &&
      (!(u_sc.node_wait || u_sc.zero_pending) || u_sc.node_stage <= read_stage) &&
      (!u_sc.pipe_valid || u_sc.pipe_stage == read_stage);

  // EXCLUSIVE OWNERSHIP
  // The read, commit and range checks come with stronger forms that hold in every cycle of a
  // decode. The pointer rows equal the harness's owners, every stage that the walk will still
  // read is intact, and so is every left sum that a later commit combines. PDR closes these
  // forms in minutes, and not the checks at the reads and commits alone.
  logic decoding;

  assign decoding = !dec.ready && !leaf.start;

  always_comb begin
    if (rst_n) begin
      a_llr_write_exclusive : assert (llr_write_exclusive);
      a_llr_read_owned :
      assert ((!decoding || llr_rows_match && walk_owned) && (!llr_read || llr_read_owned));
      if (decoding)
        a_node_owned : assert (node_quiet && node_held && (!u_sc.u_node.active_info || node_owned));
      a_ps_write_exclusive : assert (ps_write_exclusive);
      if (ps.commit) a_ps_commit_apart : assert (!surv.valid);
      a_ps_write_stage :
      assert ((!decoding || walk_range) && (!ps_write || commit_stage < NLog2Width'(Stages)));
      a_ps_commit_owned : assert (ps_rows_match && left_owned && (!ps_write || ps_commit_owned));
      if (ps.rd_en) a_ps_read_owned : assert (ps_read_owned);
    end
  end

  // REACH
  logic [3:0] forks_q;

  always_ff @(posedge clk) begin
    if (!rst_n) forks_q <= '0;
    else if (surv.valid && surv.info && map_count > 4'd1 && forks_q != '1)
      forks_q <= forks_q + 1'b1;
  end

  logic llr_shared_read;
  logic ps_shared_chain;
  logic node_fork;

  always_comb begin
    llr_shared_read = 1'b0;
    ps_shared_chain = 1'b0;
    for (int unsigned p = 0; p < L_MAX; p++) begin
      if (llr_read && live_q[p] && llr_ptr[p][read_stage] != slot_t'(p)) llr_shared_read = 1'b1;
      for (int unsigned k = 0; k < Stages; k++) begin
        if (ps_write && live_q[p] && NLog2Width'(k) >= commit_size &&
            NLog2Width'(k) < commit_stage && ps_ptr[p][k] != slot_t'(p)) begin
          ps_shared_chain = 1'b1;
        end
      end
    end
  end

  // A second fork inside one node of at least two leaves, taken by a clone of the first
  assign node_fork = node_step && !leaf.frozen && node_stage != '0 &&
      u_sc.u_node.step_index != '0 && node_origin[L_MAX-1] != slot_t'(L_MAX - 1) && live_q[L_MAX-1];

  always_comb begin
    if (rst_n) begin
      c_second_fork : cover (forks_q == 4'd2 && ps.rd_en);
      c_llr_shared_read : cover (llr_shared_read && live_q[L_MAX-1]);
      c_ps_shared_chain : cover (ps_shared_chain && live_q[L_MAX-1]);
      c_node_fork : cover (node_fork);
      c_node_commit : cover (ps_write && commit_size != '0 && commit_stage > commit_size);
      c_done : cover (dec.done);
      c_pc_leaf : cover (leaf.valid && u_sc.u_node.active_pc);
    end
  end

endmodule
