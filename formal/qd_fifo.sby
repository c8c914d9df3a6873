[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL qd_pkg.sv qd_fifo.sv qd_order_watch_fv.sv qd_fifo_fv.sv --top qd_fifo_fv
prep -top qd_fifo_fv
memory_map

[files]
rtl/pkg/qd_pkg.sv
rtl/prim/qd_fifo.sv
formal/qd_order_watch_fv.sv
formal/qd_fifo_fv.sv
