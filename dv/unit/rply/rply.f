rtl/pkg/qd_pkg.sv
rtl/prim/qd_secded_pkg.sv
rtl/prim/qd_secded_enc.sv
rtl/prim/qd_secded_dec.sv
rtl/models/fakeram7_64x256.sv
rtl/models/fakeram7_256x256.sv
rtl/models/fakeram7_128x64.sv
rtl/prim/qd_ram_pkg.sv
rtl/prim/qd_ram_1p.sv
rtl/prim/qd_ram_1p_copy.sv
rtl/link/qd_crc.sv
rtl/link/qd_rply_rb.sv
rtl/link/qd_rply_rx.sv
rtl/link/qd_rply.sv
dv/chk/qd_ram_1p_chk.sv
dv/chk/qd_ram_1p_copy_chk.sv
dv/chk/qd_prim_bind.sv
dv/chk/qd_rply_chk.sv
dv/chk/qd_rply_window_chk.sv
dv/unit/rply/qd_rply_tb.sv
