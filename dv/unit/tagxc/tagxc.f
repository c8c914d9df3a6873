rtl/pkg/qd_pkg.sv
rtl/pkg/qd_tag_pkg.sv
rtl/tag/qd_tagx_pkg.sv
rtl/prim/qd_secded_pkg.sv
rtl/tag/qd_tagc_pkg.sv
rtl/models/fakeram7_64x256.sv
rtl/models/fakeram7_256x256.sv
rtl/models/fakeram7_128x64.sv
rtl/models/fakeregfile_64x64.sv
rtl/prim/qd_fifo.sv
rtl/prim/qd_fifo_2w.sv
rtl/prim/qd_ram_pkg.sv
rtl/prim/qd_ram_1p.sv
rtl/prim/qd_ram_1r1w.sv
rtl/prim/qd_ram_1r1w_copy.sv
rtl/prim/qd_rqueue.sv
rtl/prim/qd_secded_enc.sv
rtl/prim/qd_secded_dec.sv
rtl/proto/qd_cport_merge.sv
rtl/tag/qd_tagx_pick.sv
rtl/tag/qd_tagx_issue.sv
rtl/tag/qd_tagx_trk_res.sv
rtl/tag/qd_tagx_trk.sv
rtl/tag/qd_tagx_rdat.sv
rtl/tag/qd_tagx.sv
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
dv/chk/qd_fifo_chk.sv
dv/chk/qd_fifo_2w_chk.sv
dv/chk/qd_rqueue_chk.sv
dv/chk/qd_ram_1p_chk.sv
dv/chk/qd_ram_1p_copy_chk.sv
dv/chk/qd_ram_1r1w_chk.sv
dv/chk/qd_ram_1r1w_copy_chk.sv
dv/chk/qd_prim_bind.sv
dv/chk/qd_tagx_chk.sv
dv/chk/qd_tagc_chk.sv
dv/chk/qd_tagc_dmg_chk.sv
dv/chk/qd_tagc_rpt_chk.sv
dv/unit/tagx/qd_tagx_tb_pkg.sv
dv/unit/tagx/qd_tagx_tb.sv
dv/unit/tagxc/qd_tagx_tb_cache.sv
