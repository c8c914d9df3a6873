rtl/pkg/qd_pkg.sv
rtl/prim/qd_secded_pkg.sv
rtl/proto/qd_cport_pkg.sv
rtl/models/fakeram7_64x256.sv
rtl/models/fakeram7_256x256.sv
rtl/models/fakeram7_128x64.sv
rtl/models/fakeregfile_128x64.sv
rtl/models/fakeregfile_64x64.sv
rtl/prim/qd_rst_sync.sv
rtl/prim/qd_fifo.sv
rtl/prim/qd_fifo_2w.sv
rtl/prim/qd_ram_1p.sv
rtl/prim/qd_ram_1r1w.sv
rtl/prim/qd_rqueue.sv
rtl/prim/qd_secded_enc.sv
rtl/prim/qd_secded_dec.sv
rtl/link/qd_crc.sv
rtl/link/qd_crd.sv
rtl/link/qd_lsm_phy.sv
rtl/link/qd_lsm_sb.sv
rtl/link/qd_lsm_lp.sv
rtl/link/qd_lsm.sv
rtl/link/qd_rply_rb.sv
rtl/link/qd_rply_rx.sv
rtl/link/qd_rply.sv
rtl/link/qd_rxup_dec.sv
rtl/link/qd_rxup.sv
rtl/link/qd_txpk_arb.sv
rtl/link/qd_txpk_fit.sv
rtl/link/qd_txpk_img.sv
rtl/link/qd_txpk.sv
rtl/proto/qd_cport_pick.sv
rtl/proto/qd_cport_merge.sv
rtl/proto/qd_cport_host.sv
rtl/proto/qd_cport_home.sv
rtl/proto/qd_cport.sv
rtl/regs/qd_flt.sv
rtl/top/qd_top.sv
