rtl/pkg/qd_pkg.sv
rtl/link/qd_rxup_dec.sv
rtl/link/qd_rxup_half.sv
rtl/link/qd_rxup.sv
dv/chk/qd_rxup_chk.sv
