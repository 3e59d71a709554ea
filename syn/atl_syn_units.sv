// Flat-port wrappers that let the layout flow take one decoder unit as its top.

// PATH MANAGER
module atl_path_syn
  import atl_pkg::*;
#(
    parameter int unsigned L_MAX = 8
) (
    input logic clk,
    input logic rst_n,

    input logic leaf_start,
    input lsize_e leaf_lsize,
    input logic leaf_valid,
    input logic leaf_frozen,
    input cost_t [LMax-1:0] leaf_cost,
    input logic [LMax-1:0] leaf_hard,

    output logic surv_valid,
    output logic surv_info,
    output logic [LMax-1:0] surv_live,
    output logic [LMax-1:0][LMaxLog2-1:0] surv_parent,
    output logic [LMax-1:0] surv_bits,

    output logic [LMax-1:0] metric_live,
    output pm_t [LMax-1:0] metric_pm,
    output metric_t metric_offset
);

  atl_leaf_if leaf ();
  atl_surv_if surv ();
  atl_metric_if metric ();

  assign leaf.start = leaf_start;
  assign leaf.lsize = leaf_lsize;
  assign leaf.valid = leaf_valid;
  assign leaf.frozen = leaf_frozen;
  assign leaf.cost = leaf_cost;
  assign leaf.hard = leaf_hard;

  assign surv_valid = surv.valid;
  assign surv_info = surv.info;
  assign surv_live = surv.live;
  assign surv_parent = surv.parent;
  assign surv_bits = surv.bits;

  assign metric_live = metric.live;
  assign metric_pm = metric.pm;
  assign metric_offset = metric.offset;

  atl_path #(
      .L_MAX(L_MAX)
  ) u_path (
      .clk   (clk),
      .rst_n (rst_n),
      .leaf  (leaf),
      .surv  (surv),
      .metric(metric)
  );
endmodule

// SC CONTROLLER
module atl_sc_syn
  import atl_pkg::*;
