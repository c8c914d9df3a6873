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
dv/chk/qd_txpk_chk.sv
