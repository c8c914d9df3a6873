rtl/pkg/qd_pkg.sv
rtl/pkg/qd_tag_pkg.sv
rtl/prim/qd_secded_pkg.sv
rtl/tag/qd_tagc_pkg.sv
rtl/models/fakeregfile_64x64.sv
rtl/prim/qd_secded_enc.sv
rtl/prim/qd_secded_dec.sv
rtl/prim/qd_fifo.sv
rtl/prim/qd_fifo_2w.sv
rtl/prim/qd_ram_1r1w.sv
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
dv/chk/qd_tagc_chk.sv
dv/chk/qd_tagc_dmg_chk.sv
dv/chk/qd_tagc_rpt_chk.sv
dv/unit/tagc/qd_tagc_tb.sv