#(
    parameter int unsigned L_MAX = 8,
    parameter int unsigned N_MAX = 512
) (
    input logic clk,
    input logic rst_n,

    input logic dec_start,
    input logic [NLog2Width-1:0] dec_n_log2,
    input a_t dec_a,
    input k_t dec_k,
    input lsize_e dec_lsize,
    input logic dec_chan_half,
    input logic [CacheIdxWidth-1:0] dec_cons_entry,
    input rnti_t [RntiNum-1:0] dec_rnti,
    input rnti_mask_t dec_rnti_mask,
    input logic dec_et_enable,
    input logic dec_pbch,
    input logic dec_uci,
    input logic dec_abort,
    output logic dec_ready,
    output logic dec_done,
    output dec_result_t dec_result,

    output logic chan_en,
    output logic chan_half,
    output logic [NMaxLog2-PeNumLog2-1:0] chan_addr_a,
    output logic [NMaxLog2-PeNumLog2-1:0] chan_addr_b,
    input llr_t [PeNum-1:0] chan_data_a,
    input llr_t [PeNum-1:0] chan_data_b,

    output logic [CacheIdxWidth-1:0] cons_entry,
    output logic cons_frozen_en,
    output logic [NMaxLog2-PeNumLog2-1:0] cons_frozen_addr,
    input logic [PeNum-1:0] cons_frozen_data,
    input logic [PeNum-1:0] cons_pc_data,
    input node_word_t cons_node_data,

    output logic pwr_core_busy,
    output logic [LMax-1:0] pwr_core_live,
    input logic [LMax-1:0] pwr_path_en,

    output logic leaf_start,
    output lsize_e leaf_lsize,
    output logic leaf_valid,
    output logic leaf_frozen,
    output cost_t [LMax-1:0] leaf_cost,
    output logic [LMax-1:0] leaf_hard,

    input logic surv_valid,
    input logic surv_info,
    input logic [LMax-1:0] surv_live,
    input logic [LMax-1:0][LMaxLog2-1:0] surv_parent,
    input logic [LMax-1:0] surv_bits,

    output logic crc_start,
    output a_t crc_a,
    output k_t crc_k,
    output rnti_t [RntiNum-1:0] crc_rnti,
    output rnti_mask_t crc_rnti_mask,
    output logic crc_commit,
    output logic [NodeCountWidth-1:0] crc_commit_count,
    output logic [LMax-1:0][NodeMax-1:0] crc_commit_bits,
    output logic [LMax-1:0][NodeMax-1:0] crc_commit_leaf_bits,
    output logic [$clog2(PcRegWidth)-1:0] crc_commit_phase,
    output logic crc_final_req,
    input logic crc_ready,
    input logic crc_fail_all,
    input logic crc_check_idle,
    input logic crc_final_valid,
    input logic crc_found,
    input rnti_idx_t crc_rnti_idx,
    input payload_t crc_payload,
    input metric_t crc_metric,
    input logic crc_esc_valid,
    input metric_t crc_esc_metric,
    input pc_reg_t [LMax-1:0] crc_pc_reg,

    output logic ps_start,
    output logic [LMax-1:0] ps_live,
    output logic [LMax-1:0] ps_path_en,
    output logic ps_commit,
    output logic ps_commit_write,
    output logic [NLog2Width-1:0] ps_commit_size,
    output logic [NLog2Width-1:0] ps_commit_stage,
    output logic [LMax-1:0][NodeMax-1:0] ps_commit_beta,
    output logic ps_rd_en,
    output logic [NLog2Width-1:0] ps_rd_stage,
    output logic [NMaxLog2-PeNumLog2-1:0] ps_rd_chunk,
    input logic [LMax-1:0][PeNum-1:0] ps_rd_bits
);

  atl_dec_if dec ();
  atl_chan_rd_if chan ();
  atl_cons_rd_if cons ();
  atl_pwr_if pwr ();
  atl_leaf_if leaf ();
  atl_surv_if surv ();
  atl_crc_ctl_if crc ();
  atl_psum_if ps ();

  assign dec.start = dec_start;
  assign dec.n_log2 = dec_n_log2;
  assign dec.a = dec_a;
  assign dec.k = dec_k;
  assign dec.lsize = dec_lsize;
  assign dec.chan_half = dec_chan_half;
  assign dec.cons_entry = dec_cons_entry;
  assign dec.rnti = dec_rnti;
  assign dec.rnti_mask = dec_rnti_mask;
  assign dec.et_enable = dec_et_enable;
  assign dec.pbch = dec_pbch;
  assign dec.uci = dec_uci;
  assign dec.abort = dec_abort;
  assign dec_ready = dec.ready;
  assign dec_done = dec.done;
  assign dec_result = dec.result;

  assign chan_en = chan.en;
  assign chan_half = chan.half;
  assign chan_addr_a = chan.addr_a;
  assign chan_addr_b = chan.addr_b;
  assign chan.data_a = chan_data_a;
  assign chan.data_b = chan_data_b;

  assign cons_entry = cons.entry;
  assign cons_frozen_en = cons.frozen_en;
  assign cons_frozen_addr = cons.frozen_addr;
  assign cons.frozen_data = cons_frozen_data;
  assign cons.pc_data = cons_pc_data;
  assign cons.node_data = cons_node_data;

  assign pwr_core_busy = pwr.core_busy;
  assign pwr_core_live = pwr.core_live;
  assign pwr.path_en = pwr_path_en;

  assign leaf_start = leaf.start;
  assign leaf_lsize = leaf.lsize;
  assign leaf_valid = leaf.valid;
  assign leaf_frozen = leaf.frozen;
  assign leaf_cost = leaf.cost;
  assign leaf_hard = leaf.hard;

  assign surv.valid = surv_valid;
  assign surv.info = surv_info;
  assign surv.live = surv_live;
  assign surv.parent = surv_parent;
  assign surv.bits = surv_bits;

  assign crc_start = crc.start;
  assign crc_a = crc.a;
  assign crc_k = crc.k;
  assign crc_rnti = crc.rnti;
  assign crc_rnti_mask = crc.rnti_mask;
  assign crc_commit = crc.commit;
  assign crc_commit_count = crc.commit_count;
  assign crc_commit_bits = crc.commit_bits;
  assign crc_commit_leaf_bits = crc.commit_leaf_bits;
  assign crc_commit_phase = crc.commit_phase;
  assign crc_final_req = crc.final_req;
  assign crc.ready = crc_ready;
  assign crc.fail_all = crc_fail_all;
  assign crc.check_idle = crc_check_idle;
  assign crc.final_valid = crc_final_valid;
  assign crc.found = crc_found;
  assign crc.rnti_idx = crc_rnti_idx;
  assign crc.payload = crc_payload;
  assign crc.metric = crc_metric;
  assign crc.esc_valid = crc_esc_valid;
  assign crc.esc_metric = crc_esc_metric;
  assign crc.pc_reg = crc_pc_reg;

  assign ps_start = ps.start;
  assign ps_live = ps.live;
  assign ps_path_en = ps.path_en;
  assign ps_commit = ps.commit;
  assign ps_commit_write = ps.commit_write;
  assign ps_commit_size = ps.commit_size;
  assign ps_commit_stage = ps.commit_stage;
  assign ps_commit_beta = ps.commit_beta;
  assign ps_rd_en = ps.rd_en;
  assign ps_rd_stage = ps.rd_stage;
  assign ps_rd_chunk = ps.rd_chunk;
  assign ps.rd_bits = ps_rd_bits;

  // The core takes the CRC rule to the CRC unit, so the SC controller leaves it unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_dec_pbch;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_dec_pbch = dec.pbch;

  atl_sc #(
      .L_MAX(L_MAX),
      .N_MAX(N_MAX)
  ) u_sc (
      .clk        (clk),
      .rst_n      (rst_n),
      .dec        (dec),
      .chan       (chan),
      .cons_frozen(cons),
      .pwr        (pwr),
      .leaf       (leaf),
      .surv       (surv),
      .crc        (crc),
      .ps         (ps)
  );
endmodule

// CRC UNIT
module atl_crc_syn
  import atl_pkg::*;
