[options]
mode bmc
depth 140

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DQD_FV_FILL --blackboxed-module qd_rply_rb --blackboxed-module qd_rply_rx qd_pkg.sv qd_secded_pkg.sv qd_secded_enc.sv qd_secded_dec.sv qd_ram_pkg.sv qd_ram_1p.sv qd_ram_1p_copy.sv fakeram7_64x256.sv fakeram7_256x256.sv fakeram7_128x64.sv qd_rply_rb.sv qd_rply_rx.sv qd_rply.sv qd_rply_fv.sv --top qd_rply_fv
cutpoint -blackbox
prep -top qd_rply_fv

[files]
rtl/pkg/qd_pkg.sv
rtl/prim/qd_secded_pkg.sv
rtl/prim/qd_secded_enc.sv
rtl/prim/qd_secded_dec.sv
rtl/prim/qd_ram_pkg.sv
rtl/prim/qd_ram_1p.sv
rtl/prim/qd_ram_1p_copy.sv
rtl/models/fakeram7_64x256.sv
rtl/models/fakeram7_256x256.sv
rtl/models/fakeram7_128x64.sv
rtl/link/qd_rply_rb.sv
rtl/link/qd_rply_rx.sv
rtl/link/qd_rply.sv
formal/qd_rply_fv.sv
