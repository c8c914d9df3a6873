rtl/pkg/qd_pkg.sv
rtl/models/fakeregfile_64x64.sv
rtl/prim/qd_ram_1r1w.sv
rtl/prim/qd_ram_1r1w_copy.sv
rtl/prim/qd_txq.sv
rtl/prim/qd_rqueue.sv
rtl/proto/qd_cport_pkg.sv
rtl/proto/qd_cport_pick.sv
rtl/proto/qd_cport_merge.sv
rtl/proto/qd_cport_host.sv
rtl/proto/qd_cport_home.sv
rtl/proto/qd_cport.sv
dv/chk/qd_txq_chk.sv
dv/chk/qd_rqueue_chk.sv
dv/chk/qd_ram_1r1w_chk.sv
dv/chk/qd_ram_1r1w_copy_chk.sv
dv/chk/qd_fifo_chk.sv
dv/chk/qd_ram_1p_chk.sv
dv/chk/qd_ram_1p_copy_chk.sv
dv/chk/qd_prim_bind.sv
dv/chk/qd_cport_chk.sv
dv/unit/cport/qd_cport_tb.sv
