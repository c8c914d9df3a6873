[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -DFORMAL qd_pkg.sv qd_crd.sv qd_crd_fv.sv --top qd_crd_fv
prep -top qd_crd_fv

[files]
rtl/pkg/qd_pkg.sv
rtl/link/qd_crd.sv
formal/qd_crd_fv.sv
