dv/chk/qd_fifo_chk.sv
dv/chk/qd_fifo_2w_chk.sv
dv/chk/qd_txq_chk.sv
dv/chk/qd_rqueue_chk.sv
dv/chk/qd_ram_1p_chk.sv
dv/chk/qd_ram_1p_copy_chk.sv
dv/chk/qd_ram_1r1w_chk.sv
dv/chk/qd_ram_1r1w_copy_chk.sv
dv/chk/qd_prim_bind.sv
dv/chk/qd_crd_chk.sv
dv/chk/qd_lsm_chk.sv
dv/chk/qd_rply_chk.sv
dv/chk/qd_rxup_chk.sv
dv/chk/qd_txpk_chk.sv
dv/chk/qd_cport_chk.sv
dv/chk/qd_top_chk.sv
dv/chk/qd_axib_chk.sv
dv/chk/qd_axib_rd_chk.sv
dv/chk/qd_axib_tab_chk.sv
dv/chk/qd_axib_order_chk.sv
dv/chk/qd_strm_chk.sv
dv/chk/qd_tagx_chk.sv
dv/chk/qd_flt_tag_chk.sv
dv/chk/qd_tagc_chk.sv
dv/chk/qd_tagc_dmg_chk.sv
dv/chk/qd_tagc_rpt_chk.sv
dv/chk/qd_fifo_order_chk.sv
dv/chk/qd_fifo_2w_order_chk.sv
dv/chk/qd_txq_order_chk.sv
dv/chk/qd_rqueue_order_chk.sv
dv/chk/qd_order_bind.sv
dv/chk/qd_crd_loop_chk.sv
dv/chk/qd_rply_window_chk.sv
dv/chk/qd_tagx_trk_order_chk.sv