#(
    parameter int unsigned L_MAX = 8
) (
    input logic clk,
    input logic rst_n,

    input logic ctl_start,
    input a_t ctl_a,
    input k_t ctl_k,
    input rnti_t [RntiNum-1:0] ctl_rnti,
    input rnti_mask_t ctl_rnti_mask,
    input logic ctl_pbch,
    input logic ctl_uci,
    input logic ctl_commit,
    input logic [NodeCountWidth-1:0] ctl_commit_count,
    input logic [LMax-1:0][NodeMax-1:0] ctl_commit_bits,
    input logic [LMax-1:0][NodeMax-1:0] ctl_commit_leaf_bits,
    input logic [$clog2(PcRegWidth)-1:0] ctl_commit_phase,
    input logic ctl_final_req,
    output logic ctl_ready,
    output logic ctl_fail_all,
    output logic ctl_check_idle,
    output logic ctl_final_valid,
    output logic ctl_found,
    output rnti_idx_t ctl_rnti_idx,
    output payload_t ctl_payload,
    output metric_t ctl_metric,
    output logic ctl_esc_valid,
    output metric_t ctl_esc_metric,
    output pc_reg_t [LMax-1:0] ctl_pc_reg,

    input logic surv_valid,
    input logic surv_info,
    input logic [LMax-1:0] surv_live,
    input logic [LMax-1:0][LMaxLog2-1:0] surv_parent,
    input logic [LMax-1:0] surv_bits,

    input logic [LMax-1:0] metric_live,
    input pm_t [LMax-1:0] metric_pm,
    input metric_t metric_offset,

    output logic pi_en,
    output k_t   pi_addr,
    input  k_t   pi_data
);

  atl_crc_ctl_if ctl ();
  atl_surv_if surv ();
  atl_metric_if metric ();
  atl_cons_rd_if pi ();

  assign ctl.start = ctl_start;
  assign ctl.a = ctl_a;
  assign ctl.k = ctl_k;
  assign ctl.rnti = ctl_rnti;
  assign ctl.rnti_mask = ctl_rnti_mask;
  assign ctl.pbch = ctl_pbch;
  assign ctl.uci = ctl_uci;
  assign ctl.commit = ctl_commit;
  assign ctl.commit_count = ctl_commit_count;
  assign ctl.commit_bits = ctl_commit_bits;
  assign ctl.commit_leaf_bits = ctl_commit_leaf_bits;
  assign ctl.commit_phase = ctl_commit_phase;
  assign ctl.final_req = ctl_final_req;
  assign ctl_ready = ctl.ready;
  assign ctl_fail_all = ctl.fail_all;
  assign ctl_check_idle = ctl.check_idle;
  assign ctl_final_valid = ctl.final_valid;
  assign ctl_found = ctl.found;
  assign ctl_rnti_idx = ctl.rnti_idx;
  assign ctl_payload = ctl.payload;
  assign ctl_metric = ctl.metric;
  assign ctl_esc_valid = ctl.esc_valid;
  assign ctl_esc_metric = ctl.esc_metric;
  assign ctl_pc_reg = ctl.pc_reg;

  assign surv.valid = surv_valid;
  assign surv.info = surv_info;
  assign surv.live = surv_live;
  assign surv.parent = surv_parent;
  assign surv.bits = surv_bits;

  assign metric.live = metric_live;
  assign metric.pm = metric_pm;
  assign metric.offset = metric_offset;

  assign pi_en = pi.pi_en;
  assign pi_addr = pi.pi_addr;
  assign pi.pi_data = pi_data;

  // Information bits reach the CRC unit through node commits, so the map bits are left unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_surv_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_surv_bits = ^surv.bits;

  atl_crc #(
      .L_MAX(L_MAX)
  ) u_crc (
      .clk   (clk),
      .rst_n (rst_n),
      .ctl   (ctl),
      .surv  (surv),
      .metric(metric),
      .pi    (pi)
  );
endmodule

// PARTIAL SUMS
module atl_psum_syn
  import atl_pkg::*;
#(
    parameter int unsigned L_MAX = 8,
    parameter int unsigned N_MAX = 512
) (
    input logic clk,
    input logic rst_n,

    input logic ps_start,
    input logic [LMax-1:0] ps_live,
    input logic [LMax-1:0] ps_path_en,
    input logic ps_commit,
    input logic ps_commit_write,
    input logic [NLog2Width-1:0] ps_commit_size,
    input logic [NLog2Width-1:0] ps_commit_stage,
    input logic [LMax-1:0][NodeMax-1:0] ps_commit_beta,
    input logic ps_rd_en,
    input logic [NLog2Width-1:0] ps_rd_stage,
    input logic [NMaxLog2-PeNumLog2-1:0] ps_rd_chunk,
    output logic [LMax-1:0][PeNum-1:0] ps_rd_bits,

    input logic surv_valid,
    input logic surv_info,
    input logic [LMax-1:0] surv_live,
    input logic [LMax-1:0][LMaxLog2-1:0] surv_parent,
    input logic [LMax-1:0] surv_bits
);

  atl_psum_if ps ();
  atl_surv_if surv ();

  assign ps.start = ps_start;
  assign ps.live = ps_live;
  assign ps.path_en = ps_path_en;
  assign ps.commit = ps_commit;
  assign ps.commit_write = ps_commit_write;
  assign ps.commit_size = ps_commit_size;
  assign ps.commit_stage = ps_commit_stage;
  assign ps.commit_beta = ps_commit_beta;
  assign ps.rd_en = ps_rd_en;
  assign ps.rd_stage = ps_rd_stage;
  assign ps.rd_chunk = ps_rd_chunk;
  assign ps_rd_bits = ps.rd_bits;

  assign surv.valid = surv_valid;
  assign surv.info = surv_info;
  assign surv.live = surv_live;
  assign surv.parent = surv_parent;
  assign surv.bits = surv_bits;

  // Partial sums come from the node commits, so the map bits are left unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_surv_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_surv_bits = ^surv.bits;

  atl_psum #(
      .L_MAX(L_MAX),
      .N_MAX(N_MAX)
  ) u_psum (
      .clk  (clk),
      .rst_n(rst_n),
      .ps   (ps),
      .surv (surv)
  );
endmodule

