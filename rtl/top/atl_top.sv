// Antlia-SCL PDCCH blind decoder, top level.
module atl_top
  import atl_pkg::*;
#(
    parameter int unsigned L_MAX = 8,
    parameter int unsigned N_MAX = 512
) (
    input logic clk,
    input logic rst_n,

    // APB4 completer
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

    // LLR stream
    input  logic                     s_axis_tvalid,
    output logic                     s_axis_tready,
    input  logic [ AxiDataWidth-1:0] s_axis_tdata,
    input  logic [ AxiStrbWidth-1:0] s_axis_tkeep,
    input  logic                     s_axis_tlast,
    input  logic [AxisUserWidth-1:0] s_axis_tuser,

    // AXI4 write address
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [  AxiIdWidth-1:0] m_axi_awid,
    output logic [AxiAddrWidth-1:0] m_axi_awaddr,
    output logic [             7:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic [             3:0] m_axi_awcache,
    output logic [             2:0] m_axi_awprot,

    // AXI4 write data
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    output logic [AxiDataWidth-1:0] m_axi_wdata,
    output logic [AxiStrbWidth-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,

    // AXI4 write response
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  logic [AxiIdWidth-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,

    // AXI4 read address
    output logic                    m_axi_arvalid,
    input  logic                    m_axi_arready,
    output logic [  AxiIdWidth-1:0] m_axi_arid,
    output logic [AxiAddrWidth-1:0] m_axi_araddr,
    output logic [             7:0] m_axi_arlen,
    output logic [             2:0] m_axi_arsize,
    output logic [             1:0] m_axi_arburst,
    output logic [             3:0] m_axi_arcache,
    output logic [             2:0] m_axi_arprot,

    // AXI4 read data
    input  logic                    m_axi_rvalid,
    output logic                    m_axi_rready,
    input  logic [  AxiIdWidth-1:0] m_axi_rid,
    input  logic [AxiDataWidth-1:0] m_axi_rdata,
    input  logic [             1:0] m_axi_rresp,
    input  logic                    m_axi_rlast,

    output logic irq,

    // Q-channel
    input  logic qreq_n,
    output logic qaccept_n,
    output logic qdeny,
    output logic qactive
);

  // INTERFACES
  atl_apb_if apb_bus ();
  atl_axis_if axis_bus ();
  atl_axi_rd_if axi_rd_bus ();
  atl_axi_wr_if axi_wr_bus ();
  atl_slot_if slot_bus ();
  atl_evt_if evt_bus ();
  atl_stat_if stat_bus ();
  atl_llr_rd_if llr_bus ();
  atl_job_if job_bus ();
  atl_chan_rd_if chan_bus ();
  atl_cons_rd_if cons_bus ();
  atl_dec_if dec_bus ();
  atl_res_if res_bus ();
  atl_esc_if esc_bus ();
  atl_pwr_if pwr_bus ();

  // APB PORTS
  assign apb_bus.paddr = paddr;
  assign apb_bus.psel = psel;
  assign apb_bus.penable = penable;
  assign apb_bus.pwrite = pwrite;
  assign apb_bus.pwdata = pwdata;
  assign apb_bus.pstrb = pstrb;
  assign apb_bus.pprot = pprot;
  assign prdata = apb_bus.prdata;
  assign pready = apb_bus.pready;
  assign pslverr = apb_bus.pslverr;

  // STREAM PORTS
  assign axis_bus.tvalid = s_axis_tvalid;
  assign axis_bus.tdata = s_axis_tdata;
  assign axis_bus.tkeep = s_axis_tkeep;
  assign axis_bus.tlast = s_axis_tlast;
  assign axis_bus.tuser = s_axis_tuser;
  assign s_axis_tready = axis_bus.tready;

  // AXI WRITE PORTS
  assign m_axi_awvalid = axi_wr_bus.awvalid;
  assign axi_wr_bus.awready = m_axi_awready;
  assign m_axi_awid = axi_wr_bus.awid;
  assign m_axi_awaddr = axi_wr_bus.awaddr;
  assign m_axi_awlen = axi_wr_bus.awlen;
  assign m_axi_awsize = axi_wr_bus.awsize;
  assign m_axi_awburst = axi_wr_bus.awburst;
  assign m_axi_awcache = axi_wr_bus.awcache;
  assign m_axi_awprot = axi_wr_bus.awprot;
  assign m_axi_wvalid = axi_wr_bus.wvalid;
  assign axi_wr_bus.wready = m_axi_wready;
  assign m_axi_wdata = axi_wr_bus.wdata;
  assign m_axi_wstrb = axi_wr_bus.wstrb;
  assign m_axi_wlast = axi_wr_bus.wlast;
  assign axi_wr_bus.bvalid = m_axi_bvalid;
  assign m_axi_bready = axi_wr_bus.bready;
  assign axi_wr_bus.bid = m_axi_bid;
  assign axi_wr_bus.bresp = m_axi_bresp;

  // AXI READ PORTS
  assign m_axi_arvalid = axi_rd_bus.arvalid;
  assign axi_rd_bus.arready = m_axi_arready;
  assign m_axi_arid = axi_rd_bus.arid;
  assign m_axi_araddr = axi_rd_bus.araddr;
  assign m_axi_arlen = axi_rd_bus.arlen;
  assign m_axi_arsize = axi_rd_bus.arsize;
  assign m_axi_arburst = axi_rd_bus.arburst;
  assign m_axi_arcache = axi_rd_bus.arcache;
  assign m_axi_arprot = axi_rd_bus.arprot;
  assign axi_rd_bus.rvalid = m_axi_rvalid;
  assign m_axi_rready = axi_rd_bus.rready;
  assign axi_rd_bus.rid = m_axi_rid;
  assign axi_rd_bus.rdata = m_axi_rdata;
  assign axi_rd_bus.rresp = m_axi_rresp;
  assign axi_rd_bus.rlast = m_axi_rlast;

  // POWER UNIT INPUTS
  logic policy_deny;
  logic sched_drained;

  assign pwr_bus.rrec_busy = job_bus.rrec_busy;
  assign pwr_bus.cons_busy = job_bus.cons_busy;
  assign pwr_bus.stream_valid = s_axis_tvalid;
  assign pwr_bus.apb_sel = psel;
  assign pwr_bus.slot_pending = |slot_bus.ctx_busy;
  // The scheduler alone sees a prepared job, a pending record and an outstanding fetch. The
  // other idle flags are joined here, so no input of the scheduler reaches its drained output.
  assign pwr_bus.drained = sched_drained && res_bus.idle && !job_bus.rrec_busy &&
      !job_bus.cons_busy;
  assign pwr_bus.policy_deny = policy_deny;

  // UNIT CLOCKS
  logic llrbuf_clk;
  logic sched_clk;
  logic rrec_clk;
  logic cons_clk;
  logic core_clk;
  logic out_clk;

  atl_clkgate u_llrbuf_gate (
      .clk(clk),
      .en(pwr_bus.llrbuf_en),
      .test_en(1'b0),
      .gclk(llrbuf_clk)
  );

  atl_clkgate u_sched_gate (
      .clk(clk),
      .en(pwr_bus.sched_en),
      .test_en(1'b0),
      .gclk(sched_clk)
  );

  atl_clkgate u_rrec_gate (
      .clk(clk),
      .en(pwr_bus.rrec_en),
      .test_en(1'b0),
      .gclk(rrec_clk)
  );

  atl_clkgate u_cons_gate (
      .clk(clk),
      .en(pwr_bus.cons_en),
      .test_en(1'b0),
      .gclk(cons_clk)
  );

  atl_clkgate u_core_gate (
      .clk(clk),
      .en(pwr_bus.core_en),
      .test_en(1'b0),
      .gclk(core_clk)
  );

  atl_clkgate u_out_gate (
      .clk(clk),
      .en(pwr_bus.out_en),
      .test_en(1'b0),
      .gclk(out_clk)
  );

  // UNITS
  atl_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .apb(apb_bus),
      .slot(slot_bus),
      .evt(evt_bus),
      .stat(stat_bus),
      .core_busy(pwr_bus.core_busy),
      .stopped(pwr_bus.stopped),
      .policy_deny(policy_deny),
      .start_waiting(pwr_bus.start_waiting),
      .irq(irq)
  );

  atl_llrbuf u_llrbuf (
      .clk(llrbuf_clk),
      .rst_n(rst_n),
      .axis(axis_bus),
      .slot(slot_bus),
      .rd(llr_bus),
      .evt(evt_bus),
      .pwr(pwr_bus)
  );

  atl_sched u_sched (
      .clk(sched_clk),
      .rst_n(rst_n),
      .slot(slot_bus),
      .axi(axi_rd_bus),
      .job(job_bus),
      .dec(dec_bus),
      .res(res_bus),
      .evt(evt_bus),
      .esc(esc_bus),
      .pwr(pwr_bus),
      .llr(llr_bus),
      .drained(sched_drained)
  );

  atl_rrec #(
      .N_MAX(N_MAX)
  ) u_rrec (
      .clk  (rrec_clk),
      .rst_n(rst_n),
      .job  (job_bus),
      .slot (slot_bus),
      .llr  (llr_bus),
      .chan (chan_bus)
  );

  atl_cons u_cons (
      .clk(cons_clk),
      .rst_n(rst_n),
      .job(job_bus),
      .rd(cons_bus),
      .invalidate(pwr_bus.cache_invalidate)
  );

  atl_core #(
      .L_MAX(L_MAX),
      .N_MAX(N_MAX)
  ) u_core (
      .clk(core_clk),
      .rst_n(rst_n),
      .dec(dec_bus),
      .chan(chan_bus),
      .cons_frozen(cons_bus),
      .cons_pi(cons_bus),
      .pwr(pwr_bus)
  );

  atl_out u_out (
      .clk  (out_clk),
      .rst_n(rst_n),
      .res  (res_bus),
      .axi  (axi_wr_bus),
      .stat (stat_bus),
      .evt  (evt_bus),
      .pwr  (pwr_bus)
  );

  atl_pwr u_pwr (
      .clk(clk),
      .rst_n(rst_n),
      .pwr(pwr_bus),
      .esc(esc_bus),
      .qreq_n(qreq_n),
      .qaccept_n(qaccept_n),
      .qdeny(qdeny),
      .qactive(qactive)
  );

endmodule
