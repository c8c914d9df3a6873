rtl/pkg/qd_pkg.sv
rtl/link/qd_txpk_pkg.sv
rtl/link/qd_txpk_fit.sv
rtl/link/qd_txpk_arb.sv
rtl/link/qd_txpk_plan.sv
rtl/link/qd_txpk_slot.sv
rtl/link/qd_txpk_line.sv
rtl/link/qd_txpk_ent.sv
rtl/link/qd_txpk_img.sv
rtl/link/qd_txpk.sv
rtl/link/qd_rxup_dec.sv
rtl/link/qd_rxup_half.sv
rtl/link/qd_rxup.sv
dv/chk/qd_txpk_chk.sv
dv/chk/qd_rxup_chk.sv
dv/unit/pkrx/qd_pkrx_tb.sv