// CODE CONSTRUCTION
module atl_cons_syn
  import atl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input job_t job,
    input logic cons_valid,
    input logic [CacheEntries-1:0] cons_lock,
    input logic cancel,
    output logic cons_ready,
    output logic cons_done,
    output logic [CacheIdxWidth-1:0] cons_entry,
    output logic cons_busy,

    input logic [CacheIdxWidth-1:0] rd_entry,
    input logic rd_frozen_en,
    input logic [NMaxLog2-PeNumLog2-1:0] rd_frozen_addr,
    output logic [PeNum-1:0] rd_frozen_data,
    output logic [PeNum-1:0] rd_pc_data,
    output node_word_t rd_node_data,
    input logic rd_pi_en,
    input k_t rd_pi_addr,
    output k_t rd_pi_data,

    input logic invalidate
);

  atl_job_if job_bus ();
  atl_cons_rd_if rd ();

  assign job_bus.job = job;
  assign job_bus.cons_valid = cons_valid;
  assign job_bus.cons_lock = cons_lock;
  assign job_bus.cancel = cancel;
  assign cons_ready = job_bus.cons_ready;
  assign cons_done = job_bus.cons_done;
  assign cons_entry = job_bus.cons_entry;
  assign cons_busy = job_bus.cons_busy;

  assign rd.entry = rd_entry;
  assign rd.frozen_en = rd_frozen_en;
  assign rd.frozen_addr = rd_frozen_addr;
  assign rd_frozen_data = rd.frozen_data;
  assign rd_pc_data = rd.pc_data;
  assign rd_node_data = rd.node_data;
  assign rd.pi_en = rd_pi_en;
  assign rd.pi_addr = rd_pi_addr;
  assign rd_pi_data = rd.pi_data;

  atl_cons u_cons (
      .clk       (clk),
      .rst_n     (rst_n),
      .job       (job_bus),
      .rd        (rd),
      .invalidate(invalidate)
  );
endmodule

// RATE RECOVERY
module atl_rrec_syn
  import atl_pkg::*;
#(
    parameter int unsigned N_MAX = 512
) (
    input logic clk,
    input logic rst_n,

    input job_t job,
    input logic rrec_valid,
    input logic cancel,
    output logic rrec_ready,
    output logic rrec_done,
    output logic rrec_llr_missing,
    output llr_sum_t rrec_llr_sum,
    output logic rrec_below_floor,
    output logic rrec_busy,

    input slot_ctx_t [CtxNum-1:0] slot_ctx,

    output logic llr_req,
    output logic llr_half,
    output store_addr_t llr_addr,
    input logic llr_rvalid,
    input reg_word_t llr_rdata,
    input logic [1:0][StoreCces-1:0] llr_written,

    input logic chan_en,
    input logic chan_half,
    input logic [NMaxLog2-PeNumLog2-1:0] chan_addr_a,
    input logic [NMaxLog2-PeNumLog2-1:0] chan_addr_b,
    output llr_t [PeNum-1:0] chan_data_a,
    output llr_t [PeNum-1:0] chan_data_b
);

  atl_job_if job_bus ();
  atl_slot_if slot ();
  atl_llr_rd_if llr ();
  atl_chan_rd_if chan ();

  assign job_bus.job = job;
  assign job_bus.rrec_valid = rrec_valid;
  assign job_bus.cancel = cancel;
  assign rrec_ready = job_bus.rrec_ready;
  assign rrec_done = job_bus.rrec_done;
  assign rrec_llr_missing = job_bus.rrec_llr_missing;
  assign rrec_llr_sum = job_bus.rrec_llr_sum;
  assign rrec_below_floor = job_bus.rrec_below_floor;
  assign rrec_busy = job_bus.rrec_busy;

  assign slot.ctx = slot_ctx;

  assign llr_req = llr.req;
  assign llr_half = llr.half;
  assign llr_addr = llr.addr;
  assign llr.rvalid = llr_rvalid;
  assign llr.rdata = llr_rdata;
  assign llr.written = llr_written;

  assign chan.en = chan_en;
  assign chan.half = chan_half;
  assign chan.addr_a = chan_addr_a;
  assign chan.addr_b = chan_addr_b;
  assign chan_data_a = chan.data_a;
  assign chan_data_b = chan.data_b;

  atl_rrec #(
      .N_MAX(N_MAX)
  ) u_rrec (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job_bus),
      .slot (slot),
      .llr  (llr),
      .chan (chan)
  );
endmodule

// RATE RECOVERY CORE
module atl_rrec_core_syn
  import atl_pkg::*;
#(
    parameter int unsigned N_MAX = 512
) (
    input logic clk,
    input logic rst_n,

    input job_t job,
    input logic rrec_valid,
    input logic cancel,
    output logic rrec_ready,
    output logic rrec_done,
    output logic rrec_llr_missing,
    output llr_sum_t rrec_llr_sum,
    output logic rrec_below_floor,
    output logic rrec_busy,

    input slot_ctx_t [CtxNum-1:0] slot_ctx,

    output logic llr_req,
    output logic llr_half,
    output store_addr_t llr_addr,
    input logic llr_rvalid,
    input reg_word_t llr_rdata,
    input logic [1:0][StoreCces-1:0] llr_written,

    input logic chan_en,
    input logic chan_half,
    input logic [NMaxLog2-PeNumLog2-1:0] chan_addr_a,
    input logic [NMaxLog2-PeNumLog2-1:0] chan_addr_b,
    output llr_t [PeNum-1:0] chan_data_a,
    output llr_t [PeNum-1:0] chan_data_b,

    output logic tile_start,
    output e_t job_e,
    output store_addr_t word_base,
    output logic tile_read_enable,
    input logic tile_req,
    input store_addr_t tile_addr,
    input logic row_valid,
    input ch_llr_t [LlrsPerReg-1:0] row_llr,
    input logic [NMaxLog2-1:0] row_pos,
    input logic [4:0] row_count,
    input logic tile_busy,
    input logic tile_done
);

  atl_job_if job_bus ();
  atl_slot_if slot ();
  atl_llr_rd_if llr ();
  atl_chan_rd_if chan ();

  assign job_bus.job = job;
  assign job_bus.rrec_valid = rrec_valid;
  assign job_bus.cancel = cancel;
  assign rrec_ready = job_bus.rrec_ready;
  assign rrec_done = job_bus.rrec_done;
  assign rrec_llr_missing = job_bus.rrec_llr_missing;
  assign rrec_llr_sum = job_bus.rrec_llr_sum;
  assign rrec_below_floor = job_bus.rrec_below_floor;
  assign rrec_busy = job_bus.rrec_busy;

  assign slot.ctx = slot_ctx;

  assign llr_req = llr.req;
  assign llr_half = llr.half;
  assign llr_addr = llr.addr;
  assign llr.rvalid = llr_rvalid;
  assign llr.rdata = llr_rdata;
  assign llr.written = llr_written;

  assign chan.en = chan_en;
  assign chan.half = chan_half;
  assign chan.addr_a = chan_addr_a;
  assign chan.addr_b = chan_addr_b;
  assign chan_data_a = chan.data_a;
  assign chan_data_b = chan.data_b;

  atl_rrec_core #(
      .N_MAX(N_MAX)
  ) u_core (
      .clk(clk),
      .rst_n(rst_n),
      .job(job_bus),
      .slot(slot),
      .llr(llr),
      .chan(chan),
      .tile_start(tile_start),
      .job_e(job_e),
      .word_base(word_base),
      .tile_read_enable(tile_read_enable),
      .tile_req(tile_req),
      .tile_addr(tile_addr),
      .row_valid(row_valid),
      .row_llr(row_llr),
      .row_pos(row_pos),
      .row_count(row_count),
      .tile_busy(tile_busy),
      .tile_done(tile_done)
  );
