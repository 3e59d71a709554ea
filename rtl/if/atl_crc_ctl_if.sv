// Control between the SC controller and the CRC unit.
interface atl_crc_ctl_if;
  import atl_pkg::*;

  // New decode, parameters held until final_valid
  logic start;
  a_t a;
  k_t k;
  rnti_t [RntiNum-1:0] rnti;
  rnti_mask_t rnti_mask;
  // PBCH and UCI CRC rules, driven by the core from the decode parameters
  logic pbch;
  logic uci;

  // The per-slot state follows every information survivor map by itself. A node with
  // information bits commits them once, at least one cycle after its last map and only while
  // ready is high: bit w of a slot is the w-th information bit of the node in decoding order.
  logic ready;  // the interleaver entries of the next sixteen information bits are at hand
  logic commit;
  logic [NodeCountWidth-1:0] commit_count;  // 1 to 16
  logic [LMax-1:0][NodeMax-1:0] commit_bits;

  // The same bits in leaf order for the parity registers of a UCI decode, zero on every frozen
  // leaf, and (n + 1) mod 5 for the node's first leaf n
  logic [LMax-1:0][NodeMax-1:0] commit_leaf_bits;
  logic [$clog2(PcRegWidth)-1:0] commit_phase;

  // Parity register of every slot, from flops that take each map and commit at its edge
  /* verilator lint_off UNUSEDSIGNAL */  // slots from L_MAX up are idle in a reduced build
  pc_reg_t [LMax-1:0] pc_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  // A CRC check has failed on every live path; held until the next start
  logic fail_all;

  // No check in progress, taken from flops only. In a cycle without a map or commit the CRC
  // state has then absorbed every map and commit so far, and fail_all is settled.
  logic check_idle;

  // Last node done; final_valid follows with the result
  logic final_req;
  logic final_valid;
  logic found;
  rnti_idx_t rnti_idx;
  payload_t payload;
  metric_t metric;
  logic esc_valid;
  metric_t esc_metric;

  modport sc(
      output start, a, k, rnti, rnti_mask, commit, commit_count, commit_bits, commit_leaf_bits,
      output commit_phase, final_req,
      input ready, fail_all, check_idle, final_valid, found, rnti_idx, payload, metric, esc_valid,
      input esc_metric, pc_reg
  );

  modport crc(
      input start, a, k, rnti, rnti_mask, pbch, uci, commit, commit_count, commit_bits,
      input commit_leaf_bits, commit_phase, final_req,
      output ready, fail_all, check_idle, final_valid, found, rnti_idx, payload, metric, esc_valid,
      output esc_metric, pc_reg
  );
endinterface
