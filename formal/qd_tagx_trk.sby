[options]
mode bmc
depth 6

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --blackboxed-module qd_ram_1r1w --blackboxed-module qd_ram_1r1w_copy qd_pkg.sv qd_tag_pkg.sv qd_tagx_pkg.sv fakeregfile_64x64.sv qd_ram_1r1w.sv qd_ram_1r1w_copy.sv qd_tagx_pick.sv qd_tagx_issue.sv qd_tagx_trk_res.sv qd_tagx_trk.sv qd_tagx_trk_fv.sv --top qd_tagx_trk_fv
cutpoint -blackbox
prep -top qd_tagx_trk_fv

[files]
rtl/pkg/qd_pkg.sv
rtl/pkg/qd_tag_pkg.sv
rtl/tag/qd_tagx_pkg.sv
rtl/models/fakeregfile_64x64.sv
rtl/prim/qd_ram_1r1w.sv
rtl/prim/qd_ram_1r1w_copy.sv
rtl/tag/qd_tagx_pick.sv
rtl/tag/qd_tagx_issue.sv
rtl/tag/qd_tagx_trk_res.sv
rtl/tag/qd_tagx_trk.sv
formal/qd_tagx_trk_fv.sv
