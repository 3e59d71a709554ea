// Decoder core: SC controller, partial sums, path manager and CRC unit.
module atl_core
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
    atl_cons_rd_if.pi_rd cons_pi,
    atl_pwr_if.core pwr
);

  atl_leaf_if leaf_bus ();
  atl_surv_if surv_bus ();
  atl_metric_if metric_bus ();
  atl_crc_ctl_if crc_bus ();
  atl_psum_if psum_bus ();

  atl_sc #(
      .L_MAX(L_MAX),
      .N_MAX(N_MAX)
  ) u_sc (
      .clk        (clk),
      .rst_n      (rst_n),
      .dec        (dec),
      .chan       (chan),
      .cons_frozen(cons_frozen),
      .pwr        (pwr),
      .leaf       (leaf_bus),
      .surv       (surv_bus),
      .crc        (crc_bus),
      .ps         (psum_bus)
  );

  atl_psum #(
      .L_MAX(L_MAX),
      .N_MAX(N_MAX)
  ) u_psum (
      .clk  (clk),
      .rst_n(rst_n),
      .ps   (psum_bus),
      .surv (surv_bus)
  );

  atl_path #(
      .L_MAX(L_MAX)
  ) u_path (
      .clk   (clk),
      .rst_n (rst_n),
      .leaf  (leaf_bus),
      .surv  (surv_bus),
      .metric(metric_bus)
  );

  assign crc_bus.pbch = dec.pbch;
  assign crc_bus.uci  = dec.uci;

  atl_crc #(
      .L_MAX(L_MAX)
  ) u_crc (
      .clk   (clk),
      .rst_n (rst_n),
      .ctl   (crc_bus),
      .surv  (surv_bus),
      .metric(metric_bus),
      .pi    (cons_pi)
  );

endmodule
