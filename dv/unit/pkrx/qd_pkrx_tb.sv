// Packer and unpacker pair

module qd_pkrx_tb
  import qd_pkg::*;
#(
    parameter logic AXI_STR_EN = 1'b1
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  lsm_tx_adv,
    input  logic                                  lsm_pk_flush,
    input  logic      [PROTOS-1:0][ WEIGHT_W-1:0] cfg_weight_proto,
    input  logic      [C_SRCS-1:0][ WEIGHT_W-1:0] cfg_weight_coh,
    input  logic      [  SRCS-1:0][FIT_VIEWS-1:0] src_pk_valid,
    input  qd_txfit_t [  SRCS-1:0][FIT_VIEWS-1:0] src_pk_fit,
    input  qd_txmsg_t [  SRCS-1:0][          1:0] src_pk_msg,
    output logic      [  SRCS-1:0][          1:0] pk_src_pop,
    input  logic      [ POOLS-1:0][  AVAIL_W-1:0] crd_pk_avail,
    output logic      [ POOLS-1:0][  DEBIT_W-1:0] pk_crd_debit,
    input  logic      [ POOLS-1:0][    RET_W-1:0] crd_pk_ret,
    input  logic                                  crd_pk_ret_pending,
    output logic                                  pk_crd_ret_taken,
    input  logic                                  rp_pk_plan_s1,
    input  logic                                  rp_pk_grant_s1,
    output logic                                  pk_rp_valid_s3,
    output logic                                  pk_rp_half1_s3,
    output logic      [HALF_W-1:0]                pk_rp_data_s3,
    input  logic                                  lsm_up_valid_r1,
    input  logic                                  lsm_up_half1_r1,
    input  logic      [HALF_W-1:0]                lsm_up_data_r1,
    input  logic                                  rp_up_done_r3,
    input  logic                                  rp_up_accept_r3,
    input  logic                                  lsm_up_flush,
    output logic      [ POOLS-1:0][          1:0] up_rx_valid,
    output qd_rxent_t [ POOLS-1:0][          1:0] up_rx_ent,
    output logic      [ POOLS-1:0][          1:0] up_rx_commit,
    output logic                                  up_crd_ret_valid,
    output logic      [ POOLS-1:0][    RET_W-1:0] up_crd_ret,
    output logic      [ POOLS-1:0]                up_crd_partial,
    output logic                                  up_lsm_bad_encoding
);

  qd_txpk u_txpk (
      .clk               (clk),
      .rst_n             (rst_n),
      .lsm_tx_adv        (lsm_tx_adv),
      .lsm_pk_flush      (lsm_pk_flush),
      .cfg_weight_proto  (cfg_weight_proto),
      .cfg_weight_coh    (cfg_weight_coh),
      .src_pk_valid      (src_pk_valid),
      .src_pk_fit        (src_pk_fit),
      .src_pk_msg        (src_pk_msg),
      .pk_src_pop        (pk_src_pop),
      .crd_pk_avail      (crd_pk_avail),
      .pk_crd_debit      (pk_crd_debit),
      .crd_pk_ret        (crd_pk_ret),
      .crd_pk_ret_pending(crd_pk_ret_pending),
      .pk_crd_ret_taken  (pk_crd_ret_taken),
      .pk_crd_held       (),
      .rp_pk_plan_s1     (rp_pk_plan_s1),
      .rp_pk_grant_s1    (rp_pk_grant_s1),
      .pk_rp_valid_s3    (pk_rp_valid_s3),
      .pk_rp_half1_s3    (pk_rp_half1_s3),
      .pk_rp_data_s3     (pk_rp_data_s3)
  );

  qd_rxup #(
      .AXI_STR_EN(AXI_STR_EN)
  ) u_rxup (
      .clk                (clk),
      .rst_n              (rst_n),
      .lsm_up_valid_r1    (lsm_up_valid_r1),
      .lsm_up_half1_r1    (lsm_up_half1_r1),
      .lsm_up_data_r1     (lsm_up_data_r1),
      .rp_up_done_r3      (rp_up_done_r3),
      .rp_up_accept_r3    (rp_up_accept_r3),
      .lsm_up_flush       (lsm_up_flush),
      .up_rx_valid        (up_rx_valid),
      .up_rx_ent          (up_rx_ent),
      .up_rx_commit       (up_rx_commit),
      .up_crd_ret_valid   (up_crd_ret_valid),
      .up_crd_ret         (up_crd_ret),
      .up_crd_partial     (up_crd_partial),
      .up_lsm_bad_encoding(up_lsm_bad_encoding)
  );

endmodule