endmodule

// RATE RECOVERY TILE DEINTERLEAVER
module atl_rrec_tile_syn
  import atl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic flush,
    input e_t e,
    input store_addr_t word_base,

    output logic read_req,
    output store_addr_t read_addr,
    input logic read_valid,
    input logic read_enable,
    input reg_word_t read_data,

    output logic row_valid,
    output ch_llr_t [LlrsPerReg-1:0] row_llr,
    output e_t row_pos,
    output logic [4:0] row_count,

    output logic busy,
    output logic done
);

  atl_rrec_tile u_tile (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .flush(flush),
      .e(e),
      .word_base(word_base),
      .read_req(read_req),
      .read_addr(read_addr),
      .read_valid(read_valid),
      .read_enable(read_enable),
      .read_data(read_data),
      .row_valid(row_valid),
      .row_llr(row_llr),
      .row_pos(row_pos),
      .row_count(row_count),
      .busy(busy),
      .done(done)
  );
endmodule

// SLOT SCHEDULER
module atl_sched_syn
  import atl_pkg::*;
#(
    parameter int unsigned CAND_MAX = CandMax
) (
    input logic clk,
    input logic rst_n,

    input logic slot_start,
    input logic slot_start_ctx,
    input logic slot_start_half,
    input slot_ctx_t [CtxNum-1:0] slot_ctx,
    output logic [CtxNum-1:0] slot_ctx_busy,
    output logic slot_release_valid,
    output logic slot_release_ctx,
    output logic slot_release_half,

    output logic axi_arvalid,
    input logic axi_arready,
    output logic [AxiIdWidth-1:0] axi_arid,
    output logic [AxiAddrWidth-1:0] axi_araddr,
    output logic [7:0] axi_arlen,
    output logic [2:0] axi_arsize,
    output logic [1:0] axi_arburst,
    output logic [3:0] axi_arcache,
    output logic [2:0] axi_arprot,
    input logic axi_rvalid,
    output logic axi_rready,
    input logic [AxiIdWidth-1:0] axi_rid,
    input logic [AxiDataWidth-1:0] axi_rdata,
    input logic [1:0] axi_rresp,
    input logic axi_rlast,

    output job_t job_job,
    output logic job_rrec_valid,
    input logic job_rrec_ready,
    output logic job_cons_valid,
    input logic job_cons_ready,
    input logic job_rrec_done,
    input logic job_rrec_llr_missing,
    input llr_sum_t job_rrec_llr_sum,
    input logic job_rrec_below_floor,
    input logic job_rrec_busy,
    input logic job_cons_done,
    input logic [CacheIdxWidth-1:0] job_cons_entry,
    input logic job_cons_busy,
    output logic [CacheEntries-1:0] job_cons_lock,
    output logic job_cancel,

    output logic dec_start,
    input logic dec_ready,
    output logic [NLog2Width-1:0] dec_n_log2,
    output a_t dec_a,
    output k_t dec_k,
    output lsize_e dec_lsize,
    output logic dec_chan_half,
    output logic [CacheIdxWidth-1:0] dec_cons_entry,
    output rnti_t [RntiNum-1:0] dec_rnti,
    output rnti_mask_t dec_rnti_mask,
    output logic dec_et_enable,
    output logic dec_pbch,
    output logic dec_abort,
    input logic dec_done,
    input dec_result_t dec_result,

    output logic res_valid,
    input logic res_ready,
    output logic [AxiAddrWidth-1:0] res_addr,
    output payload_t res_payload,
    output record_tail_t res_tail,
    output cell_id_t res_cell_id,
    output logic res_lmax64,
    input logic res_idle,

    output logic evt_desc_err,
    output logic evt_invalid,
    output logic evt_llr_missing,
    output logic [CtxNum-1:0] evt_budget,
    output logic evt_slot_done,
    output logic evt_escalated,

    output lsize_e esc_ss_lsize,
    output logic esc_starts_at_2,
    output lsize_e esc_dec_lsize,
    output logic esc_esc_enable,
    output logic esc_esc_valid,
    output metric_t esc_esc_metric,
    output al_e esc_dec_al,
    output metric_t [AlNum-1:0] esc_esc_threshold,
    output metric_t [AlNum-1:0] esc_esc_threshold_l4,
    input lsize_e esc_job_lsize,
    input logic esc_escalate,

    output logic pwr_sched_busy,
    input  logic pwr_hold,

    input logic [1:0][StoreCces-1:0] llr_written,

    output logic drained
);

  atl_slot_if slot ();
  atl_axi_rd_if axi ();
  atl_job_if job ();
  atl_dec_if dec ();
  atl_res_if res ();
  atl_evt_if evt ();
  atl_esc_if esc ();
  atl_pwr_if pwr ();
  atl_llr_rd_if llr ();

  assign slot.start = slot_start;
  assign slot.start_ctx = slot_start_ctx;
  assign slot.start_half = slot_start_half;
  assign slot.ctx = slot_ctx;
  assign slot_ctx_busy = slot.ctx_busy;
  assign slot_release_valid = slot.release_valid;
  assign slot_release_ctx = slot.release_ctx;
  assign slot_release_half = slot.release_half;

  assign axi_arvalid = axi.arvalid;
  assign axi.arready = axi_arready;
  assign axi_arid = axi.arid;
  assign axi_araddr = axi.araddr;
  assign axi_arlen = axi.arlen;
  assign axi_arsize = axi.arsize;
  assign axi_arburst = axi.arburst;
  assign axi_arcache = axi.arcache;
  assign axi_arprot = axi.arprot;
  assign axi.rvalid = axi_rvalid;
  assign axi_rready = axi.rready;
  assign axi.rid = axi_rid;
  assign axi.rdata = axi_rdata;
  assign axi.rresp = axi_rresp;
  assign axi.rlast = axi_rlast;

  assign job_job = job.job;
  assign job_rrec_valid = job.rrec_valid;
  assign job.rrec_ready = job_rrec_ready;
  assign job_cons_valid = job.cons_valid;
  assign job.cons_ready = job_cons_ready;
  assign job.rrec_done = job_rrec_done;
  assign job.rrec_llr_missing = job_rrec_llr_missing;
  assign job.rrec_llr_sum = job_rrec_llr_sum;
  assign job.rrec_below_floor = job_rrec_below_floor;
  assign job.rrec_busy = job_rrec_busy;
  assign job.cons_done = job_cons_done;
  assign job.cons_entry = job_cons_entry;
  assign job.cons_busy = job_cons_busy;
  assign job_cons_lock = job.cons_lock;
  assign job_cancel = job.cancel;

  assign dec_start = dec.start;
  assign dec.ready = dec_ready;
  assign dec_n_log2 = dec.n_log2;
  assign dec_a = dec.a;
  assign dec_k = dec.k;
  assign dec_lsize = dec.lsize;
  assign dec_chan_half = dec.chan_half;
  assign dec_cons_entry = dec.cons_entry;
  assign dec_rnti = dec.rnti;
  assign dec_rnti_mask = dec.rnti_mask;
  assign dec_et_enable = dec.et_enable;
  assign dec_pbch = dec.pbch;
  assign dec_abort = dec.abort;
  assign dec.done = dec_done;
  assign dec.result = dec_result;

  assign res_valid = res.valid;
  assign res.ready = res_ready;
  assign res_addr = res.addr;
  assign res_payload = res.payload;
  assign res_tail = res.tail;
  assign res_cell_id = res.cell_id;
  assign res_lmax64 = res.lmax64;
  assign res.idle = res_idle;

  assign evt_desc_err = evt.desc_err;
  assign evt_invalid = evt.invalid;
  assign evt_llr_missing = evt.llr_missing;
  assign evt_budget = evt.budget;
  assign evt_slot_done = evt.slot_done;
  assign evt_escalated = evt.escalated;

  assign esc_ss_lsize = esc.ss_lsize;
  assign esc_starts_at_2 = esc.starts_at_2;
  assign esc_dec_lsize = esc.dec_lsize;
  assign esc_esc_enable = esc.esc_enable;
  assign esc_esc_valid = esc.esc_valid;
  assign esc_esc_metric = esc.esc_metric;
  assign esc_dec_al = esc.dec_al;
  assign esc_esc_threshold = esc.esc_threshold;
  assign esc_esc_threshold_l4 = esc.esc_threshold_l4;
  assign esc.job_lsize = esc_job_lsize;
  assign esc.escalate = esc_escalate;

  assign pwr_sched_busy = pwr.sched_busy;
  assign pwr.hold = pwr_hold;

  assign llr.written = llr_written;

  atl_sched #(
      .CAND_MAX(CAND_MAX)
  ) u_sched (
      .clk    (clk),
      .rst_n  (rst_n),
      .slot   (slot),
      .axi    (axi),
      .job    (job),
      .dec    (dec),
      .res    (res),
      .evt    (evt),
      .esc    (esc),
      .pwr    (pwr),
      .llr    (llr),
      .drained(drained)
  );
