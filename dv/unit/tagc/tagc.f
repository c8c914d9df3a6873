rtl/pkg/qd_pkg.sv
rtl/pkg/qd_tag_pkg.sv
rtl/prim/qd_secded_pkg.sv
rtl/prim/qd_secded_enc.sv
rtl/prim/qd_secded_dec.sv
rtl/models/fakeregfile_128x64.sv
rtl/models/fakeregfile_64x64.sv
rtl/prim/qd_ram_1r1w.sv
dv/unit/tagc/qd_tagc_tb.sv
