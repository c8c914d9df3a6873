rtl/pkg/qd_pkg.sv
rtl/pkg/qd_tag_pkg.sv
rtl/models/fakeregfile_64x64.sv
rtl/prim/qd_ram_1r1w.sv
rtl/regs/qd_flt_ring.sv
rtl/regs/qd_flt_tag.sv
rtl/regs/qd_flt.sv
dv/chk/qd_ram_1r1w_chk.sv
dv/chk/qd_flt_tag_chk.sv
dv/unit/tagx/qd_flt_tb.sv