endmodule

// REGISTERS
module atl_regs_syn
  import atl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [  ApbAddrWidth-1:0] paddr,
    input  logic                      psel,
    input  logic                      penable,
    input  logic                      pwrite,
    input  logic [  ApbDataWidth-1:0] pwdata,
    input  logic [ApbDataWidth/8-1:0] pstrb,
    input  logic [               2:0] pprot,
    output logic [  ApbDataWidth-1:0] prdata,
    output logic                      pready,
    output logic                      pslverr,

    output logic                   slot_start,
    output logic                   slot_start_ctx,
    output logic                   slot_start_half,
    output slot_ctx_t [CtxNum-1:0] slot_ctx,
    input  logic      [CtxNum-1:0] slot_ctx_busy,
    input  logic      [       1:0] slot_half_sealed,
    input  logic                   slot_release_valid,
    input  logic                   slot_release_ctx,

    input logic evt_stream_err,
    input logic evt_desc_err,
    input logic evt_invalid,
    input logic evt_llr_missing,
    input logic [CtxNum-1:0] evt_budget,
    input logic evt_slot_done,
    input logic evt_escalated,
    input logic evt_dci_found,
    input logic evt_pbch_found,
    input logic evt_uci_found,
    input logic evt_result_err,
    input logic evt_fifo_overflow,

    output logic                                stat_pop,
    input  status_word_t                        stat_data,
    input  logic                                stat_empty,
    input  logic         [StatusLevelWidth-1:0] stat_level,

    input  logic core_busy,
    input  logic stopped,
    output logic policy_deny,
    output logic start_waiting,
    output logic irq
);

  atl_apb_if apb ();
  atl_slot_if slot ();
  atl_evt_if evt ();
  atl_stat_if stat ();

  assign apb.paddr = paddr;
  assign apb.psel = psel;
  assign apb.penable = penable;
  assign apb.pwrite = pwrite;
  assign apb.pwdata = pwdata;
  assign apb.pstrb = pstrb;
  assign apb.pprot = pprot;
  assign prdata = apb.prdata;
  assign pready = apb.pready;
  assign pslverr = apb.pslverr;

  assign slot_start = slot.start;
  assign slot_start_ctx = slot.start_ctx;
  assign slot_start_half = slot.start_half;
  assign slot_ctx = slot.ctx;
  assign slot.ctx_busy = slot_ctx_busy;
  assign slot.half_sealed = slot_half_sealed;
  assign slot.release_valid = slot_release_valid;
  assign slot.release_ctx = slot_release_ctx;

  assign evt.stream_err = evt_stream_err;
  assign evt.desc_err = evt_desc_err;
  assign evt.invalid = evt_invalid;
  assign evt.llr_missing = evt_llr_missing;
  assign evt.budget = evt_budget;
  assign evt.slot_done = evt_slot_done;
  assign evt.escalated = evt_escalated;
  assign evt.dci_found = evt_dci_found;
  assign evt.pbch_found = evt_pbch_found;
  assign evt.uci_found = evt_uci_found;
  assign evt.result_err = evt_result_err;
  assign evt.fifo_overflow = evt_fifo_overflow;

  assign stat_pop = stat.pop;
  assign stat.data = stat_data;
  assign stat.empty = stat_empty;
  assign stat.level = stat_level;

  atl_regs u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .apb          (apb),
      .slot         (slot),
      .evt          (evt),
      .stat         (stat),
      .core_busy    (core_busy),
      .stopped      (stopped),
      .policy_deny  (policy_deny),
      .start_waiting(start_waiting),
      .irq          (irq)
  );
