rtl/models/fakeram7_64x256.sv
rtl/models/fakeram7_256x256.sv
rtl/models/fakeram7_128x64.sv
rtl/models/fakeregfile_64x64.sv
rtl/prim/qd_secded_pkg.sv
rtl/prim/qd_rst_sync.sv
rtl/prim/qd_fifo.sv
rtl/prim/qd_fifo_2w.sv
rtl/prim/qd_txq.sv
rtl/prim/qd_ram_pkg.sv
rtl/prim/qd_ram_1p.sv
rtl/prim/qd_ram_1p_copy.sv
rtl/prim/qd_ram_1r1w.sv
rtl/prim/qd_ram_1r1w_copy.sv
rtl/prim/qd_rqueue.sv
rtl/prim/qd_secded_enc.sv
rtl/prim/qd_secded_dec.sv
