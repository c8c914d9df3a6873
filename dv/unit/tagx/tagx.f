rtl/pkg/qd_pkg.sv
rtl/pkg/qd_tag_pkg.sv
rtl/tag/qd_tagx_pkg.sv
rtl/models/fakeregfile_64x64.sv
rtl/prim/qd_ram_1r1w.sv
rtl/prim/qd_ram_1r1w_copy.sv
rtl/prim/qd_fifo_2w.sv
rtl/prim/qd_rqueue.sv
rtl/proto/qd_cport_merge.sv
rtl/tag/qd_tagx_pick.sv
rtl/tag/qd_tagx_issue.sv
rtl/tag/qd_tagx_trk_res.sv
rtl/tag/qd_tagx_trk.sv
rtl/tag/qd_tagx_rdat.sv
rtl/tag/qd_tagx.sv
dv/chk/qd_fifo_2w_chk.sv
dv/chk/qd_rqueue_chk.sv
dv/chk/qd_ram_1r1w_chk.sv
dv/chk/qd_ram_1r1w_copy_chk.sv
dv/chk/qd_fifo_chk.sv
dv/chk/qd_ram_1p_chk.sv
dv/chk/qd_ram_1p_copy_chk.sv
dv/chk/qd_prim_bind.sv
dv/chk/qd_tagx_chk.sv
dv/chk/qd_tagx_trk_order_chk.sv
dv/unit/tagx/qd_tagx_tb_pkg.sv
dv/unit/tagx/qd_tagx_tb.sv
