rtl/pkg/qd_pkg.sv
rtl/link/qd_crc.sv
