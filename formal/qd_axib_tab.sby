[options]
mode bmc
depth 7

[engines]
abc bmc3

[script]
read_slang -DFORMAL qd_pkg.sv qd_axib_pkg.sv qd_axib_tab.sv qd_axib_tab_fv.sv --top qd_axib_tab_fv
prep -top qd_axib_tab_fv

[files]
rtl/pkg/qd_pkg.sv
rtl/proto/qd_axib_pkg.sv
rtl/proto/qd_axib_tab.sv
formal/qd_axib_tab_fv.sv
