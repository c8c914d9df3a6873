rtl/pkg/qd_pkg.sv
rtl/pkg/qd_tag_pkg.sv
rtl/tag/qd_tagx_pkg.sv
rtl/prim/qd_secded_pkg.sv
rtl/proto/qd_cport_pkg.sv
rtl/proto/qd_axib_pkg.sv
rtl/tag/qd_tagc_pkg.sv
rtl/models/fakeram7_64x256.sv
rtl/models/fakeram7_256x256.sv
rtl/models/fakeram7_128x64.sv
rtl/models/fakeregfile_64x64.sv
rtl/prim/qd_rst_sync.sv
rtl/prim/qd_fifo.sv
rtl/prim/qd_fifo_2w.sv
rtl/prim/qd_txq.sv
rtl/prim/qd_ram_pkg.sv
rtl/prim/qd_ram_1p.sv
rtl/prim/qd_ram_1p_copy.sv
rtl/prim/qd_ram_1r1w.sv
rtl/prim/qd_ram_1r1w_copy.sv
rtl/prim/qd_rqueue.sv
rtl/prim/qd_secded_enc.sv
rtl/prim/qd_secded_dec.sv
rtl/link/qd_crc.sv
rtl/link/qd_crd.sv
rtl/link/qd_lsm_phy.sv
rtl/link/qd_lsm_sb.sv
rtl/link/qd_lsm_lp.sv
rtl/link/qd_lsm_round.sv
rtl/link/qd_lsm.sv
rtl/link/qd_rply_rb.sv
rtl/link/qd_rply_rx.sv
rtl/link/qd_rply.sv
rtl/link/qd_rxup_dec.sv
rtl/link/qd_rxup_half.sv
rtl/link/qd_rxup.sv
rtl/link/qd_txpk_pkg.sv
rtl/link/qd_txpk_arb.sv
rtl/link/qd_txpk_fit.sv
rtl/link/qd_txpk_plan.sv
rtl/link/qd_txpk_slot.sv
rtl/link/qd_txpk_line.sv
rtl/link/qd_txpk_ent.sv
rtl/link/qd_txpk_img.sv
rtl/link/qd_txpk.sv
rtl/proto/qd_cport_pick.sv
rtl/proto/qd_cport_merge.sv
rtl/proto/qd_cport_host.sv
rtl/proto/qd_cport_home.sv
rtl/proto/qd_cport.sv
rtl/proto/qd_axib_tab.sv
rtl/proto/qd_axib_rd.sv
rtl/proto/qd_axib_wr.sv
rtl/proto/qd_axib_mgr.sv
rtl/proto/qd_axib.sv
rtl/proto/qd_strm.sv
rtl/tag/qd_tagx_pick.sv
rtl/tag/qd_tagx_issue.sv
rtl/tag/qd_tagx_trk_res.sv
rtl/tag/qd_tagx_trk.sv
rtl/tag/qd_tagx_rdat.sv
rtl/tag/qd_tagx.sv
rtl/regs/qd_flt_ring.sv
rtl/regs/qd_flt_tag.sv
rtl/tag/qd_tagc_dmg.sv
rtl/tag/qd_tagc_rpt.sv
rtl/tag/qd_tagc_rows.sv
rtl/tag/qd_tagc_bank_dir.sv
rtl/tag/qd_tagc_bank_row.sv
rtl/tag/qd_tagc_bank.sv
rtl/tag/qd_tagc_mshr.sv
rtl/tag/qd_tagc_wb.sv
rtl/tag/qd_tagc_wait.sv
rtl/tag/qd_tagc_walk.sv
rtl/tag/qd_tagc.sv
rtl/regs/qd_flt.sv
rtl/top/qd_reset.sv
rtl/top/qd_top.sv
