[options]
mode bmc
depth 9

[engines]
abc bmc3

[script]
read_slang -DFORMAL qd_pkg.sv qd_ram_1r1w.sv qd_ram_1r1w_copy.sv fakeregfile_64x64.sv qd_rqueue.sv qd_order_watch_fv.sv qd_rqueue_fv.sv --top qd_rqueue_fv
prep -top qd_rqueue_fv
memory_map

[files]
rtl/pkg/qd_pkg.sv
rtl/prim/qd_ram_1r1w.sv
rtl/prim/qd_ram_1r1w_copy.sv
rtl/models/fakeregfile_64x64.sv
rtl/prim/qd_rqueue.sv
formal/qd_order_watch_fv.sv
formal/qd_rqueue_fv.sv
