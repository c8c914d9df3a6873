[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL qd_pkg.sv qd_txq.sv qd_txq_fv.sv --top qd_txq_fv -G LATE_CHECK=0
prep -top qd_txq_fv
memory_map

[files]
rtl/pkg/qd_pkg.sv
rtl/prim/qd_txq.sv
formal/qd_txq_fv.sv