endmodule

// RESULT WRITER
module atl_out_syn
  import atl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                            res_valid,
    output logic                            res_ready,
    input  logic         [AxiAddrWidth-1:0] res_addr,
    input  payload_t                        res_payload,
    input  record_tail_t                    res_tail,
    input  cell_id_t                        res_cell_id,
    input  logic                            res_lmax64,
    output logic                            res_idle,

    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [  AxiIdWidth-1:0] m_axi_awid,
    output logic [AxiAddrWidth-1:0] m_axi_awaddr,
    output logic [             7:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic [             3:0] m_axi_awcache,
    output logic [             2:0] m_axi_awprot,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    output logic [AxiDataWidth-1:0] m_axi_wdata,
    output logic [AxiStrbWidth-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,
    input  logic [  AxiIdWidth-1:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp,

    input  logic                                stat_pop,
    output status_word_t                        stat_data,
    output logic                                stat_empty,
    output logic         [StatusLevelWidth-1:0] stat_level,

    output logic evt_dci_found,
    output logic evt_pbch_found,
    output logic evt_uci_found,
    output logic evt_result_err,
    output logic evt_fifo_overflow,

    output logic out_busy
);

  atl_res_if res ();
  atl_axi_wr_if axi ();
  atl_stat_if stat ();
  atl_evt_if evt ();
  atl_pwr_if pwr ();

  assign res.valid = res_valid;
  assign res_ready = res.ready;
  assign res.addr = res_addr;
  assign res.payload = res_payload;
  assign res.tail = res_tail;
  assign res.cell_id = res_cell_id;
  assign res.lmax64 = res_lmax64;
  assign res_idle = res.idle;

  assign m_axi_awvalid = axi.awvalid;
  assign axi.awready = m_axi_awready;
  assign m_axi_awid = axi.awid;
  assign m_axi_awaddr = axi.awaddr;
  assign m_axi_awlen = axi.awlen;
  assign m_axi_awsize = axi.awsize;
  assign m_axi_awburst = axi.awburst;
  assign m_axi_awcache = axi.awcache;
  assign m_axi_awprot = axi.awprot;
  assign m_axi_wvalid = axi.wvalid;
  assign axi.wready = m_axi_wready;
  assign m_axi_wdata = axi.wdata;
  assign m_axi_wstrb = axi.wstrb;
  assign m_axi_wlast = axi.wlast;
  assign axi.bvalid = m_axi_bvalid;
  assign m_axi_bready = axi.bready;
  assign axi.bid = m_axi_bid;
  assign axi.bresp = m_axi_bresp;

  assign stat.pop = stat_pop;
  assign stat_data = stat.data;
  assign stat_empty = stat.empty;
  assign stat_level = stat.level;

  assign evt_dci_found = evt.dci_found;
  assign evt_pbch_found = evt.pbch_found;
  assign evt_uci_found = evt.uci_found;
  assign evt_result_err = evt.result_err;
  assign evt_fifo_overflow = evt.fifo_overflow;

  assign out_busy = pwr.out_busy;

  atl_out u_out (
      .clk  (clk),
      .rst_n(rst_n),
      .res  (res),
      .axi  (axi),
      .stat (stat),
      .evt  (evt),
      .pwr  (pwr)
  );
endmodule

// LLR STORE
module atl_llrbuf_syn
  import atl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                     s_axis_tvalid,
    output logic                     s_axis_tready,
    input  logic [ AxiDataWidth-1:0] s_axis_tdata,
    input  logic [ AxiStrbWidth-1:0] s_axis_tkeep,
    input  logic                     s_axis_tlast,
    input  logic [AxisUserWidth-1:0] s_axis_tuser,

    input  logic       slot_start,
    input  logic       slot_start_half,
    input  logic       slot_release_valid,
    input  logic       slot_release_half,
    output logic [1:0] slot_half_sealed,

    input  logic                             rd_req,
    input  logic                             rd_half,
    input  store_addr_t                      rd_addr,
    output logic                             rd_rvalid,
    output reg_word_t                        rd_rdata,
    output logic        [1:0][StoreCces-1:0] rd_written,

    output logic evt_stream_err,

    output logic llrbuf_busy,
    input  logic hold
);

  atl_axis_if axis ();
  atl_slot_if slot ();
  atl_llr_rd_if rd ();
  atl_evt_if evt ();
  atl_pwr_if pwr ();

  assign axis.tvalid = s_axis_tvalid;
  assign s_axis_tready = axis.tready;
  assign axis.tdata = s_axis_tdata;
  assign axis.tkeep = s_axis_tkeep;
  assign axis.tlast = s_axis_tlast;
  assign axis.tuser = s_axis_tuser;

  assign slot.start = slot_start;
  assign slot.start_half = slot_start_half;
  assign slot.release_valid = slot_release_valid;
  assign slot.release_half = slot_release_half;
  assign slot_half_sealed = slot.half_sealed;

  assign rd.req = rd_req;
  assign rd.half = rd_half;
  assign rd.addr = rd_addr;
  assign rd_rvalid = rd.rvalid;
  assign rd_rdata = rd.rdata;
  assign rd_written = rd.written;

  assign evt_stream_err = evt.stream_err;

  assign llrbuf_busy = pwr.llrbuf_busy;
  assign pwr.hold = hold;

  atl_llrbuf u_llrbuf (
      .clk  (clk),
      .rst_n(rst_n),
      .axis (axis),
      .slot (slot),
      .rd   (rd),
      .evt  (evt),
      .pwr  (pwr)
  );
endmodule

// POWER UNIT
// The run also holds the gates of atl_top that form the unit's slot-pending and drained inputs.
// The clock gates stay in atl_top.
module atl_pwr_syn
  import atl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic llrbuf_busy,
    input logic sched_busy,
    input logic rrec_busy,
    input logic cons_busy,
    input logic core_busy,
    input logic out_busy,
    input logic [LMax-1:0] core_live,
    input logic s_axis_tvalid,
    input logic psel,
    input logic [CtxNum-1:0] slot_ctx_busy,
    input logic start_waiting,
    input logic sched_drained,
    input logic res_idle,
    input logic policy_deny,

    output logic llrbuf_en,
    output logic sched_en,
    output logic rrec_en,
    output logic cons_en,
    output logic core_en,
    output logic out_en,
    output logic [LMax-1:0] path_en,
    output logic hold,
    output logic cache_invalidate,
    output logic stopped,

    input lsize_e esc_ss_lsize,
    input logic esc_starts_at_2,
    input lsize_e esc_dec_lsize,
    input al_e esc_dec_al,
    input logic esc_esc_enable,
    input logic esc_esc_valid,
    input metric_t esc_esc_metric,
    input metric_t [AlNum-1:0] esc_esc_threshold,
    input metric_t [AlNum-1:0] esc_esc_threshold_l4,
    output lsize_e esc_job_lsize,
    output logic esc_escalate,

    input  logic qreq_n,
    output logic qaccept_n,
    output logic qdeny,
    output logic qactive
);

  atl_pwr_if pwr ();
  atl_esc_if esc ();

  assign pwr.llrbuf_busy = llrbuf_busy;
  assign pwr.sched_busy = sched_busy;
  assign pwr.rrec_busy = rrec_busy;
  assign pwr.cons_busy = cons_busy;
  assign pwr.core_busy = core_busy;
  assign pwr.out_busy = out_busy;
  assign pwr.core_live = core_live;
  assign pwr.stream_valid = s_axis_tvalid;
  assign pwr.apb_sel = psel;
  assign pwr.start_waiting = start_waiting;
  assign pwr.policy_deny = policy_deny;

  // Gates of atl_top
  assign pwr.slot_pending = |slot_ctx_busy;
  assign pwr.drained = sched_drained && res_idle && !rrec_busy && !cons_busy;

  assign llrbuf_en = pwr.llrbuf_en;
  assign sched_en = pwr.sched_en;
  assign rrec_en = pwr.rrec_en;
  assign cons_en = pwr.cons_en;
  assign core_en = pwr.core_en;
  assign out_en = pwr.out_en;
  assign path_en = pwr.path_en;
  assign hold = pwr.hold;
  assign cache_invalidate = pwr.cache_invalidate;
  assign stopped = pwr.stopped;

  assign esc.ss_lsize = esc_ss_lsize;
  assign esc.starts_at_2 = esc_starts_at_2;
  assign esc.dec_lsize = esc_dec_lsize;
  assign esc.dec_al = esc_dec_al;
  assign esc.esc_enable = esc_esc_enable;
  assign esc.esc_valid = esc_esc_valid;
  assign esc.esc_metric = esc_esc_metric;
  assign esc.esc_threshold = esc_esc_threshold;
  assign esc.esc_threshold_l4 = esc_esc_threshold_l4;
  assign esc_job_lsize = esc.job_lsize;
  assign esc_escalate = esc.escalate;

  atl_pwr u_pwr (
      .clk(clk),
      .rst_n(rst_n),
      .pwr(pwr),
      .esc(esc),
      .qreq_n(qreq_n),
      .qaccept_n(qaccept_n),
      .qdeny(qdeny),
      .qactive(qactive)
  );
endmodule
