rtl/pkg/qd_pkg.sv
rtl/models/fakeregfile_64x64.sv
rtl/models/fakeram7_64x256.sv
rtl/models/fakeram7_256x256.sv
rtl/models/fakeram7_128x64.sv
rtl/prim/qd_ram_pkg.sv
rtl/prim/qd_ram_1p.sv
rtl/prim/qd_fifo.sv
rtl/prim/qd_txq.sv
rtl/prim/qd_ram_1r1w.sv
rtl/prim/qd_ram_1r1w_copy.sv
rtl/prim/qd_rqueue.sv
rtl/proto/qd_strm.sv
dv/chk/qd_fifo_chk.sv
dv/chk/qd_txq_chk.sv
dv/chk/qd_rqueue_chk.sv
dv/chk/qd_ram_1r1w_chk.sv
dv/chk/qd_ram_1r1w_copy_chk.sv
dv/chk/qd_ram_1p_chk.sv
dv/chk/qd_ram_1p_copy_chk.sv
dv/chk/qd_prim_bind.sv
dv/chk/qd_strm_chk.sv
dv/unit/strm/qd_strm_tb.sv
