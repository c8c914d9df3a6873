dv/chk/qd_fifo_chk.sv
dv/chk/qd_fifo_2w_chk.sv
dv/chk/qd_txq_chk.sv
dv/chk/qd_rqueue_chk.sv
dv/chk/qd_ram_1p_chk.sv
dv/chk/qd_ram_1p_copy_chk.sv
dv/chk/qd_ram_1r1w_chk.sv
dv/chk/qd_ram_1r1w_copy_chk.sv
dv/chk/qd_prim_bind.sv
dv/chk/qd_fifo_order_chk.sv
dv/chk/qd_fifo_2w_order_chk.sv
dv/chk/qd_txq_order_chk.sv
dv/chk/qd_rqueue_order_chk.sv
dv/chk/qd_order_bind.sv
