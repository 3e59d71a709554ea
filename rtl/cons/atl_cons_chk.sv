// Assertions for code construction and its cache.
module atl_cons_chk
  import atl_pkg::*;
#(
    parameter int unsigned ChunkLanes = 32,
    parameter int unsigned BuildCycleLimit = 128,
    parameter int unsigned FrozenRowWidth = 6,
    parameter int unsigned PiRowWidth = 7
) (
    input logic clk,
    input logic rst_n,

    // JOB HANDSHAKE
    input logic cons_valid,
    input logic cons_ready,
    input logic cons_done,
    input logic [CacheIdxWidth-1:0] cons_entry,
    input logic cons_busy,
    input logic [CacheEntries-1:0] cons_lock,
    input logic cancel,
    input logic invalidate,

    // CACHE STATE
    input logic [CacheEntries-1:0] tag_valid,
    input logic [CacheEntries-1:0] tag_uci,
    input k_t tag_k[CacheEntries],
    input e_t tag_e[CacheEntries],
    input logic key_uci,
    input k_t key_k,
    input e_t key_e,
    input logic [NLog2Width-1:0] job_n_log2,
    input logic controller_busy,  // state out of idle
    input logic building,
    input logic build_finish,
    input logic [CacheIdxWidth-1:0] build_entry,

    // ENTRY WRITES
    input logic frozen_we,
    input logic [ChunkLanes-1:0] frozen_wdata,
    input logic [ChunkLanes-1:0] pc_wdata,
    input logic parity,
    input logic threshold_take,
    input logic pc_busy,
    input logic pi_we,

    // READ PORT
    input logic rd_frozen_en,
    input logic [NMaxLog2-PeNumLog2-1:0] rd_frozen_addr,
    input logic rd_pi_en,
    input k_t rd_pi_addr,
    input logic [CacheIdxWidth-1:0] rd_entry,
    input logic [CacheIdxWidth-1:0] read_entry,
    input logic [PeNum-1:0] rd_frozen_data,
    input logic [PeNum-1:0] rd_pc_data,
    input node_word_t rd_node_data,

    // MACRO PORTS
    input logic frozen_re,
    input logic [FrozenRowWidth-1:0] frozen_raddr,
    input logic [FrozenRowWidth-1:0] frozen_waddr,
    input logic pi_re,
    input logic [PiRowWidth-1:0] pi_raddr,
    input logic [PiRowWidth-1:0] pi_waddr
);

  localparam int unsigned ChunkNum = NMax / ChunkLanes;

  logic accept;
  logic past_reset;  // rst_n was low at the edge before
  logic pending;  // accepted, neither done nor cancelled
  logic [NMaxLog2:0] info_count;
  logic [NMaxLog2:0] pc_count;
  logic [NMaxLog2:0] chunk_count;
  logic [7:0] wait_cycles;

  assign accept = cons_valid && cons_ready && !cancel;

  always_ff @(posedge clk) past_reset <= !rst_n;

  // Failures are counted, so a testbench that raises the error limit can report them. Only the
  // first few are printed to keep a broken run readable.
  localparam int unsigned PrintLimit = 20;
  int unsigned failures = 0;

  function automatic void fail(string name);
    failures++;
    if (failures <= PrintLimit) $error("%s", name);
  endfunction

  // MODEL STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
      wait_cycles <= '0;
    end else begin
      if (accept) pending <= 1'b1;
      else if (cons_done || (cancel && cons_busy)) pending <= 1'b0;
      if (!pending || &cons_lock) wait_cycles <= '0;
      else if (wait_cycles != '1) wait_cycles <= wait_cycles + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !building) begin
      info_count  <= '0;
      pc_count    <= '0;
      chunk_count <= '0;
    end else if (frozen_we) begin
      info_count  <= info_count + ($bits(info_count))'($countones(~frozen_wdata));
      pc_count    <= pc_count + ($bits(pc_count))'($countones(pc_wdata));
      chunk_count <= chunk_count + 1'b1;
    end
  end

  // HANDSHAKES
  // Ready is the registered idle flag, low in the first cycle after reset. A cancel does not
  // drop it, and the accept excludes the cancel instead.
  a_ready_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cons_ready == (!cons_busy && !past_reset))
  else fail("a_ready_only_idle");

  // Busy is registered from the next state, so it must follow the state it repeats
  a_busy_is_state :
  assert property (@(posedge clk) disable iff (!rst_n) cons_busy == controller_busy)
  else fail("a_busy_is_state");

  a_no_start_unless_accept :
  assert property (@(posedge clk) disable iff (!rst_n) !cons_busy && !accept |=> !cons_busy)
  else fail("a_no_start_unless_accept");

  a_start_on_accept :
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> cons_busy)
  else fail("a_start_on_accept");

  a_busy_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n) cons_busy |-> pending)
  else fail("a_busy_while_pending");

  a_done_needs_job :
  assert property (@(posedge clk) disable iff (!rst_n) cons_done |-> pending && !cons_busy)
  else fail("a_done_needs_job");

  a_done_after_build :
  assert property (@(posedge clk) disable iff (!rst_n) build_finish |=> cons_done)
  else fail("a_done_after_build");

  // The scheduler never dispatches an uplink code of N = 1024
  a_n_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      cons_valid |-> job_n_log2 <= NLog2Width'(NMaxLog2) && job_n_log2 >= NLog2Width'(NMinLog2))
  else fail("a_n_in_range");

  a_bounded_wait :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(wait_cycles) <= BuildCycleLimit)
  else fail("a_bounded_wait");

  a_done_entry_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      cons_done |-> tag_valid[cons_entry] && tag_uci[cons_entry] == key_uci &&
          tag_k[cons_entry] == key_k && tag_e[cons_entry] == key_e)
  else fail("a_done_entry_matches");

  // LOCKS
  a_locked_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      (frozen_we || pi_we) |-> !cons_lock[build_entry])
  else fail("a_locked_not_written");

  a_locked_building :
  assert property (@(posedge clk) disable iff (!rst_n) building |-> !cons_lock[build_entry])
  else fail("a_locked_building");

  for (genvar i = 0; i < CacheEntries; i++) begin : g_entry
    a_locked_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        cons_lock[i] && tag_valid[i] |=> tag_valid[i])
    else fail("a_locked_kept");

    a_invalidate_drops :
    assert property (@(posedge clk) disable iff (!rst_n)
        invalidate && !cons_lock[i] && !(build_finish && build_entry == i) |=> !tag_valid[i])
    else fail("a_invalidate_drops");

    for (genvar j = i + 1; j < CacheEntries; j++) begin : g_other
      a_unique_key :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(tag_valid[i] && tag_valid[j] && tag_uci[i] == tag_uci[j] && tag_k[i] == tag_k[j] &&
            tag_e[i] == tag_e[j]))
      else fail("a_unique_key");
    end
  end

  // BUILD RESULT
  a_k_unfrozen :
  assert property (@(posedge clk) disable iff (!rst_n) build_finish |-> info_count == ($bits(
      info_count
  ))'(key_k) && chunk_count == ($bits(
      chunk_count
  ))'(ChunkNum))
  else fail("a_k_unfrozen");

  // Three PC leaves in a UCI entry with PC bits and none elsewhere, every one frozen
  a_pc_count :
  assert property (@(posedge clk) disable iff (!rst_n) build_finish |-> pc_count == ($bits(
      pc_count
  ))'(parity ? UciPcNum : 0))
  else fail("a_pc_count");

  a_pc_ranks_ready :
  assert property (@(posedge clk) disable iff (!rst_n) threshold_take |-> !pc_busy)
  else fail("a_pc_ranks_ready");

  a_pc_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
      frozen_we |-> (pc_wdata & ~frozen_wdata) == '0)
  else fail("a_pc_frozen");

  a_pc_only_uci :
  assert property (@(posedge clk) disable iff (!rst_n) building && !key_uci |-> !parity)
  else fail("a_pc_only_uci");

  a_no_read_while_built :
  assert property (@(posedge clk) disable iff (!rst_n)
      building && (rd_frozen_en || rd_pi_en) |-> rd_entry != build_entry)
  else fail("a_no_read_while_built");

  // The store selects on its copy of the entry from the cycle before, so the entry must not
  // change in the cycle of a read.
  a_entry_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_frozen_en || rd_pi_en |-> read_entry == rd_entry)
  else fail("a_entry_settled");

  // READ ORDER
  // The store answers from flops only when the decoder walks each sequence from its start, one
  // step at a time, on one entry.
  logic frozen_seen;
  logic [NMaxLog2-PeNumLog2-1:0] frozen_last;
  logic [CacheIdxWidth-1:0] frozen_entry;
  logic pi_seen;
  k_t pi_last;
  logic [CacheIdxWidth-1:0] pi_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frozen_seen <= 1'b0;
      pi_seen <= 1'b0;
    end else begin
      if (rd_frozen_en) begin
        frozen_seen  <= 1'b1;
        frozen_last  <= rd_frozen_addr;
        frozen_entry <= rd_entry;
      end
      if (rd_pi_en) begin
        pi_seen  <= 1'b1;
        pi_last  <= rd_pi_addr;
        pi_entry <= rd_entry;
      end
    end
  end

  a_frozen_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_frozen_en && rd_frozen_addr != '0 |->
          frozen_seen && rd_frozen_addr == frozen_last + 1'b1 && rd_entry == frozen_entry)
  else fail("a_frozen_in_order");

  a_pi_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_pi_en && rd_pi_addr != '0 |->
          pi_seen && rd_pi_addr == pi_last + 1'b1 && rd_entry == pi_entry)
  else fail("a_pi_in_order");

  // MACRO PORTS
  // A read of the row being written returns undefined data.
  a_frozen_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      frozen_re && frozen_we |-> frozen_raddr != frozen_waddr)
  else fail("a_frozen_no_collision");

  a_pi_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n) pi_re && pi_we |-> pi_raddr != pi_waddr)
  else fail("a_pi_no_collision");

  // NODE CLASSES
  // Every node of a word read is classified again, by counting, from the map and PC bits read
  // with it.
  function automatic node_e expected_class(logic [PeNum-1:0] frozen, logic [PeNum-1:0] pc,
                                           int unsigned stage, int unsigned index);
    int unsigned size;
    int unsigned frozen_count;
    int unsigned pc_leaves;
    logic first;
    logic last;
    size = 1 << stage;
    frozen_count = 0;
    pc_leaves = 0;
    for (int unsigned i = 0; i < size; i++) begin
      frozen_count += int'(frozen[index*size+i]);
      pc_leaves += int'(pc[index*size+i]);
    end
    first = frozen[index*size];
    last  = frozen[index*size+size-1];
    if (pc_leaves != 0) return NODE_SPLIT;
    if (frozen_count == size) return NODE_RATE0;
    if (frozen_count == 0) return NODE_RATE1;
    if (frozen_count == size - 1 && !last) return NODE_REP;
    if (size >= 4 && frozen_count == 1 && first) return NODE_SPC;
    return NODE_SPLIT;
  endfunction

  logic rd_frozen_en_q;
  logic node_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) rd_frozen_en_q <= 1'b0;
    else rd_frozen_en_q <= rd_frozen_en;
  end

  always_comb begin
    node_ok = 1'b1;
    for (int unsigned j = 0; j < 8; j++) begin
      if (rd_node_data.stage1[j] != expected_class(rd_frozen_data, rd_pc_data, 1, j))
        node_ok = 1'b0;
    end
    for (int unsigned j = 0; j < 4; j++) begin
      if (rd_node_data.stage2[j] != expected_class(rd_frozen_data, rd_pc_data, 2, j))
        node_ok = 1'b0;
    end
    for (int unsigned j = 0; j < 2; j++) begin
      if (rd_node_data.stage3[j] != expected_class(rd_frozen_data, rd_pc_data, 3, j))
        node_ok = 1'b0;
    end
    if (rd_node_data.stage4 != expected_class(rd_frozen_data, rd_pc_data, 4, 0)) node_ok = 1'b0;
  end

  a_node_classes :
  assert property (@(posedge clk) disable iff (!rst_n) rd_frozen_en_q |-> node_ok)
  else fail("a_node_classes");

  a_pc_read_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_frozen_en_q |-> (rd_pc_data & ~rd_frozen_data) == '0)
  else fail("a_pc_read_frozen");

endmodule
